Serenje-PKA architecture
========================

Serenje-PKA computes ``x^e mod N`` for RSA moduli of 1,024 to 4,096 bits
in a residue number system (RNS). Numbers are held as 32-bit residues in
two bases of pseudo-Mersenne moduli plus a redundant channel modulo
``2^32``, and a Montgomery product is a few elementwise products and two
base extensions. The residues are spread over a shared array of lanes that
run one multiply-accumulate per cycle each. Key contexts hold keys, and a
context's key can be replaced while the others keep signing.

The arithmetic follows "A Multi-layer Recursive Residue Number System"
(Hollmann, Rietman, de Hoogh, Tolhuizen, Gorissen). We use one layer of
it, with 32-bit moduli, and leave out its table-lookup construction and its
8-bit moduli.

Block diagram
-------------

.. code-block:: text

   AXI4-Lite --> host port --> context manager --+--> exponentiation controller
                  (regs, cmd/cpl queues, irq)    |       (job engine per context)
                                                 +--> key setup (+ key store)
                                                 |
             job slots 0, 1, 2 <-----------------+  service slot 3 <-- key setup
                          \        |         /
                           base-extension sequencer
                                   | one lane op per cycle
                        +----------+-----------+
                        |  lane array (L lanes) |<-- forward converter <--+
                        |  adder tree, checks   |--> reverse converter --+
                        +-----------------------+                        |
                                                      AXI4 master <------+

Builds
------

============ ===== ======== =========== ===================== ==========
build        lanes contexts max bits    classes A             k_max
============ ===== ======== =========== ===================== ==========
large        32    16       4,096       4                     129
small        8     4        2,048       8                     65
============ ===== ======== =========== ===================== ==========

Channels and classes
--------------------

Every base modulus is ``2^32 - c`` with ``c`` odd and below 2^12. Only 194
such values are prime, so the list continues with composites whose prime
factors are all above 2^12. Two such values differ by less than 2^12, so
they share no factor and the whole list is pairwise coprime. Left channel
``i`` takes entry ``2i`` of the list and right channel ``i`` entry
``2i+1``, so the small build uses a prefix of the large build's channels,
and all of them are prime. ``scripts/gen_moduli.py`` writes the list, the
inversion exponents ``phi(m) - 1`` and the constant tables below into
``rtl/include/sjp_tables.vh``.

Class ``a`` has ``k = L·a + 1`` channels per base, for ``a = 1 … A``. A
modulus of ``S`` bits uses the smallest class with ``32·L·a >= S``.
Channel ``i`` sits in lane ``i mod L``, row ``i / L``. Every lane holds
rows ``0 … a-1`` of a class, and lane 0 also holds row ``a``, the tail
channel. The tail of class ``a`` is an ordinary row of class ``a+1``, so
the placement of a channel never depends on the class.

Pseudo-residues
---------------

A lane result is a 32-bit number congruent to the residue, not the
residue itself. Values in ``[2^32 - c, 2^32)`` are therefore legal, and a
residue ``r < c`` usually comes out as ``r + m``. We never reduce fully in
a product. Every equality test (the bank check and the verify step) first
makes both sides canonical by subtracting ``m`` once where the value is at
least ``m``.

The reducer folds a sum ``s`` of up to 72 bits as ``s = h·2^32 + l ≡ h·c
+ l``. Three folds bring it below ``2^32 + 2^13``, and one conditional
step of ``-2^32 + c`` finishes it. With ``c = 0`` the same hardware
reduces modulo ``2^32``, which the redundant channel and its partial sums
use.

The Montgomery product
----------------------

A product computes ``z ≡ x·y·M^-1 (mod N)`` from ``x`` and ``y`` given in
both bases and the redundant channel ``m_r = 2^32``. We factor the
constants so that the large tables depend neither on N nor on the class
(section II of "A Multi-layer Recursive Residue Number System", after
"A full RNS implementation of RSA" by Bajard and Imbert, with the
redundant modulus of "Fast base extension using a redundant modulus in
RNS" by Shenoy and Kumaresan for the second extension).

1. ``h = x·y`` in every channel.
2. ``mu_i = h_i·C_i mod M_i`` with the key constant ``C_i = |-N^-1 (M/M_i)^-1|``.
3. First extension (approximate). ``s_t = sum_i mu_i·|M_i^-1|_{m_t}`` for
   every right channel and for ``m_r``, so that ``M·s`` is ``u = sum_i
   mu_i·M/M_i`` in those channels.
4. ``xi_j = h_j·A_j + s_j·B_j`` with the class constant ``A_j = |M^-1
   (M'/M'_j)^-1|`` and the key constant ``B_j = |N (M'/M'_j)^-1|``. The
   right result is ``z_j = xi_j·|M'/M'_j|``, and the redundant result is
   ``z_r = h_r·|M^-1| + s_r·N`` modulo ``2^32``, which is exact.
5. Second extension (exact). ``t_i = sum_j xi_j·|M'_j^-1|_{M_i}`` and
   ``sigma = sum_j xi_j·|M'_j^-1|_{2^32}``. Then ``q = sigma -
   z_r·|M'^-1| mod 2^32`` is the exact number of ``M'`` to remove, and
   ``z_i = |M'|_{M_i}·(t_i - q)``.

Sums of products are accumulated unreduced and reduced once (postponed
reduction). The matrices ``|M_i^-1|`` modulo every channel of the other
base do not depend on the class, so one table in each lane serves every
size.

Bounds
------

Let ``k`` be the class's channel count and ``delta = max c / (2^32 - max
c) < 2^-20``. Every channel value is below ``2^32``, so the approximate
extension gives ``u < k (1 + delta) M``. For inputs ``x, y < (k+2) N`` the
result ``z = (x y + u N) / M`` satisfies

``z < (k+2)^2 N^2 / M + k (1 + delta) N < (k+2) N``  provided
``(k+2)^2 N <= M``.

The same bound puts ``z`` below ``M'``, which the exact extension needs,
and gives ``0 <= q <= k``. Products therefore chain without any correction.
Conversions give values below ``N``, and the constants ``1`` and ``R2``
are below ``N``, so every product input in a job is within the bound.

For the largest modulus of class ``a`` (``N = 2^S - 1`` with ``S = 32 L
a``) we have ``M >= (2^32 - 2^12)^k > 2^{32k} (1 - k 2^-20)`` and
``(k+2)^2 N < (k+2)^2 2^{32(k-1)}``, so the condition holds when ``(k+2)^2
< 2^32 (1 - k 2^-20)``. With ``k <= 129`` the left side is at most 17,161,
so every size of both builds meets it with about 18 bits to spare. The
result of the final product by one is below ``(k+1) N``, so the reverse
converter's quotient by N is at most ``k``.

Units
-----

================== =====================================================
unit               does
================== =====================================================
host port          AXI4-Lite registers, command acceptance, completion
                   queue, interrupt, and the 64-bit AXI4 master
context manager    bank slots and their states, pins, commit, abort,
                   per-context order, completion order, product arbiter
forward converter  binary words to residues by Horner steps
lane array         L lanes with MAC, reducer and RAMs, the broadcast bus,
                   the adder tree and the check units
sequencer          expands programs into lane operations, four slots,
                   hazards, the redundant channel
key setup          table build after reset, key loads, zeroization, and
                   the key store
exponentiation     one job engine per context running the ladder
controller
reverse converter  mixed-radix conversion, reconstruction, final reduction
================== =====================================================

Lane operations
~~~~~~~~~~~~~~~

The sequencer drives every lane with one operation word per cycle. A
multiply-accumulate takes its first operand from working RAM port 0, from
the broadcast bus or as ``m - bus``, and its second from working RAM port
1, the constant RAM, the constant 1, or a choice between port 1 and 1 made
by a bit of the lane's own inversion exponent. It adds the 64-bit product
into one of the slot's accumulators. On the last term of a sum the lane
reduces it and delivers it to the working RAM, the adder tree, the
constant-write register or the check unit. A constant RAM write is an
operation of its own, because that RAM has one port.

A fence bit asks the lane array to report when an operation has landed,
and the sequencer uses it for the barrier between dependent phases. There
are two kinds. A short fence covers the working-RAM writes of its slot and
returns early enough that the dependent operation issues exactly
``WRITE_LATENCY`` (11) cycles after the fenced one, which is the first
cycle whose read sees the written word. A long fence also covers the adder
tree, the check units and the constant registers of its slot, and returns
20 cycles after issue in the large build. The operation word
carries the kind. Product programs use short fences only. Raw service
operations use long fences. The array returns the two kinds on separate
outputs, each naming its slot, because a short fence can overtake a long
one of the same slot. A program engine counts only the short fences of its
own slot, and key setup's barrier between raw operations counts only the
long fences of the service slot.

A product has four tree results, and each has its own wait. The tail sum
``s`` of the first extension is needed by the tail row of ``xi``, the
``m_r`` sum ``s_r`` by ``z_r`` in the redundant channel, the tail sum
``t`` of the second extension by the tail row of ``z``, and ``sigma`` by
``q``. The tree returns results in issue order, and a slot's tail register
is cleared when its second extension starts, so a stale first tail can
never satisfy the second wait.

Extensions
~~~~~~~~~~

In an extension each lane owns its target rows ``0 … a-1``. The sources
are broadcast one per cycle from their lanes, and every lane adds the
source into each of its own targets, so the ordinary targets take ``a·k``
cycles. The tail target and ``m_r`` would leave lane 0 with extra work, so
we split them. Every lane sums its own source rows for the tail and for
``m_r`` (at most ``a+1`` cycles each), and a pipelined adder tree adds the
L partial sums and reduces them. One extension therefore takes ``a·k +
2(a+1)`` cycles, 136 for a 2,048-bit key in the large build.

Slots and arbitration
~~~~~~~~~~~~~~~~~~~~~

The sequencer has three job slots (0 to 2) and a service slot (3). Every
lane keeps a separate set of ``A+2`` accumulators, a constant register and
a check unit for each slot, and the sequencer keeps three scratch vectors
and a redundant-channel script per slot, so the slots never wait on each
other's state. A phase starts only when the phase it depends on has
landed, and the other slots issue meanwhile. Among the job slots a ready
short step (an elementwise phase or the partial sums of a tail) goes
first, so that its barrier runs out while another program's long
extension stream keeps the lanes busy. Otherwise the oldest program with a
ready operation issues, so the oldest product runs as fast as its own
barriers allow and the younger ones fill its waits. The context manager
grants a free job slot to the next context with a product
ready, round-robin, so contexts share the lanes at product boundaries.

The lane arbiter in the context manager picks the context and the slot
from registers only, a cycle ahead of the handshake. A context is eligible
when its product request is up and none of its slots is still offering,
and the pick is the first eligible context after the one picked last, in
the lowest free slot. In the next cycle the arbiter raises ``prod_ready``
for that context and the slot offers the product to the sequencer, both
only if the request is still up. A request withdrawn in between therefore
never runs, and the slot becomes free again.

===== ================================ ================== ================
cycle lane arbiter                     context's products sequencer slot
===== ================================ ================== ================
t     picks context c and slot s       request up         idle
t+1   ``prod_ready[c]``, slot s offers handshake          accepts
t+2   can pick c again                 next request up    runs
===== ================================ ================== ================

A context's products can thus be granted every second cycle at most. This
costs nothing while a product waits for a free slot, because a slot is
freed by its registered done either way, and it takes the arbiter and the
controller's request logic out of one combinational path. A slot can also
be held empty for another user (``job_hold_request``). The hold is granted
once the slot is free, and the slot is not picked until the request drops.

A product has six barriers, and with short fences each costs about 11
cycles, so a product alone keeps the lanes busy for its issue cycles only
(about 90 in class 1, and about 300 of the 349 cycles of a dependent
class-2 product in test ``seq_large``). At class 2 and above two programs
fill each other's waits. At class 1 two slots keep the lanes only about
90% busy (about 100 cycles per product), which would put an RSA-2048 CRT
operation (four independent class-1 products per ladder step) over its
budget. The third job slot raises that share, and in a ladder it also
takes the next step's first product while the current step runs, so that
product waits in the slot for its operands instead of in the context
manager.

A program in a slot waits before its first operation until no older
program still has to write a vector that it reads, read a vector that it
writes, or write a vector that it writes. Age is the order of acceptance
into the slots, and the context manager offers the products of one
context in program order, one offer at a time, so a context's products
are always accepted in the order of its ladder. An older program counts as
finished when its last short fence has returned and its ``m_r`` word is
stored, which is the first cycle in which a younger program's read sees
the result. A write-after-read wait ends earlier, once the older program
has issued every lane operation that reads its operand vectors and its
redundant channel has read their ``m_r`` words. The lanes run operations
in issue order, so a later write cannot overtake those reads. A program
once accepted always runs to completion, even when
its job is aborted, so no tree result or fence is ever left for the next
program of the slot. The aborted job only stops offering products, and
the results of its last products are discarded.

The service slot runs key setup, zeroization, the table build and the
wipes of working memory (see `Clearing working memory`_). A credit
counter in eighths grows by 3 every cycle and saturates at 16. While it is
positive a ready service operation wins the cycle and pays 8, and in any
cycle with no ready job operation the service slot issues for free. Key
setup therefore gets at least 3/8 of the lanes when it has work, and jobs
keep at least 5/8.

For the private operation both converters also work on the key store.
The reverse converter can write its result words into the key store
instead of memory, and can skip the final reduction and write the exact
value of the vector. The forward converter can overwrite every key store
word with zero as it reads it.

Memories
~~~~~~~~

Every RAM sits behind a wrapper with its own simulation model.

============= ============ ===================================== =============
memory        where        holds                                 large build
============= ============ ===================================== =============
constant RAM  every lane   matrices, split entries, class and    4,096 × 32
                           bank vectors
working RAM   every lane   residue vectors, two reads per cycle  2,048 × 32
redundant     sequencer    the ``m_r`` word of every vector and  1,024 × 32
store                      per-bank scalars
key store     key setup    binary key material of every bank,    13,377 × 64
                           private scratch, the constant 2^(S/2)
============= ============ ===================================== =============

The constant RAM of a lane holds, for each of its own target rows, the
column of the matrix over all ``k_max`` sources in both directions, the
split entries of its own source rows for every tail and for ``m_r``, the
class vectors of its rows, and the three modulus groups of every bank
(see `Private keys`_), 88 words per bank in the large build.

Key setup
---------

After reset, key setup clears the key store, every constant RAM word and
every redundant store entry, then builds the matrices and split entries on
the lanes with Fermat inversions, and writes the class vectors from the
generated table. Beside the build it clears the working RAM. The block
reports READY when all of this is done.

A KEY_LOAD fetches the blob into the key store and checks its fields. It
converts N and R2 into residues, computes ``N^-1`` in every left channel
by exponentiation with the channel's inversion exponent, and forms the
bank vectors ``C``, ``B``, ``R2`` and ``N^-1`` with elementwise products.
It then checks the bank. Every left channel must give ``N·N^-1 = 1``, and
the test value 2 must survive a round trip into and out of Montgomery
form, which we test without a reverse conversion. The round trip gives
``v = 2 + j·N`` with a small ``j``, so ``(v - 2)·N^-1`` must be the same
small integer in every left channel. The round trip gives ``2·R2·M^-2 mod
N``, and 2 is invertible modulo the odd N, so it passes only if R2 is
right. (A test value sharing a factor with N, such as 3 for an N divisible
by 3, would let a wrong R2 through.)

Jobs
----

RSA_PUBLIC converts the input into N's class, maps it into Montgomery form
with one product by R2, runs the ladder from the second-highest bit of e,
and leaves Montgomery form with a product by one. The ladder starts with
``R0 = x̄`` and ``R1 = x̄²`` and computes two independent products per bit.
The bit only decides which vector each product writes, so the timing
depends on the length of e alone. The reverse converter computes the
mixed-radix digits of the left residues, rebuilds the binary value and
reduces it into ``[0, N)``.

Programs
~~~~~~~~

A program descriptor names its kind, class, bank and modulus group, and
its operand vectors. The sequencer runs three kinds.

============== ========================================================
kind           does
============== ========================================================
PRODUCT        ``z = x·y·M^-1`` as above
PRODUCT2       ``z = (x·y + x2·y2)·M^-1``, the two products summed in
               the accumulators before the first reduction
VERIFY         the verify check of a private job (see below), no result
               vector, a pass or fail bit with the completion
============== ========================================================

The modulus group (N, p or q) picks the constants ``C``, ``B`` and the
redundant modulus scalar of the product from the pinned bank, so one bank
serves the three moduli of a private key. ``x`` is a working vector or the
constant 1 (sent on the broadcast bus), ``y`` is a working vector, a bank
vector of the group (by its kind) or 1, and ``x2``, ``y2`` follow the same
rules with ``x2`` always a working vector. PRODUCT2 costs one more
multiply-accumulate per channel in its first phase and nothing else.

The redundant store has a copy request for key setup, which moves the
``m_r`` word of a product result into a bank scalar.

Private operation
-----------------

RSA_PRIVATE computes ``m = c^d mod N`` with the CRT. The primes ``p`` and
``q`` of a key of ``S`` bits are exactly ``S/2`` bits long, so both use the
class of ``S/2`` bits (class 1 for a 2,048-bit key in the large build) and
every vector of both lies in the same channels. A job runs these steps.

1. Convert ``c`` into N's class with the compare against N (INPUT_RANGE as
   for RSA_PUBLIC). Convert its low half ``c_lo`` and its high half
   ``c_hi`` (``S/128`` words each) into the primes' class.
2. ``x_p = PRODUCT2(c_lo, R2p; c_hi, Xp)`` modulo ``p``, where ``Xp =
   2^(S/2)·M_p^2 mod p``, gives ``c·M_p mod p`` in Montgomery form. The
   same with ``R2q`` and ``Xq`` gives ``x_q``. Both halves are below
   ``2^(S/2) <= 2p``, so they are legal product inputs.
3. Both Montgomery ladders run interleaved over exactly ``S/2`` bits of
   ``dp`` and ``dq``, from ``R0 = Mont(1, R2)`` and ``R1 = x``, two products
   per bit and modulus. A ladder step offers its four products (both
   ladders) in a fixed order, so timing depends only on ``S``.
4. ``a_q = Mont_q(R0_q, 1)`` leaves q's Montgomery form, and ``h =
   PRODUCT2(R0_p, QINV; a_q, QNM)`` modulo ``p``, with ``QINV = qinv`` and
   ``QNM = (p - qinv)·M_p mod p``, gives ``h ≡ qinv·(a_p - a_q) (mod
   p)``. Note that ``a_q`` is not reduced (``a_q < (k+1)q``). The same
   vector ``a_q`` goes into ``h`` and, below, into ``m``.
5. The reverse converter turns ``a_q`` into binary exactly (no reduction,
   ``S/128 + 1`` words) and ``h`` with reduction into ``[0, p)``, and
   writes both into the context's scratch area of the key store. The
   forward converter reads them back into N's class and clears every
   scratch word as it reads it.
6. ``m̄ = PRODUCT2(h, QR2; a_q, R2)`` modulo N, with ``QR2 = q·M^2 mod
   N``, is ``(a_q + h·q)·M mod N``, and ``m_out = Mont(m̄, 1)``.
7. The verify ladder maps ``m_out`` again with ``Mont(m_out, R2)`` and runs
   over e as in RSA_PUBLIC, then leaves Montgomery form, giving ``v``.
   VERIFY then checks ``v ≡ c (mod N)``. Starting from ``m_out`` rather
   than ``m̄`` means the vector that is written is the one that was
   checked.
8. If the check passes, the reverse converter reduces ``m_out`` into
   ``[0, N)`` and writes it. Otherwise the job completes VERIFY_FAIL and
   writes nothing.

The verify check needs no reverse conversion. ``v < (k+1)N`` and ``c <
N``, so when ``v ≡ c`` the difference ``v - c`` is ``j·N`` with ``0 <= j
<= k``, and ``t = v·N^-1 + c·(-N^-1)`` is that same ``j`` in every left
channel. VERIFY forms ``t`` per channel with two multiply-accumulates from
the bank vectors ``N^-1`` and ``-N^-1``, makes it canonical, and passes
when every left channel holds the same value and that value is at most
``k+1``. If every channel agrees, ``v - c ≡ j·N (mod M)`` and
``|v - c - j·N| < M``, so the check is exact.

The reverse converter reduces ``h`` into ``[0, p)`` in a fixed number of
cycles whatever the quotient, because ``h`` depends on the secret key.

Each ladder keeps its two values in three working vectors of the context.
In a step ``R0·R1`` goes into the vector that holds neither, and the
square of ``R_b`` (``b`` the exponent bit) overwrites ``R_(1-b)``, so the
two vectors written are the step's new ``R0`` and ``R1``. ``R0·R1`` reads
both results of the step before. The square reads one of them, overwrites
the other, and overwrites a vector that ``R0·R1`` of its own step reads.
So every product of a step waits for both products of the step before,
and the square also for ``R0·R1`` to read its operands. These waits are
the same for either bit, and the four products of a step are offered as
soon as slots take them, in the order ``R0·R1`` mod p, the square mod p,
then the same for q. Only the vector numbers depend on the bits. Note
that a square in place, or a fourth vector that lets the square name only
``R_b``, would make the waits depend on the bits. The ladders use the
vectors that the verify ladder takes later (11 working vectors per
context in all), and the job reads each 64-bit word of ``dp`` and ``dq``
from the key store before the ladders reach it.

A job writes the scratch area only in step 5, and step 5's conversions
always run once it has started, even when the job is aborted, so the
scratch area never keeps a value of a private job. The job's working
vectors are cleared at its end (see `Clearing working memory`_).

Wider product inputs
~~~~~~~~~~~~~~~~~~~~

Some inputs of the private operation exceed ``(k+2)p``: ``a_q < (k+1)q <
2(k+1)p`` as an input modulo ``p``, and PRODUCT2 sums two products. For
inputs with ``x·y + x2·y2 < 3(k+2)^2 p^2`` the result stays below ``(k+2)
p`` as long as ``3(k+2)^2 p <= M``, which holds with more than 16 bits to
spare at every size (20 bits at 2,048 bits), because ``p < 2^(S/2)`` and
the ``k`` channel moduli of the class of ``S/2`` bits are each above
``2^32 - 2^12``, which gives ``M > 2^(32k)·(1 - k·2^-20)`` with ``32k >=
S/2 + 32``. The testbench checks the integer value of every
vector it reconstructs against these bounds.

Private keys
~~~~~~~~~~~~

A private key's bank holds three modulus groups. Group N is laid out at
full height (``ROWS`` words per kind), and groups p and q at half height
(``HALF_ROWS = CLASSES/2 + 1``), because the primes' class is at most half
the largest.

===== ============== =========================================================
group kinds          vectors
===== ============== =========================================================
N     0 to 7         ``C``, ``B``, ``R2`` (left, right), ``N^-1``, ``-N^-1``,
                     ``QR2`` (left, right)
p     0 to 9         ``C``, ``B``, ``R2p``, ``Xp``, ``QINV``, ``QNM``
                     (the last four left and right)
q     0 to 5         ``C``, ``B``, ``R2q``, ``Xq`` (the last two left and right)
===== ============== =========================================================

A public key fills only group N's first five kinds. The redundant store
keeps 16 scalars per bank, the ``m_r`` word of kind ``k`` of group ``g``
at ``5g + k/2`` and the modulus itself at ``5g``.

Key setup of a private key fetches the whole blob, checks the fields
(``p`` and ``q`` odd and exactly ``S/2`` bits, ``qinv < p``, ``R2p < p``,
``R2q < q``), and runs the public-key steps three times, for N in N's
class and for ``p`` and ``q`` in the primes' class, each with its own
Fermat inverses, constants and bank check. ``p`` and ``q`` are converted
into N's class once. The channels of the primes' class are a prefix of
N's, at the same lanes and rows, so the same vectors also serve in the
primes' class. Key setup then forms the extra constants on the lanes.

* ``-N^-1`` with one multiply-accumulate per left channel.
* ``p·q = N``, checked as ``p·q + N·(m - 1) = 0`` in every left channel
  ``m`` of N's class. Both ``p·q`` and ``N`` are below ``2^S < M``, so this
  is equality of integers.
* ``QR2 = Mont(Mont(q, R2), R2)`` modulo N.
* ``Xp = Mont(Mont(T, R2p), R2p)`` with ``T = 2^(S/2)``, which key setup
  writes into the key store and converts, and the same for ``Xq``.
* ``QNM = Mont(p - qinv, R2p)``, where ``p - qinv`` is formed as ``p·1 +
  qinv·(m - 1)`` in every channel and its ``m_r`` word from the binary
  values.
* The check ``qinv·q ≡ 1 (mod p)``: ``Mont(Mont(qinv, q), R2p)`` must give
  ``1 + j·p`` with the same small ``j`` in every left channel, tested like
  the round trip of the bank check.

Clearing working memory
-----------------------

A private key leaves residues in memories that no port reads. Key setup
overwrites them with zeros at three points.

=================== =======================================================
when                what is cleared
=================== =======================================================
after reset         every working RAM word of every lane and every
                    redundant store entry, beside the key store and
                    constant RAM
after a KEY_LOAD    the 12 setup vectors, the service slot's three
                    temporaries, the redundant store entries of the setup
                    vectors and the ``m_r`` words held in the service
                    slot's redundant script
after RSA_PRIVATE   the context's 11 vectors, their redundant store
                    entries, the context's key store scratch area, the
                    three temporaries of every job slot and the ``m_r``
                    words held in each job slot's redundant script
=================== =======================================================

The clears run whatever the status. A load counts as running until its
clear is done, so its slot stays LOADING and no other load or service
program starts meanwhile. A private job decides its status, then asks for
its clear, and posts the completion when the clear is done. An abort that
arrives after the status is decided does not change it.

Two wipe engines do the work, one for reset and loads and one for jobs.
Each writes a range of working RAM with raw service-slot operations, one
word address per operation in every lane (``0·1`` into working RAM), and
at the same time writes zeros over its redundant store and key store
ranges. It ends with a fenced no-op, so done means every zero has landed.
The raw port, the redundant store port and the key store port of key
setup go first to the engine that owns key setup (table build, load or
zeroization), then to the setup wipe, then to a job's wipe. An operation
once offered stays offered until it is taken, and a queue of issuers
sends each returning long fence to the engine, the setup wipe or the job
wipe.

After its ranges a job's wipe takes the three job slots one at a time.
It asks the lane arbiter to hold slot ``s``, and the arbiter grants the
hold once the slot is free and then offers it no product. The slot's
``3·VEC_WORDS`` zero writes go out as the wipe's raw operations while the
sequencer clears the slot's redundant script words, and the hold is
released when the last of those writes is taken. A later product issues
after our writes and writes each temporary before it reads it, so the
release needs no fence, and the wipe's closing fence covers the slots too.
Under load the wipe waits for at most the product that each slot is
running, and the other contexts lose one slot while its ``3·VEC_WORDS``
zero writes go out. Those writes come last among the raw operations and
wait while a service program runs. The service slot counts as running
from the cycle after its program is accepted to the cycle before its done
pulse, so a zero write can be taken in the done cycle, when every
operation of the program has issued and its sums are closed. A key load
or a zeroization running at the same time keeps the held slot empty for
as long as it takes, and the slots are taken in a fixed order, each after the product
it is running. On an idle block the job slots' part adds about 100
cycles to the completion of a private job in the large build and about
180 in the small one.

We write zeros directly rather than run a product by a zero vector,
because such a product does not give zeros in the left base. There
``z = K1·(m - q) + K1·t`` with ``q = t = 0`` reduces to a pseudo-residue
of zero, which is usually ``m`` itself. The zero writes use accumulator
``ACCS - 1`` of the service slot, which no raw engine of key setup uses,
so a two-term raw sum of a load survives a wipe operation between its
terms. Programs do use that accumulator, but the sequencer takes no raw
operation while the service slot runs a program.

After reset the table build uses the lowest working RAM words as scratch
(520 words in the large build, 528 in the small one), so the setup wipe
clears the rest in the build's idle cycles and these words after the
build.

Measured figures, in cycles:

========================================================= ======= ======= ===========================
figure                                                    large   small   tests
========================================================= ======= ======= ===========================
clear after a private job, no other traffic               235     393     ``keys_large``, ``keys_small``
clear after a private job, every job slot busy            762     2,391   ``keys_large``, ``keys_small``
2,048-bit private key load, its clear included            7,867           ``keys_private_large``
reset to READY, table build and clear                     50,623  59,761  ``keys_large``, ``keys_small``
========================================================= ======= ======= ===========================

Not cleared are the lanes' per-slot accumulators and constant registers
and the internal RAMs of both converters, which hold digits of ``a_q``
and ``h`` after step 5. The README lists them as known issues.

Cycle budgets
-------------

The 340-cycle target is the average issue-to-issue interval of the
products of one RSA_PUBLIC job, where the two products of every ladder
step are independent. A chain of dependent products in one slot takes
349 cycles each. RSA_PRIVATE runs the ladders of ``p`` and ``q``
interleaved step by step, so four class-1 products are offered in every
step (the product and the square of each ladder), and the three job slots
keep the lanes about 99% busy at 91 cycles per product. If it ran the two
ladders one after the other, only two programs would fill each other's
waits (about 100 cycles per class-1 product), and the operation would
take an estimated 430,000 cycles, too close to its target.

============================================= ============ ============
item                                          figure       target
============================================= ============ ============
2,048-bit product in a ladder, large,         315          340
issue to issue (299 issue cycles)
class-1 product, four independent streams,    91
large (90 issue cycles, lanes 99% busy)
RSA-2048 CRT, e = 65537, large: 4,096         389,768      450,000
class-1 products, the verify step (35
products of 2,048 bits), conversions and
Garner recombination
RSA-2048 CRT, e = 65537, small: 4,096         1,382,016    1,600,000
products of class 4 and the verify step
(35 products of class 8)
============================================= ============ ============

The figures are measured by ``make test``, the product figures by the
tests ``seq_large``, ``seq_small`` and ``top_large_perf_product_2048``,
and the CRT figures by
``top_large_perf_crt_2048`` and ``top_small_perf_crt_2048``, from the
command's push to its completion as the host reads it, so they include
the clear of the job's vectors (see `Clearing working memory`_). With a
64-bit e the verify step has 129 products instead of 35, which adds about
30,000 cycles in the large build.
