// Left-base moduli of the reverse converter, included after sjp_tables.vh by a
// module that sets K_MAX, C_W and CH_W

// The generated functions decode every index of both bases. We pack only the
// left channels into constants, which keeps the ROMs built from them small.
function [K_MAX*C_W-1:0] left_c_table;
  input integer count;
  integer channel;
  begin
    left_c_table = {(K_MAX * C_W) {1'b0}};
    for (channel = 0; channel < count; channel = channel + 1) begin
      left_c_table[channel*C_W+:C_W] = sjp_modulus_c({channel[CH_W-1:0], 1'b0});
    end
  end
endfunction

localparam [K_MAX*C_W-1:0] LEFT_C = left_c_table(K_MAX);
