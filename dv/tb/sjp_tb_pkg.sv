// Testbench classes for the Serenje-PKA top level
`timescale 1ns / 1ps
package sjp_tb_pkg;

  `include "sjp_defs.vh"

  localparam int BIG_W = 4224;
  localparam int WIDE_W = 2 * BIG_W;
  localparam int MODULI_COUNT = 258;
  localparam int CLASS_C_LIMIT = 4096;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_RESET = 2'b11;
  localparam logic [63:0] SENTINEL = 64'h5e17_1e15_a5a5_0000;

  typedef logic [BIG_W-1:0] big_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef bit [31:0] limbs_t[BIG_W/32+2];

  int unsigned error_count = 0;
  bit debug = 0;

  function automatic void tb_error(string text);
    error_count++;
    $display("[%0t] ERROR %s", $time, text);
  endfunction

  function automatic string status_name(int status);
    case (3'(status))
      ST_OK: return "OK";
      ST_ABORTED: return "ABORTED";
      ST_NO_KEY: return "NO_KEY";
      ST_KEY_INVALID: return "KEY_INVALID";
      ST_INPUT_RANGE: return "INPUT_RANGE";
      ST_VERIFY_FAIL: return "VERIFY_FAIL";
      ST_BUS_ERROR: return "BUS_ERROR";
      default: return "BAD_COMMAND";
    endcase
  endfunction

  function automatic string mask_names(bit [7:0] mask);
    string text = "";
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) text = {text, (text == "") ? "" : "|", status_name(i)};
    end
    return text;
  endfunction

  function automatic big_t random_big(int bits);
    big_t value = '0;
    for (int i = 0; i < bits; i += 32) value[i+:32] = $urandom;
    return value & ((big_t'(1) << bits) - 1);
  endfunction

  function automatic int wide_bits(wide_t x);
    for (int w = WIDE_W / 32 - 1; w >= 0; w--) begin
      if (x[32*w+:32] != 0) begin
        for (int b = 31; b >= 0; b--) if (x[32*w+b]) return 32 * w + b + 1;
      end
    end
    return 0;
  endfunction

  // The simulator has no division above a few hundred bits, so we reduce by
  // shift and subtract once per modulus and by Barrett's method after that.
  function automatic wide_t wide_divide(wide_t x, wide_t n, output wide_t quotient);
    int nb = wide_bits(n);
    int xb = wide_bits(x);
    wide_t t;
    quotient = 0;
    if (xb < nb) return x;
    t = n << (xb - nb);
    for (int i = xb - nb; i >= 0; i--) begin
      if (x >= t) begin
        x -= t;
        quotient[i] = 1'b1;
      end
      t >>= 1;
    end
    return x;
  endfunction

  big_t barrett_modulus[$];
  wide_t barrett_mu[$];

  function automatic wide_t barrett_factor(big_t n, int nb);
    wide_t mu;
    foreach (barrett_modulus[i]) if (barrett_modulus[i] == n) return barrett_mu[i];
    void'(wide_divide(wide_t'(1) << (2 * nb), wide_t'(n), mu));
    barrett_modulus.push_front(n);
    barrett_mu.push_front(mu);
    if (barrett_modulus.size() > 64) begin
      void'(barrett_modulus.pop_back());
      void'(barrett_mu.pop_back());
    end
    return mu;
  endfunction

  function automatic big_t big_mod(wide_t x, big_t n);
    int nb = wide_bits(wide_t'(n));
    wide_t quotient;
    wide_t mu;
    wide_t r;
    if (nb == 0) begin
      tb_error($sformatf("reduction by zero of a %0d-bit value", wide_bits(x)));
      return 0;
    end
    if (nb < 64 || wide_bits(x) > 2 * nb) return big_t'(wide_divide(x, wide_t'(n), quotient));
    mu = barrett_factor(n, nb);
    quotient = ((x >> (nb - 1)) * mu) >> (nb + 1);
    r = x - quotient * wide_t'(n);
    while (r >= wide_t'(n)) r -= wide_t'(n);
    return big_t'(r);
  endfunction

  function automatic longint unsigned small_mod(big_t x, longint unsigned m);
    longint unsigned r = 0;
    for (int w = BIG_W / 32 - 1; w >= 0; w--) r = ((r << 32) | 64'(x[32*w+:32])) % m;
    return r;
  endfunction

  // Wide-integer arithmetic and the channel rule
  class sjp_ref_model;
    int lanes;
    int contexts;
    int max_bits;
    longint unsigned moduli[$];

    function new(int lanes, int contexts, int max_bits);
      this.lanes = lanes;
      this.contexts = contexts;
      this.max_bits = max_bits;
      build_moduli();
    endfunction

    static function longint unsigned powmod64(longint unsigned base, longint unsigned exponent,
                                              longint unsigned modulus);
      longint unsigned result = 1;
      base = base % modulus;
      while (exponent != 0) begin
        if (exponent[0]) result = (result * base) % modulus;
        base = (base * base) % modulus;
        exponent >>= 1;
      end
      return result;
    endfunction

    // Miller-Rabin with bases 2, 7 and 61 is exact below 4,759,123,141
    static function bit is_prime32(longint unsigned n);
      longint unsigned d = n - 1;
      int r = 0;
      longint unsigned witnesses[3] = '{2, 7, 61};
      while (!d[0]) begin
        d >>= 1;
        r++;
      end
      foreach (witnesses[w]) begin
        longint unsigned x = powmod64(witnesses[w], d, n);
        bit composite = 1;
        if (x == 1 || x == n - 1) continue;
        for (int i = 1; i < r; i++) begin
          x = (x * x) % n;
          if (x == n - 1) begin
            composite = 0;
            break;
          end
        end
        if (composite) return 0;
      end
      return 1;
    endfunction

    function void build_moduli();
      longint unsigned primes[$];
      longint unsigned composites[$];
      for (int c = 1; c < CLASS_C_LIMIT; c += 2) begin
        longint unsigned m = (64'd1 << 32) - c;
        if (is_prime32(m)) primes.push_back(m);
        else begin
          bit rough = 1;
          for (int f = 3; f <= CLASS_C_LIMIT; f += 2) begin
            if (m % f == 0) begin
              rough = 0;
              break;
            end
          end
          if (rough) composites.push_back(m);
        end
      end
      moduli = {primes, composites};
      while (moduli.size() > MODULI_COUNT) void'(moduli.pop_back());
    endfunction

    function int class_of(int bits);
      return (bits + 32 * lanes - 1) / (32 * lanes);
    endfunction

    function int channels(int bits);
      return lanes * class_of(bits) + 1;
    endfunction

    function longint unsigned left_modulus(int i);
      return moduli[2*i];
    endfunction

    big_t m_cache[int];

    function big_t m_value(int bits);
      big_t product = 1;
      int   k = channels(bits);
      if (m_cache.exists(k)) return m_cache[k];
      for (int i = 0; i < k; i++) product = product * big_t'(left_modulus(i));
      m_cache[k] = product;
      return product;
    endfunction

    static function big_t mulmod(big_t a, big_t b, big_t n);
      return big_mod(wide_t'(a) * wide_t'(b), n);
    endfunction

    static function big_t modexp(big_t base, logic [63:0] exponent, big_t n);
      big_t result = big_mod(1, n);
      bit   started = 0;
      base = big_mod(wide_t'(base), n);
      for (int i = 63; i >= 0; i--) begin
        if (started) result = mulmod(result, result, n);
        if (exponent[i]) begin
          result  = started ? mulmod(result, base, n) : base;
          started = 1;
        end
      end
      return result;
    endfunction

    // Montgomery product on 32-bit limbs (CIOS), t = a*b*2^(-32s) mod n for
    // a, b below odd n. Wide SystemVerilog products cost time cubic in the
    // declared width, which made the CRT model take minutes per job.
    static function void mont_mul(input limbs_t a, input limbs_t b, input limbs_t n,
                                  input bit [31:0] n_prime, input int s, output limbs_t t);
      bit [63:0] acc;
      bit [31:0] carry;
      bit [31:0] m;
      bit borrow;
      t = '{default: 0};
      for (int i = 0; i < s; i++) begin
        carry = 0;
        for (int j = 0; j < s; j++) begin
          acc   = 64'(t[j]) + 64'(a[j]) * 64'(b[i]) + 64'(carry);
          t[j]  = acc[31:0];
          carry = acc[63:32];
        end
        acc = 64'(t[s]) + 64'(carry);
        t[s] = acc[31:0];
        t[s+1] = acc[63:32];

        m = t[0] * n_prime;
        acc = 64'(t[0]) + 64'(m) * 64'(n[0]);
        carry = acc[63:32];
        for (int j = 1; j < s; j++) begin
          acc = 64'(t[j]) + 64'(m) * 64'(n[j]) + 64'(carry);
          t[j-1] = acc[31:0];
          carry = acc[63:32];
        end
        acc = 64'(t[s]) + 64'(carry);
        t[s-1] = acc[31:0];
        t[s] = t[s+1] + acc[63:32];
        t[s+1] = 0;
      end

      // one conditional subtraction brings t below n
      borrow = (t[s] == 0);
      for (int j = s - 1; j >= 0 && borrow; j--) begin
        if (t[j] != n[j]) begin
          borrow = t[j] < n[j];
          break;
        end
        if (j == 0) borrow = 0;
      end
      if (!borrow) begin
        bit [32:0] difference;
        bit take = 0;
        for (int j = 0; j <= s; j++) begin
          difference = 33'(t[j]) - 33'(n[j]) - 33'(take);
          t[j] = difference[31:0];
          take = difference[32];
        end
      end
    endfunction

    static function void to_limbs(big_t value, output limbs_t limbs);
      limbs = '{default: 0};
      for (int i = 0; i < BIG_W / 32; i++) limbs[i] = value[32*i+:32];
    endfunction

    static function big_t from_limbs(limbs_t limbs);
      big_t value = '0;
      for (int i = 0; i < BIG_W / 32; i++) value[32*i+:32] = limbs[i];
      return value;
    endfunction

    // base^exponent mod n for an odd n, with an exponent of up to BIG_W bits
    static function big_t modexp_big(big_t base, big_t exponent, big_t n);
      int s = (wide_bits(wide_t'(n)) + 31) / 32;
      bit [31:0] inverse = 1;
      limbs_t modulus;
      limbs_t square;
      limbs_t x;
      limbs_t result;
      limbs_t one;
      to_limbs(n, modulus);
      for (int i = 0; i < 5; i++) inverse = inverse * (2 - modulus[0] * inverse);
      to_limbs(big_mod(wide_t'(1) << (64 * s), n), square);
      to_limbs(big_mod(wide_t'(base), n), x);
      to_limbs(1, one);
      mont_mul(x, square, modulus, -inverse, s, x);
      mont_mul(one, square, modulus, -inverse, s, result);
      for (int i = wide_bits(wide_t'(exponent)) - 1; i >= 0; i--) begin
        mont_mul(result, result, modulus, -inverse, s, result);
        if (exponent[i]) mont_mul(result, x, modulus, -inverse, s, result);
      end
      mont_mul(result, one, modulus, -inverse, s, result);
      return from_limbs(result);
    endfunction

    // Garner recombination from the blob's own dp, dq and qinv, so a wrong dp
    // gives the same wrong value as the hardware's CRT
    static function big_t crt_power(big_t c, big_t p, big_t q, big_t dp, big_t dq, big_t qinv);
      big_t m_p = modexp_big(c, dp, p);
      big_t m_q = modexp_big(c, dq, q);
      big_t h = mulmod(
          qinv, big_mod(wide_t'(m_p) + wide_t'(p) - wide_t'(big_mod(wide_t'(m_q), p)), p), p
      );
      return m_q + h * q;
    endfunction

    // Wrappers that keep big_mod out of the test tasks, where the simulator
    // would expand it at every call and slow the build down
    function big_t reduce(big_t x, big_t n);
      return big_mod(wide_t'(x), n);
    endfunction

    function big_t random_below(big_t n);
      return big_mod(wide_t'(random_big(wide_bits(wide_t'(n)))), n);
    endfunction

    function big_t r2_of(int bits, big_t n);
      big_t m = big_mod(wide_t'(m_value(bits)), n);
      return mulmod(m, m, n);
    endfunction

    static function longint unsigned gcd64(longint unsigned a, longint unsigned b);
      while (b != 0) begin
        longint unsigned t = a % b;
        a = b;
        b = t;
      end
      return a;
    endfunction

    // Expected KEY_LOAD outcome of a public key blob
    function int key_status(int header_bits, int key_type, int ebits, logic [63:0] e, big_t n,
                            big_t r2);
      if (header_bits % 512 != 0 || header_bits < 1024 || header_bits > max_bits)
        return int'(ST_KEY_INVALID);
      if (key_type > 1) return int'(ST_KEY_INVALID);
      if (ebits < 1 || ebits > 64) return int'(ST_KEY_INVALID);
      if ((e >> (ebits - 1)) != 64'd1) return int'(ST_KEY_INVALID);
      if (!n[0] || n <= 1) return int'(ST_KEY_INVALID);
      if (r2 >= n) return int'(ST_KEY_INVALID);
      if (shared_channel(header_bits, n) >= 0) return int'(ST_KEY_INVALID);
      if (r2 != r2_of(header_bits, n)) return int'(ST_KEY_INVALID);
      return int'(ST_OK);
    endfunction

    // Further KEY_LOAD checks of a private key, with the primes in the class of S/2 bits
    function int private_key_status(int bits, big_t n, big_t p, big_t q, big_t qinv, big_t r2p,
                                    big_t r2q);
      int half = bits / 2;
      if (!p[0] || !q[0]) return int'(ST_KEY_INVALID);
      if ((p >> (half - 1)) != 1 || (q >> (half - 1)) != 1) return int'(ST_KEY_INVALID);
      if (wide_t'(p) * wide_t'(q) != wide_t'(n)) return int'(ST_KEY_INVALID);
      if (qinv >= p || r2p >= p || r2q >= q) return int'(ST_KEY_INVALID);
      if (mulmod(qinv, q, p) != 1) return int'(ST_KEY_INVALID);
      if (shared_channel(half, p) >= 0 || shared_channel(half, q) >= 0) return int'(ST_KEY_INVALID);
      if (r2p != r2_of(half, p) || r2q != r2_of(half, q)) return int'(ST_KEY_INVALID);
      return int'(ST_OK);
    endfunction

    // First left channel of the class that shares a factor with n, or -1
    function int shared_channel(int bits, big_t n);
      for (int i = 0; i < channels(bits); i++) begin
        longint unsigned residue = small_mod(n, left_modulus(i));
        if (gcd64(left_modulus(i), residue) != 1) return i;
      end
      return -1;
    endfunction

    // Largest odd N below 2^bits whose public key, with its own R2, passes
    // KEY_LOAD. Returns 0 if none of the top candidates does.
    function big_t largest_modulus(int bits, int candidates);
      big_t n = (big_t'(1) << bits) - 1;
      for (int i = 0; i < candidates; i++) begin
        if (key_status(bits, 0, 17, 64'h1_0001, n, r2_of(bits, n)) == int'(ST_OK)) return n;
        n -= 2;
      end
      return 0;
    endfunction
  endclass

  // One public key and the blob fields that describe it
  class sjp_key;
    string name;
    int bits;
    int header_bits;
    int key_type;
    int ebits;
    logic [63:0] e;
    big_t n;
    big_t r2;
    big_t d;
    big_t p;
    big_t q;
    big_t dp;
    big_t dq;
    big_t qinv;
    big_t r2p;
    big_t r2q;
    big_t em[2];
    big_t sig[2];
    bit has_vectors;

    function new();
      r2 = '0;
      d = '0;
      p = '0;
      q = '0;
      dp = '0;
      dq = '0;
      qinv = '0;
      r2p = '0;
      r2q = '0;
    endfunction

    function int words();
      return bits / 64;
    endfunction

    function int half_words();
      return bits / 128;
    endfunction

    function bit is_private();
      return key_type == int'(KEY_TYPE_PRIVATE);
    endfunction

    function int blob_words();
      return 2 + 2 * words() + (is_private() ? 7 * half_words() : 0);
    endfunction

    function logic [63:0] header();
      return 64'(header_bits[15:0]) | (64'(key_type[7:0]) << 16) | (64'(ebits[7:0]) << 32);
    endfunction

    function sjp_key copy(string new_name);
      sjp_key other = new();
      other.name = new_name;
      other.bits = bits;
      other.header_bits = header_bits;
      other.key_type = key_type;
      other.ebits = ebits;
      other.e = e;
      other.n = n;
      other.r2 = r2;
      other.d = d;
      other.p = p;
      other.q = q;
      other.dp = dp;
      other.dq = dq;
      other.qinv = qinv;
      other.r2p = r2p;
      other.r2q = r2q;
      other.em = em;
      other.sig = sig;
      other.has_vectors = 0;
      return other;
    endfunction

    // A public key marked private, with every private field zero
    function sjp_key marked_private(string new_name);
      sjp_key other = copy(new_name);
      other.key_type = int'(KEY_TYPE_PRIVATE);
      other.p = '0;
      other.q = '0;
      other.dp = '0;
      other.dq = '0;
      other.qinv = '0;
      other.r2p = '0;
      other.r2q = '0;
      return other;
    endfunction

    // The same key as a private key blob
    function sjp_key as_private(string new_name);
      sjp_key other = copy(new_name);
      other.key_type = int'(KEY_TYPE_PRIVATE);
      other.has_vectors = has_vectors;
      return other;
    endfunction

    static function int bit_length(logic [63:0] value);
      for (int i = 63; i >= 0; i--) if (value[i]) return i + 1;
      return 0;
    endfunction

    // Reads one file written by scripts/gen_vectors.py, with the R2 values of one build
    static function sjp_key from_file(string path, string build);
      sjp_key key;
      int fd;
      string field;
      big_t value;
      fd = $fopen(path, "r");
      if (fd == 0) return null;
      key = new();
      key.name = path;
      key.key_type = 0;
      key.r2 = '0;
      while ($fscanf(
          fd, "%s %h", field, value
      ) == 2) begin
        case (field)
          "bits": key.bits = int'(value);
          "n": key.n = value;
          "e": key.e = value[63:0];
          "d": key.d = value;
          "em0": key.em[0] = value;
          "em1": key.em[1] = value;
          "sig0": key.sig[0] = value;
          "sig1": key.sig[1] = value;
          "p": key.p = value;
          "q": key.q = value;
          "dp": key.dp = value;
          "dq": key.dq = value;
          "qinv": key.qinv = value;
          default: begin
            if (field == {"r2_", build}) key.r2 = value;
            if (field == {"r2p_", build}) key.r2p = value;
            if (field == {"r2q_", build}) key.r2q = value;
          end
        endcase
      end
      $fclose(fd);
      key.header_bits = key.bits;
      key.ebits = bit_length(key.e);
      key.has_vectors = 1;
      return key;
    endfunction
  endclass

  // AXI4 memory with random backpressure and error ranges
  class sjp_axi_mem;
    virtual sjp_axi_if vif;
    logic [63:0] mem[logic [28:0]];
    int unsigned written_beats[logic [28:0]];

    typedef struct {
      logic [31:0] addr;
      int beats;
      int done;
      bit error;
      longint unsigned ready_at;
    } burst_t;

    typedef struct {
      logic [31:0] addr;
      logic [7:0] strobe;
      realtime presented;
      realtime accepted;
    } beat_record_t;

    typedef struct {
      logic [31:0] low;
      logic [31:0] high;
      bit on_read;
      bit on_write;
    } error_range_t;

    error_range_t error_ranges[$];
    burst_t read_queue[$];
    burst_t write_queue[$];
    logic [63:0] wdata_queue[$];
    logic [7:0] wstrb_queue[$];
    bit wlast_queue[$];
    realtime wtime_queue[$];
    realtime wshow_queue[$];
    realtime w_shown_at;
    bit w_shown;
    int b_pending[$];
    int b_delay;
    bit r_active;
    int writes_open;
    int reads_open;
    int ready_percent = 70;
    int valid_percent = 75;
    int b_delay_max = 4;
    int zero_strobe_beats = 0;
    int bursts_read = 0;
    int bursts_written = 0;
    int beats_read = 0;
    int beats_written = 0;

    // slow memory knobs; a negative percentage falls back to ready_percent
    int ar_ready_percent = -1;
    int w_ready_percent = -1;
    int read_latency = 0;
    int ar_gap = 0;
    longint unsigned cycles = 0;
    longint unsigned ar_open_at = 0;

    // address windows watched by directed tests
    logic [31:0] read_watch_low = 32'hffff_ffff;
    logic [31:0] read_watch_high = 0;
    int read_watch_beats = 0;
    logic [31:0] write_watch_low = 32'hffff_ffff;
    logic [31:0] write_watch_high = 0;
    int write_watch_data_beats = 0;
    beat_record_t write_watch_log[$];

    function new(virtual sjp_axi_if vif);
      this.vif = vif;
    endfunction

    function void write_word(logic [31:0] addr, logic [63:0] value);
      mem[addr[31:3]] = value;
    endfunction

    function logic [63:0] read_word(logic [31:0] addr);
      if (mem.exists(addr[31:3])) return mem[addr[31:3]];
      return {32'hbad0_0000, addr};
    endfunction

    function void write_big(logic [31:0] addr, big_t value, int words);
      for (int i = 0; i < words; i++) write_word(addr + 8 * i, value[64*i+:64]);
    endfunction

    function big_t read_big(logic [31:0] addr, int words);
      big_t value = '0;
      for (int i = 0; i < words; i++) value[64*i+:64] = read_word(addr + 8 * i);
      return value;
    endfunction

    function void fill(logic [31:0] addr, int words, logic [63:0] pattern);
      for (int i = 0; i < words; i++) write_word(addr + 8 * i, pattern ^ 64'(i));
    endfunction

    function bit holds_fill(logic [31:0] addr, int words, logic [63:0] pattern);
      for (int i = 0; i < words; i++) if (read_word(addr + 8 * i) !== (pattern ^ 64'(i))) return 0;
      return 1;
    endfunction

    function void add_error(logic [31:0] low, logic [31:0] high, bit on_read, bit on_write);
      error_range_t range;
      range.low = low;
      range.high = high;
      range.on_read = on_read;
      range.on_write = on_write;
      error_ranges.push_back(range);
    endfunction

    function void clear_errors();
      error_ranges.delete();
    endfunction

    function void watch_reads(logic [31:0] low, int words);
      read_watch_low   = low;
      read_watch_high  = low + 8 * words - 1;
      read_watch_beats = 0;
    endfunction

    function void watch_writes(logic [31:0] low, int words);
      write_watch_low = low;
      write_watch_high = low + 8 * words - 1;
      write_watch_data_beats = 0;
      write_watch_log.delete();
    endfunction

    function void restore_speed();
      ready_percent = 70;
      valid_percent = 75;
      b_delay_max = 4;
      ar_ready_percent = -1;
      w_ready_percent = -1;
      read_latency = 0;
      ar_gap = 0;
    endfunction

    function bit hits_error(logic [31:0] addr, bit is_write);
      foreach (error_ranges[i]) begin
        if (addr >= error_ranges[i].low && addr <= error_ranges[i].high &&
            (is_write ? error_ranges[i].on_write : error_ranges[i].on_read))
          return 1;
      end
      return 0;
    endfunction

    function void check_burst(string channel, logic [31:0] addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
      if (addr[2:0] != 0) tb_error($sformatf("%s addr 0x%08x not 8-byte aligned", channel, addr));
      if (len > 15) tb_error($sformatf("%s len %0d above 15", channel, len));
      if (size != 3) tb_error($sformatf("%s size %0d, expected 3", channel, size));
      if (burst != 2'b01) tb_error($sformatf("%s burst %0d, expected INCR", channel, burst));
      if (cache != 4'b0011) tb_error($sformatf("%s cache 0x%0x, expected 0x3", channel, cache));
      if (prot != 3'b000) tb_error($sformatf("%s prot %0d, expected 0", channel, prot));
      if ((addr & 32'hfff) + 8 * (len + 1) > 32'h1000)
        tb_error($sformatf("%s burst at 0x%08x len %0d crosses 4 KB", channel, addr, len));
    endfunction

    function void reset_state();
      read_queue.delete();
      write_queue.delete();
      wdata_queue.delete();
      wstrb_queue.delete();
      wlast_queue.delete();
      wtime_queue.delete();
      wshow_queue.delete();
      w_shown = 0;
      b_pending.delete();
      b_delay = 0;
      r_active = 0;
      writes_open = 0;
      reads_open = 0;
    endfunction

    function bit chance(int percent);
      return ($urandom % 100) < percent;
    endfunction

    function void drive_idle();
      vif.awready = 0;
      vif.wready  = 0;
      vif.arready = 0;
      vif.rvalid  = 0;
      vif.rlast   = 0;
      vif.rresp   = 0;
      vif.rdata   = 0;
      vif.bvalid  = 0;
      vif.bresp   = 0;
    endfunction

    // Complete write bursts whose address and data have both arrived
    function void retire_writes();
      while (write_queue.size() > 0 && write_queue[0].done < write_queue[0].beats &&
             wdata_queue.size() > 0) begin
        logic [31:0] addr = write_queue[0].addr + 8 * write_queue[0].done;
        logic [63:0] old_value = read_word(addr);
        logic [63:0] new_value = old_value;
        logic [7:0] strobe = wstrb_queue.pop_front();
        logic [63:0] data = wdata_queue.pop_front();
        bit last = wlast_queue.pop_front();
        realtime accepted = wtime_queue.pop_front();
        realtime presented = wshow_queue.pop_front();
        for (int b = 0; b < 8; b++) if (strobe[b]) new_value[8*b+:8] = data[8*b+:8];
        if (strobe != 8'hff) begin
          zero_strobe_beats++;
          if (strobe != 8'h00)
            tb_error($sformatf("write at 0x%08x with partial strobe 0x%02x", addr, strobe));
        end
        if (addr >= write_watch_low && addr <= write_watch_high) begin
          beat_record_t record;
          record.addr = addr;
          record.strobe = strobe;
          record.accepted = accepted;
          record.presented = presented;
          write_watch_log.push_back(record);
          if (strobe != 0) write_watch_data_beats++;
        end
        if (hits_error(addr, 1)) write_queue[0].error = 1;
        else write_word(addr, new_value);
        if (written_beats.exists(addr[31:3])) written_beats[addr[31:3]]++;
        else written_beats[addr[31:3]] = 1;
        write_queue[0].done++;
        if (last != (write_queue[0].done == write_queue[0].beats))
          tb_error($sformatf(
                   "wlast %0d on beat %0d of %0d at 0x%08x",
                   last,
                   write_queue[0].done,
                   write_queue[0].beats,
                   write_queue[0].addr
                   ));
        if (write_queue[0].done == write_queue[0].beats) begin
          burst_t finished = write_queue.pop_front();
          b_pending.push_back(finished.error ? RESP_SLVERR : RESP_OKAY);
        end
      end
    endfunction

    task run();
      bit response_taken = 0;
      drive_idle();
      reset_state();
      forever begin
        @(negedge vif.clk);
        cycles++;
        if (!vif.rst_n) begin
          drive_idle();
          reset_state();
          response_taken = 0;
          continue;
        end

        vif.awready = chance(ready_percent);
        vif.wready = chance((w_ready_percent >= 0) ? w_ready_percent : ready_percent);
        vif.arready = chance((ar_ready_percent >= 0) ? ar_ready_percent : ready_percent) &&
            cycles >= ar_open_at;

        if (!r_active && read_queue.size() > 0 && read_queue[0].ready_at <= cycles && chance(
                valid_percent
            )) begin
          logic [31:0] addr = read_queue[0].addr + 8 * read_queue[0].done;
          r_active   = 1;
          vif.rvalid = 1;
          vif.rdata  = read_word(addr);
          vif.rresp  = hits_error(addr, 0) ? RESP_SLVERR : RESP_OKAY;
          vif.rlast  = (read_queue[0].done + 1 == read_queue[0].beats);
        end else if (!r_active) begin
          vif.rvalid = 0;
          vif.rlast  = 0;
        end

        if (response_taken) begin
          vif.bvalid = 0;
          response_taken = 0;
        end
        if (!vif.bvalid && b_pending.size() > 0) begin
          if (b_delay > 0) b_delay--;
          else begin
            vif.bvalid = 1;
            vif.bresp  = b_pending[0][1:0];
          end
        end

        #1;
        if (vif.awvalid && vif.awready) begin
          burst_t burst;
          check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                      vif.awprot);
          burst.addr = vif.awaddr;
          burst.beats = int'(vif.awlen) + 1;
          burst.done = 0;
          burst.error = 0;
          burst.ready_at = 0;
          write_queue.push_back(burst);
          if (debug) $display("[%0t] mem AW 0x%08x len %0d", $time, burst.addr, burst.beats);
          writes_open++;
          bursts_written++;
          if (writes_open > 4) tb_error($sformatf("%0d write bursts outstanding", writes_open));
        end
        // a beat must stay unchanged from its first WVALID cycle to its handshake
        if (vif.wvalid && !w_shown) begin
          w_shown = 1;
          w_shown_at = $realtime;
        end
        if (vif.wvalid && vif.wready) begin
          beats_written++;
          wshow_queue.push_back(w_shown_at);
          w_shown = 0;
          wdata_queue.push_back(vif.wdata);
          wstrb_queue.push_back(vif.wstrb);
          wlast_queue.push_back(vif.wlast);
          wtime_queue.push_back($realtime);
        end
        retire_writes();
        if (vif.arvalid && vif.arready) begin
          burst_t burst;
          check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                      vif.arprot);
          burst.addr = vif.araddr;
          burst.beats = int'(vif.arlen) + 1;
          burst.done = 0;
          burst.error = 0;
          burst.ready_at = cycles + longint'(read_latency);
          ar_open_at = cycles + longint'(ar_gap) + 1;
          read_queue.push_back(burst);
          if (debug) $display("[%0t] mem AR 0x%08x len %0d", $time, burst.addr, burst.beats);
          reads_open++;
          bursts_read++;
          if (reads_open > 4) tb_error($sformatf("%0d read bursts outstanding", reads_open));
        end
        if (vif.rvalid && vif.rready) begin
          logic [31:0] beat_addr = read_queue[0].addr + 8 * read_queue[0].done;
          beats_read++;
          if (beat_addr >= read_watch_low && beat_addr <= read_watch_high) read_watch_beats++;
          r_active = 0;
          read_queue[0].done++;
          if (read_queue[0].done == read_queue[0].beats) begin
            void'(read_queue.pop_front());
            reads_open--;
          end
        end
        if (vif.bvalid && vif.bready) begin
          void'(b_pending.pop_front());
          writes_open--;
          b_delay = $urandom % (b_delay_max + 1);
          response_taken = 1;
        end
      end
    endtask
  endclass

  // AXI4-Lite host driver
  class sjp_host;
    virtual sjp_axil_if vif;
    semaphore lock;
    int ready_percent = 80;
    logic [31:0] shadow_op;
    logic [31:0] shadow_src;
    logic [31:0] shadow_dst;
    realtime last_accept_time;

    function new(virtual sjp_axil_if vif);
      this.vif = vif;
      lock = new(1);
      forget_shadow();
    endfunction

    function void forget_shadow();
      shadow_op  = 0;
      shadow_src = 0;
      shadow_dst = 0;
    endfunction

    function void drive_idle();
      vif.awvalid = 0;
      vif.awaddr  = 0;
      vif.awprot  = 0;
      vif.wvalid  = 0;
      vif.wdata   = 0;
      vif.wstrb   = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.araddr  = 0;
      vif.arprot  = 0;
      vif.rready  = 0;
    endfunction

    task write_raw(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
      bit address_done = 0;
      bit data_done = 0;
      @(negedge vif.clk);
      vif.awaddr  = addr;
      vif.awprot  = 0;
      vif.awvalid = 1;
      vif.wdata   = data;
      vif.wstrb   = 4'($urandom);
      vif.wvalid  = ($urandom % 4) != 0;
      vif.bready  = ($urandom % 100) < ready_percent;
      while (!(address_done && data_done)) begin
        bit address_fire;
        bit data_fire;
        #1;
        if (!vif.rst_n) begin
          drive_idle();
          resp = RESP_RESET;
          return;
        end
        address_fire = vif.awvalid && vif.awready;
        data_fire = vif.wvalid && vif.wready;
        if (address_fire || data_fire) last_accept_time = $realtime;
        @(negedge vif.clk);
        if (address_fire) begin
          address_done = 1;
          vif.awvalid  = 0;
        end
        if (data_fire) begin
          data_done  = 1;
          vif.wvalid = 0;
        end
        if (!data_done) vif.wvalid = 1;
      end
      forever begin
        bit response_fire;
        #1;
        if (!vif.rst_n) begin
          drive_idle();
          resp = RESP_RESET;
          return;
        end
        response_fire = vif.bvalid && vif.bready;
        resp = vif.bresp;
        @(negedge vif.clk);
        if (response_fire) break;
        vif.bready = ($urandom % 100) < ready_percent;
      end
      vif.bready = 0;
    endtask

    task read_raw(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
      if (debug) $display("[%0t] read_raw 0x%03x start", $time, addr);
      @(negedge vif.clk);
      if (debug) $display("[%0t] read_raw 0x%03x negedge", $time, addr);
      vif.araddr  = addr;
      vif.arprot  = 0;
      vif.arvalid = 1;
      vif.rready  = ($urandom % 100) < ready_percent;
      forever begin
        bit address_fire;
        #1;
        if (!vif.rst_n) begin
          drive_idle();
          data = 0;
          resp = RESP_RESET;
          return;
        end
        address_fire = vif.arvalid && vif.arready;
        if (debug) $display("[%0t] read_raw ar %0d %0d", $time, vif.arvalid, vif.arready);
        @(negedge vif.clk);
        if (address_fire) break;
      end
      vif.arvalid = 0;
      forever begin
        bit data_fire;
        #1;
        if (!vif.rst_n) begin
          drive_idle();
          data = 0;
          resp = RESP_RESET;
          return;
        end
        data_fire = vif.rvalid && vif.rready;
        data = vif.rdata;
        resp = vif.rresp;
        @(negedge vif.clk);
        if (data_fire) break;
        vif.rready = ($urandom % 100) < ready_percent;
      end
      vif.rready = 0;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
      lock.get();
      write_raw(addr, data, resp);
      if (debug) $display("[%0t] host write 0x%03x = 0x%08x resp %0d", $time, addr, data, resp);
      lock.put();
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      lock.get();
      read_raw(addr, data, resp);
      lock.put();
      if (debug) $display("[%0t] host read 0x%03x = 0x%08x resp %0d", $time, addr, data, resp);
      if (resp != RESP_OKAY && resp != RESP_RESET)
        tb_error($sformatf("read of 0x%03x answered %0d", addr, resp));
    endtask

    // Rising edges of clk since time 0, counted by count_edges
    longint unsigned edges = 0;

    task count_edges();
      forever @(posedge vif.clk) edges++;
    endtask

    task wait_edge(longint unsigned edge_index);
      while (edges < edge_index) @(posedge vif.clk);
    endtask

    // Cycle-exact accesses for requests that must meet at one edge. Write k
    // raises AW and W so that their handshake falls at edge write_at[k], or
    // later if the slave is not ready or the previous response is open, and
    // the read raises AR for edge read_at (0 for no read). Every ready is
    // held high. Returns the edge at which each write's bvalid rose, which is
    // where the write takes effect, and the edge of the AR handshake.
    task timed_access(input longint unsigned write_at[$], input logic [11:0] write_addr[$],
                      input logic [31:0] write_data[$], input longint unsigned read_at,
                      input logic [11:0] read_addr, output longint unsigned write_edge[$],
                      output logic [1:0] write_resp[$], output longint unsigned read_edge,
                      output logic [31:0] read_data);
      int next = 0;
      bit write_sent = 0;
      bit address_done = 0;
      bit data_done = 0;
      bit read_open = (read_at != 0);
      bit read_sent = 0;
      int waited = 0;
      lock.get();
      write_edge.delete();
      write_resp.delete();
      read_edge = 0;
      read_data = 0;
      @(negedge vif.clk);
      if ((write_at.size() > 0 && write_at[0] <= edges + 1) || (read_open && read_at <= edges + 1))
        tb_error($sformatf("timed access for edge %0d or %0d raised at edge %0d", write_at[0],
                           read_at, edges));
      vif.bready = 1;
      vif.rready = 1;
      while (next < write_at.size() || read_open) begin
        bit address_fire;
        bit data_fire;
        bit read_fire;
        if (next < write_at.size() && !write_sent && !vif.awvalid && !vif.wvalid &&
            edges + 1 >= write_at[next]) begin
          vif.awaddr  = write_addr[next];
          vif.awprot  = 0;
          vif.awvalid = 1;
          vif.wdata   = write_data[next];
          vif.wstrb   = '1;
          vif.wvalid  = 1;
        end
        if (read_open && !read_sent && !vif.arvalid && edges + 1 >= read_at) begin
          vif.araddr  = read_addr;
          vif.arprot  = 0;
          vif.arvalid = 1;
        end
        #1;
        address_fire = vif.awvalid && vif.awready;
        data_fire = vif.wvalid && vif.wready;
        read_fire = vif.arvalid && vif.arready;
        if (write_sent && vif.bvalid) begin
          write_edge.push_back(edges);
          write_resp.push_back(vif.bresp);
          write_sent = 0;
          address_done = 0;
          data_done = 0;
          next++;
        end
        if (read_sent && vif.rvalid) begin
          read_data = vif.rdata;
          read_open = 0;
        end
        if (read_fire) begin
          read_edge = edges + 1;
          read_sent = 1;
        end
        @(negedge vif.clk);
        if (address_fire) begin
          vif.awvalid  = 0;
          address_done = 1;
        end
        if (data_fire) begin
          vif.wvalid = 0;
          data_done  = 1;
        end
        if (address_done && data_done) write_sent = 1;
        if (read_fire) vif.arvalid = 0;
        if (++waited > 100_000) begin
          tb_error("timed access: no response in 100,000 cycles");
          break;
        end
      end
      drive_idle();
      lock.put();
    endtask

    task write_ok(logic [11:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp != RESP_OKAY && resp != RESP_RESET)
        tb_error($sformatf("write of 0x%03x answered %0d", addr, resp));
    endtask

    // Writes only the argument registers that changed, then pushes; the
    // caller holds the lock.
    task push_locked(logic [31:0] op, logic [31:0] src, logic [31:0] dst, output logic [1:0] resp);
      logic [1:0] arg_resp;
      if (op != shadow_op || ($urandom % 8) == 0) begin
        write_raw(REG_CMD_OP, op, arg_resp);
        shadow_op = op;
      end
      if (src != shadow_src || ($urandom % 8) == 0) begin
        write_raw(REG_CMD_SRC, src, arg_resp);
        shadow_src = src;
      end
      if (dst != shadow_dst || ($urandom % 8) == 0) begin
        write_raw(REG_CMD_DST, dst, arg_resp);
        shadow_dst = dst;
      end
      write_raw(REG_CMD_PUSH, $urandom, resp);
    endtask
  endclass

  // One command and what the model expects of it
  class sjp_cmd;
    int id;
    int opcode;
    int context_index;
    int context_field = -1;
    int tag;
    logic [31:0] src;
    logic [31:0] dst;
    sjp_key key;
    big_t operand;
    int words;
    bit [7:0] status_mask;
    bit check_result;
    bit check_untouched;
    big_t result;
    int observed_status = -1;
    int signature = -1;
    string note;

    function logic [31:0] op_word();
      int field = (context_field >= 0) ? context_field : context_index;
      return 32'(opcode[3:0]) | (32'(field[3:0]) << 8) | (32'(tag[7:0]) << 16);
    endfunction

    function string describe();
      return
          $sformatf("cmd#%0d op %0d ctx %0d tag 0x%02x %s", id, opcode, context_index, tag, note);
    endfunction
  endclass

  // Per-context state of the in-order model
  class sjp_context_state;
    sjp_key active;
    sjp_key staged;
    bit known = 1;
    bit shadow_pointer = 1;

    function sjp_context_state copy();
      sjp_context_state other = new();
      other.active = active;
      other.staged = staged;
      other.known = known;
      other.shadow_pointer = shadow_pointer;
      return other;
    endfunction

    function logic [31:0] bank_word();
      logic [2:0] slot_state[2];
      slot_state[shadow_pointer]  = (staged != null) ? BANK_READY : BANK_EMPTY;
      slot_state[!shadow_pointer] = (active != null) ? BANK_ACTIVE : BANK_EMPTY;
      return 32'(slot_state[0]) | (32'(slot_state[1]) << 4) | (32'(shadow_pointer) << 8);
    endfunction
  endclass

  // Completion checking in per-context push order
  class sjp_scoreboard;
    sjp_axi_mem mem;
    sjp_cmd pending[int][$];
    sjp_cmd finished[$];
    int outstanding = 0;
    int checked = 0;
    int compared = 0;

    function new(sjp_axi_mem mem);
      this.mem = mem;
    endfunction

    function void add(sjp_cmd cmd);
      pending[cmd.context_index].push_back(cmd);
      outstanding++;
    endfunction

    function void clear();
      pending.delete();
      finished.delete();
      outstanding = 0;
    endfunction

    function void completion(logic [31:0] word);
      int ctx = int'(word[11:8]);
      sjp_cmd cmd;
      int status = int'(word[18:16]);
      if (!word[31]) begin
        tb_error($sformatf("completion word 0x%08x without VALID", word));
        return;
      end
      if (!pending.exists(ctx) || pending[ctx].size() == 0) begin
        tb_error($sformatf(
                 "unexpected completion 0x%08x (ctx %0d tag 0x%02x status %s)",
                 word,
                 ctx,
                 word[7:0],
                 status_name(
                     status
                 )
                 ));
        return;
      end
      cmd = pending[ctx].pop_front();
      outstanding--;
      checked++;
      cmd.observed_status = status;
      finished.push_back(cmd);
      if (word[7:0] != cmd.tag[7:0] || word[15:12] != cmd.opcode[3:0]) begin
        tb_error($sformatf(
                 "%s: completion 0x%08x has tag 0x%02x opcode %0d, order broken",
                 cmd.describe(),
                 word,
                 word[7:0],
                 word[15:12]
                 ));
        return;
      end
      if (!cmd.status_mask[status]) begin
        tb_error($sformatf(
                 "%s: status %s, expected %s",
                 cmd.describe(),
                 status_name(
                     status
                 ),
                 mask_names(
                     cmd.status_mask
                 )
                 ));
        return;
      end
      if (status == ST_OK && cmd.check_result) begin
        big_t got = mem.read_big(cmd.dst, cmd.words);
        compared++;
        if (got != cmd.result)
          tb_error(
              $sformatf(
              "%s: result differs\n  expected %0h\n  observed %0h", cmd.describe(), cmd.result, got
              ));
      end
      if (status != ST_OK && cmd.check_untouched && cmd.words > 0 && !mem.holds_fill(
              cmd.dst, cmd.words, SENTINEL
          ))
        tb_error(
            $sformatf(
            "%s: status %s but the destination was written", cmd.describe(), status_name(status)));
    endfunction

    function int finish_index(sjp_cmd cmd);
      foreach (finished[i]) if (finished[i] == cmd) return i;
      return -1;
    endfunction

    function void report_left();
      foreach (pending[ctx]) begin
        foreach (pending[ctx][i])
        tb_error($sformatf("%s: no completion", pending[ctx][i].describe()));
      end
    endfunction
  endclass

  // Random command mix for the traffic test
  class sjp_cmd_gen;
    int contexts;
    rand int unsigned kind;
    rand int unsigned context_index;
    rand int unsigned input_kind;
    rand int unsigned key_pick;
    rand int unsigned bad_pick;
    rand int unsigned gap;

    constraint c_mix {
      kind dist {
        0 := 55,
        1 := 10,
        2 := 4,
        3 := 10,
        4 := 4,
        5 := 3
      };
      context_index < contexts;
      input_kind dist {
        0 := 1,
        1 := 1,
        2 := 2,
        3 := 12,
        4 := 1
      };
      key_pick < 16;
      bad_pick < 6;
      gap < 40;
    }

    function new(int contexts);
      this.contexts = contexts;
    endfunction
  endclass

  // Environment: host, memory, model and scoreboard with the in-order rules
  class sjp_env;
    sjp_host host;
    sjp_axi_mem mem;
    sjp_ref_model model;
    sjp_scoreboard sb;
    sjp_context_state ctx_state[];
    sjp_key keys[$];
    int next_id = 0;
    int next_tag = 0;
    logic [31:0] next_addr = 32'h0001_0000;
    int overflow_count = 0;
    bit before_ready = 0;

    function new(virtual sjp_axil_if host_vif, virtual sjp_axi_if mem_vif, int lanes, int contexts,
                 int max_bits);
      host = new(host_vif);
      mem = new(mem_vif);
      model = new(lanes, contexts, max_bits);
      sb = new(mem);
      ctx_state = new[contexts];
      reset_model();
      load_vectors();
    endfunction

    function void reset_model();
      foreach (ctx_state[c]) ctx_state[c] = new();
      sb.clear();
      host.forget_shadow();
    endfunction

    function void load_vectors();
      for (int bits = 1024; bits <= model.max_bits; bits += 512) begin
        sjp_key key = case_key($sformatf("%0d", bits));
        if (key != null) keys.push_back(key);
      end
    endfunction

    // Reads dv/tests/cases/rsa_<name>.txt and checks its numbers against the model
    function sjp_key case_key(string name);
      string build = (model.lanes >= 32) ? "large" : "small";
      string dir = "dv/tests/cases";
      sjp_key key;
      int half;
      void'($value$plusargs("CASES=%s", dir));
      key = sjp_key::from_file($sformatf("%s/rsa_%s.txt", dir, name), build);
      if (key == null) begin
        tb_error($sformatf("no vector file rsa_%s.txt in %s", name, dir));
        return null;
      end
      key.name = $sformatf("rsa_%s", name);
      half = key.bits / 2;
      if (key.r2 != model.r2_of(key.bits, key.n))
        tb_error($sformatf("R2 of %s differs from the model", key.name));
      if (key.r2p != model.r2_of(half, key.p) || key.r2q != model.r2_of(half, key.q))
        tb_error($sformatf("R2p or R2q of %s differs from the model", key.name));
      if (model.private_key_status(
              key.bits, key.n, key.p, key.q, key.qinv, key.r2p, key.r2q
          ) != int'(ST_OK))
        tb_error($sformatf("%s fails the model's private key checks", key.name));
      return key;
    endfunction

    function sjp_key key_of(int bits);
      foreach (keys[i]) if (keys[i].bits == bits) return keys[i];
      return null;
    endfunction

    // Allocates a buffer at a random 8-byte offset so bursts meet 4 KB edges
    function logic [31:0] alloc(int words);
      logic [31:0] addr = next_addr + 8 * ($urandom % 64);
      next_addr = (addr + 8 * words + 32'h100) & ~32'h7;
      if (next_addr > 32'h7000_0000) next_addr = 32'h0001_0000;
      return addr;
    endfunction

    function logic [31:0] place_key(sjp_key key);
      logic [31:0] addr = alloc(key.blob_words());
      mem.write_word(addr, key.header());
      mem.write_word(addr + 8, key.e);
      mem.write_big(addr + 16, key.n, key.words());
      mem.write_big(addr + 16 + 8 * key.words(), key.r2, key.words());
      if (key.is_private()) begin
        big_t fields[7] = '{key.p, key.q, key.dp, key.dq, key.qinv, key.r2p, key.r2q};
        logic [31:0] base = addr + 16 + 16 * key.words();
        foreach (fields[f]) begin
          if (fields[f] >> (64 * key.half_words()) != 0)
            tb_error($sformatf("%s: private field %0d wider than its blob field", key.name, f));
          mem.write_big(base + 8 * f * key.half_words(), fields[f], key.half_words());
        end
      end
      return addr;
    endfunction

    function int new_tag();
      next_tag = (next_tag + 1) % 256;
      return next_tag;
    endfunction

    // The in-order model of one context, applied at push time
    function void predict(sjp_cmd cmd);
      sjp_context_state state = ctx_state[cmd.context_index];
      cmd.check_result = 0;
      case (cmd.opcode)
        OP_KEY_LOAD: begin
          int status = model.key_status(
              cmd.key.header_bits, cmd.key.key_type, cmd.key.ebits, cmd.key.e, cmd.key.n, cmd.key.r2
          );
          if (status == int'(ST_OK) && cmd.key.is_private())
            status = model.private_key_status(
                cmd.key.header_bits,
                cmd.key.n,
                cmd.key.p,
                cmd.key.q,
                cmd.key.qinv,
                cmd.key.r2p,
                cmd.key.r2q
            );
          if (cmd.status_mask[ST_BUS_ERROR]) begin
            state.staged = null;
          end else begin
            cmd.status_mask = 8'(1 << status);
            state.staged = (status == ST_OK) ? cmd.key : null;
          end
        end
        OP_KEY_COMMIT: begin
          if (!state.known) cmd.status_mask = 8'(1 << ST_OK) | 8'(1 << ST_KEY_INVALID);
          else if (state.staged != null) cmd.status_mask = 8'(1 << ST_OK);
          else cmd.status_mask = 8'(1 << ST_KEY_INVALID);
          if (state.staged != null) begin
            state.active = state.staged;
            state.staged = null;
            state.shadow_pointer = !state.shadow_pointer;
          end
        end
        OP_RSA_PUBLIC: begin
          if (!state.known) begin
            cmd.status_mask = 8'(1 << ST_OK) | 8'(1 << ST_NO_KEY) | 8'(1 << ST_INPUT_RANGE);
          end else if (state.active == null) begin
            cmd.status_mask = 8'(1 << ST_NO_KEY);
          end else if (cmd.status_mask[ST_BUS_ERROR]) begin
            cmd.words = state.active.words();
          end else if (cmd.operand >= state.active.n) begin
            cmd.status_mask = 8'(1 << ST_INPUT_RANGE);
            cmd.words = state.active.words();
          end else begin
            cmd.status_mask = 8'(1 << ST_OK);
            cmd.check_result = 1;
            cmd.words = state.active.words();
            cmd.result = model.modexp(cmd.operand, state.active.e, state.active.n);
          end
        end
        OP_RSA_PRIVATE: begin
          sjp_key key = state.active;
          if (!state.known) begin
            cmd.status_mask = 8'(1 << ST_OK) | 8'(1 << ST_NO_KEY) | 8'(1 << ST_INPUT_RANGE) |
                8'(1 << ST_VERIFY_FAIL);
          end else if (key == null || !key.is_private()) begin
            cmd.status_mask = 8'(1 << ST_NO_KEY);
          end else if (cmd.status_mask[ST_BUS_ERROR]) begin
            cmd.words = key.words();
          end else if (cmd.operand >= key.n) begin
            cmd.status_mask = 8'(1 << ST_INPUT_RANGE);
            cmd.words = key.words();
          end else begin
            big_t m = model.crt_power(cmd.operand, key.p, key.q, key.dp, key.dq, key.qinv);
            cmd.words = key.words();
            if (model.modexp(m, key.e, key.n) != cmd.operand) begin
              cmd.status_mask = 8'(1 << ST_VERIFY_FAIL);
            end else begin
              cmd.status_mask = 8'(1 << ST_OK);
              cmd.check_result = 1;
              cmd.result = m;
            end
          end
        end
        default: cmd.status_mask = 8'(1 << ST_BAD_COMMAND);
      endcase
    endfunction

    // Pushes one command, predicts it on OKAY and returns the response
    task push(sjp_cmd cmd, output logic [1:0] resp);
      cmd.id = next_id++;
      host.lock.get();
      host.push_locked(cmd.op_word(), cmd.src, cmd.dst, resp);
      if (resp == RESP_OKAY) begin
        predict(cmd);
        sb.add(cmd);
      end else overflow_count++;
      host.lock.put();
    endtask

    task push_expect_ok(sjp_cmd cmd);
      logic [1:0] resp;
      push(cmd, resp);
      if (resp != RESP_OKAY)
        tb_error($sformatf("%s: push answered %0d, expected OKAY", cmd.describe(), resp));
    endtask

    function sjp_cmd make(logic [3:0] opcode, int context_index);
      sjp_cmd cmd = new();
      cmd.opcode = int'(opcode);
      cmd.context_index = context_index;
      cmd.tag = new_tag();
      cmd.src = 0;
      cmd.dst = 0;
      cmd.words = 0;
      cmd.status_mask = 0;
      return cmd;
    endfunction

    function sjp_cmd make_load(int context_index, sjp_key key);
      sjp_cmd cmd = make(OP_KEY_LOAD, context_index);
      cmd.key  = key;
      cmd.src  = place_key(key);
      cmd.note = key.name;
      return cmd;
    endfunction

    function sjp_cmd make_commit(int context_index);
      return make(OP_KEY_COMMIT, context_index);
    endfunction

    // A job with its operand placed in memory and a sentinel-filled result buffer
    function sjp_cmd make_job(int context_index, big_t operand, int words);
      sjp_cmd cmd = make(OP_RSA_PUBLIC, context_index);
      cmd.operand = operand;
      cmd.src = alloc(words);
      cmd.dst = alloc(words);
      mem.write_big(cmd.src, operand, words);
      mem.fill(cmd.dst, words, SENTINEL);
      cmd.check_untouched = 1;
      cmd.words = words;
      return cmd;
    endfunction

    function sjp_cmd make_private_job(int context_index, big_t operand, int words);
      sjp_cmd cmd = make_job(context_index, operand, words);
      cmd.opcode = int'(OP_RSA_PRIVATE);
      return cmd;
    endfunction

    // A private job on EM0 or EM1 of a vector key, whose result must also
    // equal the package's signature
    function sjp_cmd make_signing_job(int context_index, sjp_key key, int index);
      sjp_cmd cmd = make_private_job(context_index, key.em[index], key.words());
      cmd.key = key;
      cmd.signature = index;
      cmd.note = $sformatf("%s em%0d", key.name, index);
      return cmd;
    endfunction

    sjp_cmd signing_jobs[$];

    function void track_signature(sjp_cmd cmd);
      if (cmd.status_mask == 8'(1 << ST_OK) && cmd.result != cmd.key.sig[cmd.signature])
        tb_error($sformatf(
                 "%s: the model's CRT result differs from the package's signature", cmd.describe()
                 ));
      signing_jobs.push_back(cmd);
    endfunction

    task push_signing_job(int context_index, sjp_key key, int index);
      sjp_cmd cmd = make_signing_job(context_index, key, index);
      push_expect_ok(cmd);
      track_signature(cmd);
    endtask

    // Results of the tracked jobs that completed OK against the package's signatures
    function void check_signatures();
      foreach (signing_jobs[i]) begin
        sjp_cmd cmd = signing_jobs[i];
        if (cmd.observed_status != ST_OK) continue;
        if (mem.read_big(cmd.dst, cmd.key.words()) != cmd.key.sig[cmd.signature])
          tb_error($sformatf("%s: result differs from the package's signature", cmd.describe()));
      end
      signing_jobs.delete();
    endfunction

    task wait_operand_read(sjp_cmd cmd, int max_cycles, string what);
      int waited = 0;
      while (mem.read_watch_beats < cmd.words && waited < max_cycles) begin
        repeat (10) @(negedge host.vif.clk);
        waited += 10;
      end
      if (mem.read_watch_beats < cmd.words)
        tb_error($sformatf(
                 "%s: %s read %0d of its %0d operand words in %0d cycles",
                 what,
                 cmd.describe(),
                 mem.read_watch_beats,
                 cmd.words,
                 max_cycles
                 ));
    endtask

    task load_and_commit(int context_index, sjp_key key);
      push_expect_ok(make_load(context_index, key));
      push_expect_ok(make_commit(context_index));
    endtask

    task read_reg(logic [11:0] addr, output logic [31:0] data);
      host.read(addr, data);
    endtask

    // Pops completions into the scoreboard until nothing is outstanding
    task drain(int max_cycles, string what = "drain");
      int waited = 0;
      while (sb.outstanding > 0) begin
        logic [31:0] word;
        host.read(REG_CPL_DATA, word);
        if (word[31]) begin
          host.write_ok(REG_CPL_POP, $urandom);
          sb.completion(word);
        end else begin
          repeat (20) @(negedge host.vif.clk);
          waited += 24;
          if (waited > max_cycles) begin
            logic [31:0] status;
            host.read(REG_STATUS, status);
            tb_error($sformatf(
                     "%s: %0d commands outstanding after %0d cycles, STATUS 0x%08x",
                     what,
                     sb.outstanding,
                     max_cycles,
                     status
                     ));
            sb.report_left();
            sb.clear();
            return;
          end
        end
      end
    endtask

    // Pops completions until the given command has completed
    task drain_until(sjp_cmd cmd, int max_cycles, string what);
      int waited = 0;
      while (cmd.observed_status < 0 && sb.outstanding > 0) begin
        logic [31:0] word;
        host.read(REG_CPL_DATA, word);
        if (word[31]) begin
          host.write_ok(REG_CPL_POP, $urandom);
          sb.completion(word);
        end else begin
          repeat (20) @(negedge host.vif.clk);
          waited += 24;
          if (waited > max_cycles) begin
            tb_error($sformatf(
                     "%s: %s not complete after %0d cycles", what, cmd.describe(), max_cycles));
            return;
          end
        end
      end
      if (cmd.observed_status < 0)
        tb_error($sformatf("%s: %s never completed", what, cmd.describe()));
    endtask

    task wait_ready(int max_cycles);
      logic [31:0] status;
      int waited = 0;
      forever begin
        host.read(REG_STATUS, status);
        if (status[0]) break;
        repeat (50) @(negedge host.vif.clk);
        waited += 54;
        if (waited > max_cycles) begin
          tb_error($sformatf("READY not set after %0d cycles", max_cycles));
          break;
        end
      end
    endtask

    task check_reg(logic [11:0] addr, logic [31:0] expected, string what);
      logic [31:0] value;
      host.read(addr, value);
      if (value !== expected)
        tb_error($sformatf(
                 "%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, addr, value, expected));
    endtask

    // Waits for the bank register to settle on the model's quiet value
    task check_bank(int context_index, int max_cycles, string what);
      logic [31:0] value;
      logic [31:0] expected = ctx_state[context_index].bank_word();
      int waited = 0;
      forever begin
        host.read(REG_BANK_STATE + 12'(4 * context_index), value);
        if (value[8:0] == expected[8:0]) break;
        repeat (50) @(negedge host.vif.clk);
        waited += 54;
        if (waited > max_cycles) begin
          tb_error(
              $sformatf(
              "%s: BANK[%0d] reads 0x%03x, expected 0x%03x", what, context_index, value, expected));
          break;
        end
      end
    endtask
  endclass

endpackage
