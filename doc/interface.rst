Serenje-PKA interface
=====================

Serenje-PKA computes RSA modular exponentiations for moduli of 1,024 to
4,096 bits. Software writes commands into a register window on a 32-bit
AXI4-Lite slave. The block reads keys and operands from memory and writes
results back through a 64-bit AXI4 master, and it reports each finished
command in a completion queue with one interrupt. This document is the
contract for software and for verification. Everything seen at the ports
is specified here.

Builds and parameters
---------------------

One RTL serves both builds. The top level ``sjp_top`` has three parameters.

============ ===== ===== =============================================
parameter    large small meaning
============ ===== ===== =============================================
``LANES``    32    8     residue lanes
``CONTEXTS`` 16    4     key contexts
``MAX_BITS`` 4096  2048  largest modulus size
============ ===== ===== =============================================

A modulus size ``S`` is one of 1,024, 1,536, ..., ``MAX_BITS`` bits (a
multiple of 512). An operand of size ``S`` occupies ``S/64`` 64-bit words.

Ports
-----

There is one clock and one reset. Every input is sampled on the rising
edge of ``clk``.

==================== ====== ===== ===========================================
port                 dir    width description
==================== ====== ===== ===========================================
``clk``              in     1     clock, 96 MHz nominal
``rst_n``            in     1     active-low reset, asserted asynchronously
``irq``              out    1     level interrupt, see `Interrupt`_
``s_axil_aw*``       in/out       AXI4-Lite write address (``awaddr[11:0]``,
                                  ``awprot[2:0]``, ``awvalid``, ``awready``)
``s_axil_w*``        in/out       ``wdata[31:0]``, ``wstrb[3:0]``,
                                  ``wvalid``, ``wready``
``s_axil_b*``        out/in       ``bresp[1:0]``, ``bvalid``, ``bready``
``s_axil_ar*``       in/out       ``araddr[11:0]``, ``arprot[2:0]``,
                                  ``arvalid``, ``arready``
``s_axil_r*``        out/in       ``rdata[31:0]``, ``rresp[1:0]``,
                                  ``rvalid``, ``rready``
``m_axi_aw*``        out/in       AXI4 write address (``awaddr[31:0]``,
                                  ``awlen[7:0]``, ``awsize[2:0]``,
                                  ``awburst[1:0]``, ``awcache[3:0]``,
                                  ``awprot[2:0]``, ``awvalid``, ``awready``)
``m_axi_w*``         out/in       ``wdata[63:0]``, ``wstrb[7:0]``,
                                  ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``         in/out       ``bresp[1:0]``, ``bvalid``, ``bready``
``m_axi_ar*``        out/in       ``araddr[31:0]``, ``arlen[7:0]``,
                                  ``arsize[2:0]``, ``arburst[1:0]``,
                                  ``arcache[3:0]``, ``arprot[2:0]``,
                                  ``arvalid``, ``arready``
``m_axi_r*``         in/out       ``rdata[63:0]``, ``rresp[1:0]``,
                                  ``rlast``, ``rvalid``, ``rready``
==================== ====== ===== ===========================================

The master has no ID signals, so every transaction uses one ID and
responses return in order. It issues INCR bursts of 64-bit beats
(``awsize`` = ``arsize`` = 3) of 1 to 16 beats that never cross a 4 KB
boundary, with ``awcache`` = ``arcache`` = 4'b0011 and ``awprot`` =
``arprot`` = 3'b000. All addresses that software gives must be 8-byte
aligned. Write strobes are all ones except in the case of an abort during
writeback (see `Abort`_). At most four read bursts and four write bursts
are outstanding.

Reset
-----

``rst_n`` is the ARESETn of both AXI interfaces, so the interconnect and
the memory behind the master must be reset with the block. A response to a
transaction issued before reset must not arrive after it. While ``rst_n``
is low, the block drives every ``valid`` and ``ready`` output low, accepts
no transfer and does not raise ``irq``. The reset is released inside the
block through a two-stage synchronizer. Call the first rising edge of
``clk`` at which ``rst_n`` is sampled high edge 1. The outputs are still
low after edges 1 and 2, can rise after edge 3, and the slave accepts its
first register access at edge 4 at the earliest. An access presented in
the first cycle after reset therefore waits for ``awready`` or
``arready`` and completes normally, and every register reads its reset
value.

Reset clears every queue, every context and every bank, so all contexts
are empty afterwards. The block then runs its initialization on its own.
It clears the key store, the constant memories, the lanes' working
memories and the sequencer's redundant store, and builds the channel
tables. ``STATUS.READY`` is 0 until all of this is done. Commands can be
pushed before that. They wait in the command queue and run once ``READY``
is 1.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets in a 4 KB window.
Byte strobes are ignored, so every write writes the whole register. A write
to a read-only register or an unmapped offset is ignored with an OKAY
response, and a read of an unmapped offset returns 0. Bits outside a
register's fields are ignored on write and read 0, and a write-only
register reads 0. The only error response is SLVERR on a push to a full
command queue.

============= ======== ====== ==================================================
offset        name     access contents
============= ======== ====== ==================================================
0x000         ID       RO     0x534A5041
0x004         VERSION  RO     0x00010000
0x008         CONFIG   RO     ``[7:0]`` LANES, ``[15:8]`` CONTEXTS,
                              ``[23:16]`` MAX_BITS / 64
0x00C         STATUS   RO     ``[0]`` READY, ``[12:8]`` commands outstanding
                              (0 to 16), ``[20:16]`` completions queued
                              (0 to 16)
0x010         ERROR    RW1C   ``[0]`` OVERFLOW: a push was refused
0x020         CMD_OP   RW     ``[3:0]`` opcode, ``[11:8]`` context,
                              ``[23:16]`` tag
0x024         CMD_SRC  RW     source address: key blob or input operand
0x028         CMD_DST  RW     destination address of the result
0x02C         CMD_PUSH WO     any write pushes CMD_OP, CMD_SRC and CMD_DST
0x030         CPL_DATA RO     head of the completion queue, see below
0x034         CPL_POP  WO     any write removes the head completion
0x040         IRQ_STAT RW1C   ``[0]`` CPL: completion queue not empty
                              (level, write has no effect), ``[1]`` OVERFLOW
                              (copy of ERROR.OVERFLOW, write 1 clears both),
                              ``[2]`` READY_EVENT: set when READY rises
0x044         IRQ_EN   RW     enable for each IRQ_STAT bit, reset 0
0x048         ABORT    WO     ``[3:0]`` context to abort
0x100 + 4·c   BANK[c]  RO     bank state of context ``c``, see below
============= ======== ====== ==================================================

CMD_OP, CMD_SRC and CMD_DST reset to 0 and keep their values after a push,
so a sequence of commands can change only the fields that differ. A
context number at or above CONTEXTS in CMD_OP or ABORT is taken modulo
CONTEXTS (the upper bits are ignored).

``CPL_DATA`` holds ``[7:0]`` tag, ``[11:8]`` context, ``[15:12]`` opcode,
``[18:16]`` status and ``[31]`` VALID. With an empty queue it reads 0. A
pop of an empty queue is ignored.

``BANK[c]`` holds ``[2:0]`` the state of slot 0, ``[6:4]`` the state of
slot 1 and ``[8]`` the shadow pointer (the slot that the next KEY_LOAD
uses). Slot states are EMPTY 0, LOADING 1, READY 2, ACTIVE 3, RETIRED 4
and ZEROIZING 5.

Interrupt
---------

``irq`` is high while ``IRQ_STAT & IRQ_EN`` is not zero. It follows
``IRQ_STAT & IRQ_EN`` one cycle later. It is a level output of a register
and has no combinational path from any input.

Commands
--------

A command is written as an opcode, a context, an 8-bit tag chosen by
software and up to two addresses, then pushed. The queue holds 16
commands. A command holds its place from the push until its completion
has been written into the completion queue, so at most 16 commands are
outstanding. A push
while 16 are outstanding gets SLVERR and sets OVERFLOW, and the command is
dropped. Tags are not checked for uniqueness.

=========== ====== ================================ ===============
opcode      value  CMD_SRC                          CMD_DST
=========== ====== ================================ ===============
KEY_LOAD    1      key blob                         unused
KEY_COMMIT  2      unused                           unused
RSA_PUBLIC  3      input operand                    result
RSA_PRIVATE 4      input operand                    result
=========== ====== ================================ ===============

Any other opcode completes with BAD_COMMAND in its context's order.

Completion status
-----------------

============= ===== ========================================================
status        value meaning
============= ===== ========================================================
OK            0     done (a job's result is written)
ABORTED       1     the command was ended by an abort of its context
NO_KEY        2     RSA_PUBLIC or RSA_PRIVATE on a context without an
                    ACTIVE bank, or RSA_PRIVATE on a bank that holds a
                    public key
KEY_INVALID   3     a key field or the bank check failed, or KEY_COMMIT
                    found no READY slot
INPUT_RANGE   4     the input operand is not below N
VERIFY_FAIL   5     the private result failed its check and was not written
BUS_ERROR     6     an AXI error response (SLVERR or DECERR) on a transfer
                    of this command
BAD_COMMAND   7     unknown opcode
============= ===== ========================================================

A state machine that finds itself in an unused encoding, which only a
fault such as an upset can cause, ends its work with an error rather than
wait, and only once the work it started has stopped. A job then completes
BUS_ERROR and writes no result. This holds for a product that ends failed
other than by the verify check, for a fault of a conversion or of the
job's own control, and for a fault of its queue entry. Only a fault that comes
while the result is converted and written, or after that, can leave the
result written, and a burst already requested is then finished with its
write strobes off.
A private job still has its working memory cleared before that
completion. A KEY_LOAD completes KEY_INVALID and its slot is zeroized, also
when the slot itself faults while it is loaded or when a program of key
setup ends failed. A KEY_COMMIT whose queue entry faults completes
KEY_INVALID, but it may already have swapped, so ``BANK[c]`` shows which
slot is active. A zeroization that meets a failed program runs once more.
A fault in the table build after reset leaves STATUS.READY at 0 until the
next reset. An upset from one used encoding to another is not detected.

Memory formats
--------------

Numbers in memory are little-endian arrays of 64-bit words (the least
significant word first, each word little-endian).

An input operand and a result of a job on a key of size ``S`` are ``S/64``
words. A result is always reduced into ``[0, N)``. The input must be below
``N``, otherwise the job completes with INPUT_RANGE and writes nothing.

RSA_PUBLIC writes ``c^e mod N``. RSA_PRIVATE writes ``c^d mod N``,
computed from p, q, dp, dq and qinv, and only after checking that the
result raised to e gives back ``c`` modulo N. If that check fails the job
completes VERIFY_FAIL and writes nothing. RSA_PRIVATE on a bank that holds
a public key completes NO_KEY and reads nothing.

Before the completion of an RSA_PRIVATE that issued on a private key is
written, whatever its status, the block overwrites with zeros the
context's working vectors, their redundant store entries, the context's
key store scratch words, and the temporaries and redundant script words
of the three job slots that every context shares. The status is decided
at the edge at which this clear starts, and an abort whose edge is at that
edge or later does not change it.
Before the completion of a KEY_LOAD is written, whatever its status, key
setup overwrites its own working vectors with zeros in the same way. No
port reads these memories.

A public key blob is:

========================= ==================================================
word                      contents
========================= ==================================================
0                         header: ``[15:0]`` S in bits, ``[23:16]`` key type
                          (0 public, 1 private), ``[39:32]`` length of e in
                          bits (``ebits``), other bits 0
1                         e, bits 63:0
2 ... 1+S/64              N
2+S/64 ... 1+2·S/64       R2 = M² mod N, with M as defined below
========================= ==================================================

A private key blob has the same header with key type 1, and continues
after R2 with seven fields of ``S/128`` words each.

========================= ==================================================
word                      contents
========================= ==================================================
2+2·S/64 ...              p
2+2·S/64+S/128 ...        q
2+2·S/64+2·S/128 ...      dp = d mod (p-1)
2+2·S/64+3·S/128 ...      dq = d mod (q-1)
2+2·S/64+4·S/128 ...      qinv = q^-1 mod p
2+2·S/64+5·S/128 ...      R2p = M_p² mod p
2+2·S/64+6·S/128 ...      R2q = M_p² mod q
========================= ==================================================

``M_p`` is the ``M`` of the class of ``S/2`` bits (see `Channels and the
constant M`_), the class in which the primes are used.

KEY_LOAD checks the following, reading only as much of the blob as it
needs. Any failure completes KEY_INVALID and leaves the slot EMPTY.

* S is a multiple of 512 between 1,024 and MAX_BITS.
* The key type is 0 or 1.
* ``ebits`` is between 1 and 64 and bit ``ebits``-1 of e is 1, with every
  higher bit of e 0.
* N is odd and greater than 1.
* R2 is below N.
* The bank check: N is invertible modulo every left channel modulus of
  its class, and a fixed test value survives a round trip into and out of
  Montgomery form with the given R2.

A private key must also pass these checks.

* p and q are odd and exactly S/2 bits long (bit S/2-1 is 1).
* p·q = N.
* qinv, R2p are below p, and R2q is below q.
* qinv·q ≡ 1 (mod p).
* The bank check for p with R2p and for q with R2q, as for N, in the
  class of S/2 bits.

dp and dq are not checked. A wrong dp or dq gives a wrong signature, which
the verify step of RSA_PRIVATE catches.

Channels and the constant M
---------------------------

The arithmetic runs in a residue number system. The channel moduli are
``2^32 - c``. Take the odd values ``c`` from 1 to 4,095 in increasing
order. The list of moduli is first every ``2^32 - c`` that is prime, then
every ``2^32 - c`` that is composite with all its prime factors above
4,096, each group in increasing ``c``. Entry ``2i`` of this list is left
channel ``i`` (``M_i``) and entry ``2i+1`` is right channel ``i``. The
first entries are ``c`` = 5, 17, 65, 99, 107, 135 and so on. The header
``sjp_moduli.h`` lists the first 258, which is as many as the large
build uses.

A key of size ``S`` uses class ``a``, the smallest integer with
``32·LANES·a >= S``. Its left base has ``k = LANES·a + 1`` channels and
``M`` is the product of left channels 0 to ``k-1``. R2 in the blob is
``M² mod N`` for this ``M``. The class, and so ``M``, depends on the build.

====== ============ ============ ================ ================
S      large: a, k  small: a, k  large, primes    small, primes
====== ============ ============ ================ ================
1024   1, 33        4, 33        1, 33            2, 17
1536   2, 65        6, 49        1, 33            3, 25
2048   2, 65        8, 65        1, 33            4, 33
2560   3, 97        (none)       2, 65            (none)
3072   3, 97        (none)       2, 65            (none)
3584   4, 129       (none)       2, 65            (none)
4096   4, 129       (none)       2, 65            (none)
====== ============ ============ ================ ================

The primes of a private key of size ``S`` use the class of ``S/2`` bits,
given in the last two columns, and ``M_p`` is its ``M``.

Contexts and banks
------------------

Each context has two bank slots. A slot holds a key and the constants
derived from it. At most one slot of a context is ACTIVE. Every context
also has a shadow pointer, which names the slot that its next KEY_LOAD
fills. It is 1 after reset and changes only when a KEY_COMMIT succeeds.

The slot states change as follows.

============ =========================== ===================================
from         event                       to
============ =========================== ===================================
EMPTY, READY KEY_LOAD starts on it       LOADING
LOADING      load passes every check     READY (when the clear of its
                                         working vectors is done, and its
                                         completion follows in its
                                         context's order)
LOADING      load fails                  EMPTY (key setup clears every word
                                         of the slot before it reports)
LOADING      load is aborted             ZEROIZING
READY        KEY_COMMIT                  ACTIVE (the old ACTIVE slot becomes
                                         RETIRED, or ZEROIZING if no job
                                         holds it)
RETIRED      last job holding it ends    ZEROIZING
ZEROIZING    every word cleared          EMPTY
============ =========================== ===================================

Command order
-------------

Commands of one context take effect in push order, with the exceptions
below. Commands of different contexts are independent, and the order in
which they finish is free.

* A job (RSA_PUBLIC, RSA_PRIVATE, or an unknown opcode) issues when every
  earlier job of its context has issued, the context has no running job,
  no earlier KEY_COMMIT of the context is still waiting, and READY is 1.
  At issue it pins the ACTIVE bank and uses only that bank until it ends,
  even if a commit replaces it meanwhile. An RSA_PUBLIC or RSA_PRIVATE
  without an ACTIVE bank completes NO_KEY at once. An unknown opcode
  completes BAD_COMMAND, with or without an ACTIVE bank.
* A KEY_LOAD does not hold back later jobs of its context. It starts when
  every earlier KEY_LOAD and KEY_COMMIT of its context has finished, the
  context's shadow slot is EMPTY or READY, and no other load is running
  (a load runs until the clear of its working vectors is done, even if its
  completion then waits behind earlier commands of its context).
  Of the loads able to start, the oldest pushed starts first. A load into
  a READY slot replaces the staged key.
* A KEY_COMMIT takes effect when every earlier command of its context has
  taken effect (jobs issued, loads finished). If the shadow slot is READY,
  it becomes ACTIVE, the shadow pointer flips and the previous ACTIVE slot
  is retired. Otherwise the commit completes KEY_INVALID and changes
  nothing. A running job keeps the bank that it pinned. A retired slot is
  zeroized when no job holds it any more.
* Completions are written into the completion queue in push order within
  a context, and in finishing order across contexts. A completion that
  finds the completion queue full waits, and so do the later completions
  of its context. Nothing is dropped.

For example, a context with K0 ACTIVE, a running job J1, and the queue
J2, LOAD K1, COMMIT, J3 runs J2 on K0 (once J1 is done), runs LOAD K1
alongside, swaps after J2 has issued and K1 is READY, and runs J3 on K1.
A later LOAD K2 waits for that COMMIT, so it cannot replace K1 first.

Abort
-----

A write of ABORT with context ``c`` ends the commands of ``c`` that were
pushed before the write and have not taken effect. A command has taken
effect when it has finished (a job that ended, a load whose clear is
done, even while its completion waits, or a commit that swapped or
failed). `Requests in the same cycle`_ gives the edge at which each ends.
Such commands keep their status. Every other command pushed before the
abort completes ABORTED. In detail:

* A waiting job, load or commit completes ABORTED.
* A running job stops at its next Montgomery-product boundary. Its
  products drain and are discarded, and it completes ABORTED. An
  RSA_PRIVATE whose status is already decided (see `Memory formats`_)
  keeps it. If it is
  writing its result, the abort reaches the write channel within 8 cycles
  of the cycle in which the ABORT write is accepted. Every result beat
  first offered after that is still sent, with ``wstrb`` 0, so the bursts
  of the result complete without changing memory.
* A running KEY_LOAD stops. It writes nothing more into its slot, waits
  for its outstanding reads and lane work to drain, and then its slot is
  zeroized and becomes EMPTY. It completes ABORTED once that is done.
* The ACTIVE slot and a READY slot are kept.

Commands pushed after the abort follow `Command order`_, so a job among
them issues once the aborted job has drained. Completions of an aborted
context still come in push order. No other context is affected beyond the
time it gains on the shared lanes. An abort of a context with nothing
outstanding does nothing.

Requests in the same cycle
--------------------------

Requests from the host and events inside the block can meet on one
register, queue or bank in the same clock cycle. Two rules of the register
window decide most of these meetings. A register write takes effect at the
rising edge of ``clk`` at which its ``bvalid`` rises (a refused push
included), and a read returns the register values from before the edge
at which ``arvalid`` and ``arready`` are both high. A read therefore sees
exactly the writes that took effect at earlier edges. The slave also
takes one write at a time. It accepts no new write address or data until
the response of the previous write has been accepted, so two register
writes never take effect at the same edge, and writes take effect in the
order of their responses. An ABORT write takes effect in the context
manager one edge after its ``bvalid`` rises, which is the edge called the
abort's edge below.

The outcome of every meeting is fixed. The order is free only where the
table says so.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests meeting at one edge
     - outcome
   * - a read and a write of the same register (for example a CPL_DATA read with a CPL_POP)
     - the read returns the value from before the write, so CPL_DATA returns the head that the pop removes
   * - CPL_POP and a completion entering the queue
     - the pop removes the old head and the new completion is queued behind it, and STATUS keeps its count of completions queued. If the queue was empty, the pop is ignored and the new completion becomes the head. If it held 16, the new completion enters at a later edge.
   * - CMD_PUSH and a completion that frees an entry
     - the push sees the count from before that edge, so it is refused if 16 commands were outstanding. If it is taken, STATUS keeps its count of commands outstanding.
   * - a clear of ERROR.OVERFLOW or IRQ_STAT.OVERFLOW and a refused push
     - never meet, because both are register writes. A clear written after the refused push clears OVERFLOW, and a push refused after the clear sets it again.
   * - a write of IRQ_STAT that clears READY_EVENT and the rise of READY
     - READY_EVENT stays set
   * - the abort's edge and a job issue, a commit swap or a load start of the aborted context
     - the abort wins. The command has not taken effect, so it completes ABORTED, and the commit does not swap.
   * - the abort's edge and the end of a running job or load of the aborted context
     - the job or load has taken effect and keeps its status, and an abort at any earlier edge ends it ABORTED. A job that writes a result ends at the third edge after the response of its last result burst is taken (``m_axi_bvalid`` and ``m_axi_bready`` high), and an abort up to two edges after that response ends it ABORTED with its result written. An RSA_PRIVATE on a private key that writes nothing ends at the edge at which its status is decided, which no port shows, and its completion follows the clear of its working vectors. Any other job ends four edges before its completion enters the completion queue, if the queue has room and no earlier completion waits. A job that completes at issue (BAD_COMMAND, or NO_KEY without an ACTIVE bank) ends one edge after its issue, which is two edges before its completion enters the queue under the same condition. A load ends at the edge at which its slot becomes READY, or EMPTY if it fails. A BANK[c] read taken at the next edge is the first to return that state, and the slot keeps it.
   * - a push and an abort of the same context
     - never meet, because both are register writes. A command whose push took effect before the ABORT write is aborted, and one pushed after it runs normally.
   * - completions of two contexts ready at one edge
     - they enter the completion queue at successive edges, the lower context number first. Otherwise the completion that has waited longest enters first.
   * - a KEY_LOAD whose slot is ZEROIZING
     - the load waits. It starts at the earliest one edge after the slot becomes EMPTY, so BANK[c] reads EMPTY for at least one cycle in between.
   * - a zeroization and a load both waiting for key setup
     - the zeroization starts first
   * - products of two contexts ready for the lanes
     - granted round-robin (see `Timing and throughput`_), so the order between contexts is free

Timing and throughput
---------------------

Commands of different contexts share the lanes. Montgomery products are
granted round-robin across contexts with work ready. Key setup has its own
share of at least 3/8 of the lane issue cycles whenever it has work, and
at most 3/8 when jobs also want the lanes. An RSA_PUBLIC job runs a fixed
sequence of Montgomery products whose number depends only on ``ebits``, so
its lane time does not depend on the bits of e or on the input. An
RSA_PRIVATE job runs a fixed sequence set by ``S`` and ``ebits``, so its
lane time does not depend on dp, dq or the input either.

The conversions into and out of residues take a fixed number of cycles
too, whatever the values converted. With no other command outstanding, no
bank being zeroized and the same wait states on both AXI ports, a job that
completes OK therefore takes the same number of cycles from its push to
its completion entering the queue for any input and any e, dp and dq of
the same lengths. That number is set by the opcode, ``S``, ``ebits`` and
the operand and result addresses. Wait states, the zeroization of a
retired bank and the work of other commands lengthen it.
