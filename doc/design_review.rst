Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and got only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second review of the
plan added cases 14 to 17. The table keeps each failing case, its
severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Garner used the unreduced ``a_q`` in ``h`` but the reduced one in
       ``m = a_q + h·q``, so every private result failed its verify.
     - data corruption
     - One value of ``a_q`` is used in both places. It is reverse-converted
       exactly, and ``m < 2N`` is reduced at the end.
     - tests ``top_*_rsa_private_*`` and ``top_*_random_private`` (every
       result against the package's signature), ``expctl_*``
   * - 2
     - Lane outputs are pseudo-residues, so ``N·N^-1`` came out as
       ``M_i + 1`` and every key failed its check.
     - data corruption
     - Every equality test makes both sides canonical first.
     - tests ``lane_*`` (check unit with values below ``c``), ``keys_*``
       (bank check) and ``seq_*`` (the verify check on pseudo-residues of
       ``c + jN``)
   * - 3
     - Key setup was capped at 3/8 of the lanes but never guaranteed a
       share, so under load from 15 contexts the review estimated 48,000 to
       175,000 cycles for it.
     - missed target
     - A service slot with a credit that guarantees 3/8 of the issue cycles
       plus every idle cycle.
     - tests ``top_large_perf_key_setup_loaded`` (public 2,048-bit key) and
       ``top_large_perf_crt_key_setup_loaded`` (private 2,048-bit key)
   * - 4
     - A top-class extension kept every accumulator busy, so two slots gave
       no overlap.
     - infeasible
     - Every slot has its own ``A+2`` accumulators and source registers.
     - test ``seq_large``, two top-class products interleaved
   * - 5
     - ``e`` had no length limit, which broke the CRT budget and the key
       store.
     - missed target
     - ``e`` is at most 64 bits, longer is KEY_INVALID.
     - tests ``top_*_key_invalid`` (``ebits`` = 65) and ``top_*_exponents``
       (e = 1 and e all ones)
   * - 6
     - An abort reported ABORTED for a KEY_COMMIT that had already swapped.
     - data corruption
     - A command that has taken effect keeps its status.
     - tests ``top_*_abort_after_swap`` and ``ctxmgr_*``
   * - 7
     - A READY slot could only leave READY by a commit, so a second load
       waited forever and filled the shared queue.
     - hang
     - A load into a READY slot replaces it, and a failed or aborted load
       zeroizes its slot.
     - tests ``ctxmgr_*``, ``top_*_no_active_two_loads`` and ``keys_*``
       (bus error during a load, then a reload)
   * - 8
     - A KEY_LOAD waiting for key setup held back the jobs behind it.
     - starvation
     - Loads leave the per-context job order.
     - tests ``ctxmgr_*``, ``top_*_perf_half_rate`` and ``top_*_two_loaders``
       (two contexts load while both keep signing, and a load waits on
       key setup busy with the other)
   * - 9
     - Without a write-after-write rule a zeroize could run before an
       aborted load's late constant writes landed.
     - key leak
     - Zeroization of a slot starts only after the load's work has drained.
     - tests ``top_*_abort_load_slow_memory`` (every word of the slot read
       back as zero) and ``keys_*``
   * - 10
     - Responses in flight across a reset were taken as new data.
     - data corruption
     - The block's reset is the ARESETn of both AXI interfaces, and the
       specification says the interconnect is reset with it.
     - tests ``top_*_reset_mid_traffic`` and ``top_*_reset_during_job``
   * - 11
     - The constant RAM and converter table sizes were short, and the large
       macro's access time took most of the cycle.
     - minor
     - Constant RAM 4,096 deep, converter table sized to fit, macro
       outputs registered.
     - ``make synth-unit TOP=sjp_lane`` (macro output paths meet 96 MHz)
       and ``make synth`` (whole block, no failing setup endpoint)
   * - 12
     - ``x·y`` needs two reads of one working RAM, and setup writes into
       the one-port constant RAM collide with reads.
     - minor
     - Two read ports on the working RAM, constant writes as service
       operations of their own.
     - tests ``lane_*`` and ``seq_*``
   * - 13
     - The sum of two products that forms ``c·M mod p`` exceeds the
       ``(k+2)p`` bound.
     - minor
     - The specification states a wider bound for such steps.
     - tests ``seq_*`` (every product result below ``(k+2)`` times its
       modulus, with PRODUCT2 inputs up to ``(2k+2)`` times it) and
       ``top_*_rsa_private_*``
   * - 14
     - A second KEY_LOAD overwrote a key staged for a commit that had not
       yet run, so later jobs signed with the wrong key.
     - data corruption
     - A load starts only after every earlier commit of its context has
       swapped or failed.
     - test ``top_*_load_commit_order``
   * - 15
     - A load waiting for its own retired slot held key setup, so loads of
       other contexts waited for a long job.
     - starvation
     - Key setup takes the oldest load able to start. A waiting load does
       not occupy it.
     - test ``top_*_load_waits_own_slot``
   * - 16
     - On a context with no ACTIVE slot, two loads could fill both slots,
       and a commit could pick the older key.
     - data corruption
     - One shadow pointer per context, changed only by a successful commit.
     - test ``top_*_no_active_two_loads``
   * - 17
     - An aborted load's AXI reads returned after its slot was zeroized and
       left key words in an EMPTY slot.
     - key leak
     - On abort the load's key store writes stop at once, returning data
       is dropped, and zeroization waits for every outstanding read.
     - test ``top_*_abort_load_slow_memory`` and the key setup checker (no
       key store write after an abort)

Review of the slot and fence change
-----------------------------------

The change to three job slots, short and long fences and oldest-first
issue was reviewed before it was built, by one reviewer who got only the
requirements and the changed architecture. Cases 18 to 24 are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 18
     - With the next step's product waiting in a third slot, a younger
       program could read a ladder vector before the older product's last
       write landed, or a product granted out of order could overwrite a
       vector that a waiting product had yet to read.
     - data corruption
     - A program waits for every older program that writes what it reads,
       reads what it writes or writes what it writes. Age is acceptance
       order, a context's products are accepted in program order, and an
       older program counts as finished at its last short fence and its
       ``m_r`` store.
     - tests ``seq_*`` (hazards across three job slots), ``ctxmgr_*``
       (program order) and the context manager checker
   * - 19
     - In the service slot a short fence of a service program could
       overtake the long fence of a raw operation, and a shared count
       would release the raw operation's dependent constant write early.
     - data corruption
     - Short and long fences return on separate outputs. Program engines
       count short fences, and key setup counts long fences of the service
       slot.
     - tests ``seq_*`` (raw operation and service program at once) and
       ``keys_*``
   * - 20
     - The plan named two tree waits, but a product has four tree results
       (``s`` tail, ``s_r``, ``t`` tail, ``sigma``), and a short fence
       returns before them.
     - data corruption
     - Each result has its own wait, the tree returns results in order,
       and the tail register is cleared when the second extension starts.
     - test ``seq_small`` (class 1 with ``k = 9``, where tree results
       arrive after the short fence)
   * - 21
     - An abort that flushed a program from its slot would leave its late
       tree results to the slot's next program, on another context.
     - data corruption
     - A program once accepted always runs to completion. An aborted job
       only stops offering products and discards their results.
     - tests ``top_*_abort_running`` and ``expctl_*`` (abort with products
       in flight)
   * - 22
     - The RSA-2048 CRT budget holds only if the two half ladders run
       interleaved. Run one after the other, four products per step become
       two, and the estimate is about 465,000 cycles.
     - missed target
     - The architecture states that RSA_PRIVATE interleaves the ladders of
       ``p`` and ``q`` step by step.
     - tests ``top_large_perf_crt_2048`` (389,534 cycles in ``make test``)
       and ``seq_large``
       (the four-stream figure)
   * - 23
     - The memory table gave the bank area as 16 rows, which is too small
       for a 4,096-bit key.
     - minor (wording)
     - The area is 16 bank vectors of ``ROWS`` words per bank, and the text
       says so.
     - none needed
   * - 24
     - The block diagram and the units table still showed two job slots,
       and a chain of dependent products (about 367 cycles) exceeds 340.
     - minor
     - Diagram and table fixed. The 340-cycle target is the average
       interval of the products of one RSA_PUBLIC job, whose two products
       per step are independent.
     - test ``top_large_perf_product_2048``

Review of the private operation
-------------------------------

The plan for RSA_PRIVATE and private key setup (program kinds, bank
groups, the scratch area and the converters' key store modes) was
reviewed before it was built, by one reviewer who got only the
requirements and the architecture and interface documents. The review
ran the whole private flow on a channel-level model with pseudo-residues
and real primes, and recomputed the bounds and budgets. Cases 25 to 29 are
its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 25
     - The bank check's round trip used the test value 3. For an N
       divisible by 3 a wrong R2 (``R2 + N/3``) passes, and RSA_PUBLIC then
       returns wrong results with status OK for inputs not divisible by 3.
       The same holds for R2p when 3 divides p.
     - data corruption (malformed keys)
     - The test value is 2, which is invertible modulo every odd modulus.
     - test ``keys_*`` (a wrong R2 with N divisible by 3)
   * - 26
     - Key setup converted ``p`` and ``q`` only into the primes' class, but
       ``QR2`` and the check ``p·q = N`` read them in every channel of N's
       class.
     - missed feature (every private key invalid)
     - ``p`` and ``q`` are converted into N's class, whose channels include
       the primes' class at the same lanes and rows. The review also
       asked for round-trip checks of every derived constant. We did not
       add them, because a wrong derived constant makes every private job
       fail its verify step and write nothing.
     - tests ``keys_*`` (constants of private keys) and
       ``top_*_rsa_private_sizes``
   * - 27
     - The verify ladder started from ``m̄``, but the written value is
       ``Mont(m̄, 1)``, so a fault in that product or later was never
       checked.
     - minor
     - The verify ladder starts from ``Mont(m_out, R2)``, so the vector
       that is reverse-converted is the one that was checked. The reverse
       conversion itself is not covered by the verify step.
     - test ``top_*_verify_fail``
   * - 28
     - Secret residues stay in working RAM after a key is zeroized or the
       block is reset (setup vectors of a private load, a private job's
       ladder vectors), and after a VERIFY_FAIL.
     - minor (no port reads these RAMs)
     - Reset clears the whole working RAM and redundant store before
       READY, every KEY_LOAD clears its setup vectors, and every
       RSA_PRIVATE clears its context's vectors, their redundant store
       entries and its key store scratch before its completion. What is
       still left is case 39.
     - tests ``top_*_private_residues`` and ``top_*_reset_residues``
       (backdoor probes), ``keys_*`` and ``expctl_*``
   * - 29
     - The interface said the header lists all 258 moduli, but the rule
       gives 294, of which the large build uses the first 258. The
       reduction of ``h`` modulo ``p`` must take a fixed time, because its
       quotient depends on the key.
     - minor
     - Both stated in the documents.
     - test ``revconv_*`` (cycle count independent of the quotient)

Review of the CRT ladders
-------------------------

The private operation as built (the three working vectors of each ladder,
the order in which a step offers its products, the read-ahead of ``dp`` and
``dq``, the check of ``p·q = N`` and the command semantics of RSA_PRIVATE)
was reviewed after it was built, from the requirements and the
architecture and interface documents alone. The review ran a cycle
model of the job slots with the hazard rule and issue priority stated
under Slots and arbitration, calibrated against the measured
figures of test ``seq_large``, fed it the ladders' vector reads and writes
for random, all-zero and alternating exponent bits, alone and next to
another context, and checked the ladder values and the ``p·q`` check on
residues. The ``p·q`` check, an abort or commit in mid-ladder, two
contexts' ladders interleaved and the vector counts gave no fault. Cases
30 to 32 are its findings.

The plan for ending every unused state encoding safely was reviewed before
it was built, in the same way, with faults meeting an abort, a load end, a
commit, a job end and a reset worked through by hand. Cases 46 to 58 are
its findings. Case 59 was found by the sequencer's fault-injection test,
and case 60 by a read of the converters' error outputs.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 30
     - In a step, ``R0·R1`` reads vectors 0 and 1 and writes 2, and the
       square overwrites 0 or 1, which ``R0·R1`` reads. The sequencer
       releases a wait, the write-after-read one included, only when the
       older program counts as finished, so the square waits for all of
       ``R0·R1``, the next step waits for the square, and each ladder is
       one chain. An RSA-2048 CRT operation then has two class-1 products
       in flight instead of four. The model gives 83% lane use and about
       108 cycles per product, so about 463,000 cycles with e = 65537 and
       493,000 with a 64-bit e. The figure of 100 cycles for two programs
       under Cycle budgets also disagrees with the 83% under Slots and
       arbitration.
     - missed target
     - The document was wrong, not the sequencer. The sequencer already
       ends a write-after-read wait once the older program has issued the
       lane operations that read its operands and its redundant channel
       has read their ``m_r`` words. Slots and arbitration now states that
       release point, and Cycle budgets gives measured figures.
     - tests ``seq_large`` and ``top_large_perf_crt_2048`` (RSA-2048 CRT
       against 450,000 cycles)
   * - 31
     - The text says every product of a step reads both results of the
       step before, but the square reads only ``R_b``, and the text does
       not say whether it overwrites ``R_b`` or the other value. With the
       square in place and bits 0 then 1, the second square reads and
       writes only the result of the first ``R0·R1`` and has no hazard
       with the first square. Its timing stays the same for either bit
       only through its wait on ``R0·R1`` of its own step. A fix of case
       30 with four vectors and a square that names only ``R_b`` leaks the
       bits. The model runs 64 steps of one ladder in 15,617 cycles for
       bits all zero and in 13,507 cycles for alternating bits.
     - minor (wording, timing leak in a likely fix)
     - The section Private operation now names the vector that the
       square overwrites (``R_(1-b)``), states that every product of a
       step waits for both products of the step before, and warns against
       a square in place or a fourth vector.
     - tests ``top_*_crt_timing`` (the duration of RSA_PRIVATE for
       several ``dp`` and ``dq`` patterns)
   * - 32
     - Wider product inputs derives its margin from ``M > 2^(32(k-1))``,
       which gives none. For RSA-2048 in the large build the primes' class
       has ``k = 33``, so that bound is ``2^1024``, no larger than ``p``
       may be, while the condition needs ``M >= 3(k+2)^2 p = 3,675 p``.
       The claim holds through ``M > 2^(32k) (1 - k 2^-20)``, which leaves
       20.2 bits there and 18.3 bits for RSA-4096.
     - minor (wording)
     - The section states the bound on ``M`` from the size of the channel
       moduli and the margin at 2,048 bits.
     - none needed

Two later changes were reviewed before they were built, each by one
reviewer who got only the requirements, the specification, the
architecture and the plan of the change. The first clears what a private
load or job leaves in working RAM, the redundant store and the key store
scratch (case 28). The second registers the lane arbiter's product grant
so that it depends on registers only. The reviewer worked loads, jobs,
wipes, aborts and resets through both plans cycle by cycle and
recomputed their costs. Cases 33 to 39 concern the clearing and cases 40
and 41 the grant.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 33
     - The clear at the end of a load was served after a job's clear,
       while the next load could already start. The late clear then wrote
       zeros into the setup vectors and the service slot's m_r registers
       that the next load was using, so a good key failed its check or
       committed with a zero QR2, Xp, Xq or QNM.
     - data corruption
     - A load counts as running until its clear is done, and the
       load-end clear preempts a job's clear between two of its
       operations.
     - checker ``a_load_reports_after_wipe`` and ``a_setup_one_at_a_time`` (key setup), tests ``keys_private_*``, ``top_*_two_loaders`` and ``top_*_private_residues``
   * - 34
     - The clear's zero writes could issue on the service slot while a
       service program ran, and reset an accumulator holding one of its
       partial sums (a 4,096-bit key uses all six).
     - data corruption
     - The zero writes use an accumulator that no raw engine of key setup uses, and the sequencer takes no raw operation while the service slot runs a program.
     - checker ``a_wipe_quiet_slot`` (key setup, which allows the zero write in the program's done cycle), tests ``keys_private_*`` (job clears beside a private load), ``top_*_clear_beside_load`` and ``top_large_perf_crt_key_setup_loaded``
   * - 35
     - A held job slot was still picked by the lane arbiter, so a
       product parked in it and its context got no other grant for the
       length of the hold.
     - starvation
     - The arbiter reserves a job slot for the clear only while it is
       free and never picks a reserved slot.
     - formal task ``arb``, the lane arbiter's checker (the hold), checker ``a_held_slot_idle`` (context manager), tests ``ctxmgr_*`` (slots held at random) and ``top_*_slot_residues``
   * - 36
     - Job clears ran one at a time behind every held slot's current
       product, so under load a job's completion could wait tens of
       thousands of cycles, and a load waiting behind a job's clear lost
       most of the margin to 25,000 cycles.
     - missed target
     - With case 35's fix a clear costs its own operations only, apart
       from the product that each job slot is running when the clear
       asks for it, and load clears preempt job clears. The extra
       completion latency is measured and given in the architecture.
     - tests ``keys_large`` and ``keys_small`` (235 and 393 cycles alone, 762 and 2,391 with every job slot busy) and ``top_large_perf_crt_key_setup_loaded``
   * - 37
     - An abort during the clear turned an OK or VERIFY_FAIL job into
       ABORTED, with a window that depended on other contexts' traffic.
     - minor
     - The status is final when the clear starts, and an abort after that
       keeps it.
     - tests ``expctl_large`` and ``expctl_small`` (random aborts against the wipe), checker ``a_wipe_done_after_job`` (exponentiation controller)
   * - 38
     - A passed load read READY during its clear, so an abort then
       zeroized a READY slot, which the specification forbids.
     - minor
     - The slot stays LOADING until the clear is done.
     - checker ``a_load_reports_after_wipe``, tests ``top_*_abort_load`` and ``top_*_abort_after_load``
   * - 39
     - The temporaries and redundant script words of the three job slots,
       the reverse converter's digit RAMs (a_q alone gives q from the
       public result), the forward converter's state, and the lanes'
       per-slot accumulators and constant registers are not cleared after
       a private job, a load, a zeroization or a reset.
     - minor (no port reads them)
     - A private job's clear now takes the job slots one at a time. The
       lane arbiter holds each slot empty once it is free, and the clear
       then overwrites the slot's three temporaries and its script words
       with zeros. The reverse converter zeroes each word of its digit,
       state, value and result RAMs after its last use, at no cycle cost,
       and an aborted or faulted conversion's drain zeroes them all. The
       forward converter's state and the lanes' accumulators and constant
       registers are still not cleared and are listed in the README's known
       issues.
     - tests ``top_*_slot_residues`` and ``keys_*`` (job slots after a clear), ``revconv_*`` (every RAM word zero after every conversion), checkers ``a_wipe_slot_range``, ``a_hold_in_wipe`` and ``a_scrub_held_slot`` (key setup)
   * - 40
     - With the grant registered, an abort at the edge of the pick could
       withdraw the request, and the slot would still offer the stale
       product. It would run unseen by its job, end the drain early, and
       write a vector that the context's next job uses.
     - data corruption
     - The slot's first offer is qualified with the request, and the slot
       goes back to idle if the request has fallen. A checker ties every
       accepted program to a handshake with its owner.
     - formal task ``arb`` (withdrawn requests), checker ``a_offer_new_granted`` (lane arbiter), test ``ctxmgr_*`` (the controller stand-in withdraws requests at an abort)
   * - 41
     - The plan took every offer to be accepted in its first cycle, which
       a slot held for the clear breaks.
     - minor
     - The checker and the formal harness allow an offer to wait.
     - formal task ``arb``, checker ``a_offer_holds`` (lane arbiter)
   * - 42
     - The Fermat engine of key setup left its unused state encoding for
       idle without done, so a fault there (an upset in the field) would
       hang the load for good. The same held for an unused step of a
       sequencer slot (its product never done), the unused state of the
       reverse converter's reconstruction (the conversion waited for a
       result forever) and an unused state of a bank slot (a load on its
       context never started).
     - hang (fault only)
     - Each unused encoding now ends its work with an error and releases
       what waits on it, as key setup's own state machines already did. The
       Fermat engine reports done with a fault, the load drains and ends
       KEY_INVALID, and its bank is zeroized. A faulted inversion of the
       table build leaves READY at 0. A sequencer slot drains and reports
       its program done and failed. The reconstruction reports a fault,
       and the converter drains and ends with its error bit set, which a
       job's result conversion reports as BUS_ERROR (the scratch
       conversions of a private job do not read it). A bank slot is
       retired, or zeroized at once if no job holds it.
     - checkers ``a_fermat_state_named`` (key setup), ``a_slot_state_named``
       (context manager) and the unused-encoding assertions of the
       sequencer slot and reverse converter checkers, which show that
       normal operation never reaches these arms. Tests ``keys_*``,
       ``seq_*``, ``revconv_*``, ``ctxmgr_*`` and
       ``top_*_private_key_invalid`` and the formal tasks ``banks``,
       ``states``, ``order`` and ``progress`` pass with the change. The
       fault-injection tests ``keys_fault_small``, ``seq_small_fault``,
       ``revconv_fault`` and ``ctxmgr_small_fault`` force each of these
       encodings in mid-work and check its ending.
   * - 43
     - The job slots' script words have no reset, so values of a private
       job that a reset interrupted stayed in them after READY.
     - minor (no port reads them)
     - Every job slot's script words are scrubbed while the block builds
       its tables after reset, before READY.
     - test ``top_*_reset_residues`` (script words zero at READY),
       checker ``a_scrub_before_ready`` (key setup)
   * - 44
     - A read of the job-slot clear as built found the service slot's
       script words left by a reset in mid-load, a held slot left empty
       while a key load or zeroization runs (the clear's zero writes come
       last among the raw operations), and a completion that can wait
       for three other contexts' products because the slots are taken in
       a fixed order.
     - minor (a secret left behind, and latency for other contexts)
     - The service slot's script words are now scrubbed with the job
       slots' while the tables are built after reset. The fixed order and
       the empty held slot remain, and are listed in the README's known
       issues.
     - checker ``a_scrub_before_ready`` (all four slots), tests
       ``keys_*`` (script words zero at READY) and
       ``top_*_reset_mid_load``
   * - 45
     - The same read of the fault endings of case 42 found three more
       fault-only gaps: a reconstruction fault while the reverse converter
       writes its result still hangs it, a bank slot that faults while it
       is being loaded can be set READY with its zeroization pending, and
       a failed product outside a VERIFY step is not seen, so a public job
       can end OK with a wrong result.
     - hang and data corruption (fault only)
     - Fixed as cases 53 to 56 describe.
     - tests ``revconv_fault``, ``ctxmgr_small_fault`` and
       ``expctl_fault_small``
   * - 46
     - A command entry in its unused phase cannot tell whether it was
       waiting, running or done. Ending it by stopping its context's work
       would abort an older job that had no fault, or zeroize a key that an
       older load staged for its commit.
     - minor (fault only)
     - A job entry stops only a job it owns (its context runs a job and no
       other job entry of the context is running), through that job's own
       abort, and completes BUS_ERROR once the job has drained. Another
       faulted job entry completes BUS_ERROR at once. A faulted load that
       has not run starts again in its turn, already stopped, so key setup
       clears its slot, and completes KEY_INVALID. If a later load or
       commit of its context has acted, it completes KEY_INVALID at once.
       Ending the load at once instead would let a following KEY_COMMIT
       make the key it was meant to replace active.
     - test ``ctxmgr_small_fault``, checker ``a_entry_phase_named``
   * - 47
     - A KEY_COMMIT that had swapped and was waiting to post faults and
       completes KEY_INVALID, so the host takes the old key for the active
       one.
     - data corruption (fault only)
     - The specification says that a commit ending this way may have
       swapped, and that ``BANK[c]`` shows which slot is active.
     - the interface specification, Completion status, and test
       ``ctxmgr_small_fault``
   * - 48
     - An idle job slot of the lane arbiter kept its last owner, so a
       fault arm reporting a failed product would send it to a context
       with nothing in that slot. Its outstanding count would drain early
       or wrap below zero.
     - data corruption and hang (fault only)
     - A slot has an owner only while it holds an offer or a product. The
       owner is cleared at the done, at a withdrawn offer and at the fault's
       end, and the fault arm reports a failed product only to an owner.
     - test ``ctxmgr_small_fault``, checker ``a_slot_state_named``, formal
       task ``arb`` (normal operation)
   * - 49
     - A slot whose done waits behind another slot of its context faults.
       The waiting done was cleared only in the busy state, so the context
       would get a done every cycle.
     - hang (fault only)
     - A pending done is cleared whenever it is emitted, whatever the
       slot's state, and the fault arm emits exactly one done.
     - test ``ctxmgr_small_fault``
   * - 50
     - A bank slot that faults while it is loaded asks for its
       zeroization at once. A failed load end or an abort on the same edge
       can free the slot first, and the next load then writes its key into
       a slot that the late zeroization sets EMPTY.
     - key leak (fault only)
     - A faulted loading slot stops its load, which completes KEY_INVALID,
       and gets no second zeroization. A slot with a zeroization requested
       or running cannot take a load. A zeroization's end moves only a
       ZEROIZING or faulted slot, and a load's end sets READY only from
       LOADING.
     - test ``ctxmgr_small_fault``, checker ``a_load_slot_loading``
   * - 51
     - With key setup's unused owner value the zeroize engine's fenced
       last operation repeats, its fence count wraps and the fence queue
       overflows.
     - hang or key leak (fault only)
     - The owner register is gone. The owner is decoded from the request
       state, which uses all eight of its encodings, so it has no unused
       value.
     - tests ``keys_*``
   * - 52
     - A Fermat engine that faults while it issues has no fence in flight,
       so a fault ending that waits for its fence never ends.
     - hang (fault only)
     - The engine keeps two bits beside its state, a fence in flight and
       an operation on offer. In its unused state it ends with its fault
       once nothing is on offer and no fence is out.
     - test ``keys_fault_small`` (faults in the issue and in the wait
       step), checker ``a_fermat_fault_drained``
   * - 53
     - A failed-product latch cleared when the verify ladder starts loses a
       failed CRT product, and one not cleared when a job starts would fail
       every later private job after a VERIFY_FAIL.
     - minor (status), and a change to normal operation
     - A separate fault bit is cleared as each job is taken. A failed done
       is the verify verdict only in the VERIFY step, with one product
       outstanding. Any other failed done stops the job's products, and the
       job completes BUS_ERROR and writes nothing.
     - test ``expctl_fault_small``, checkers of the controller
   * - 54
     - After a reconstruction fault during the result write, the final
       stage's output queue keeps its words. The next conversion writes
       them first and completes OK.
     - data corruption, then hang (fault only)
     - The drain empties the output queue and waits for its reads in
       flight, and a key store sink also ends through the drain.
     - test ``revconv_fault``
   * - 55
     - The write response overwrote the converter's error bit, so a
       faulted write that got an OKAY response completed OK.
     - data corruption (fault only)
     - The response error is ORed into the error bit.
     - test ``revconv_fault``
   * - 56
     - Zero data sent with strobes on overwrites the destination after
       the words already written.
     - minor
     - The rest of the burst goes out with its strobes off.
     - test ``revconv_fault``
   * - 57
     - Three more unused encodings ended without an error. An unused
       ladder step finished the block, so a public job wrote a wrong result
       with OK. An unused state of the forward converter reported its
       conversion done. An unused reverse-conversion index finished a
       private job OK without writing its result.
     - data corruption (fault only)
     - An unused ladder step sets the controller's fault bit, an unused
       converter state sets the converter's error bit and ends through its
       flush, and an unused conversion index ends the job BUS_ERROR.
     - tests ``expctl_fault_small`` and ``fwdconv_fault``, checkers of the
       controller and the forward converter
   * - 58
     - The unused state of key setup's wipe went idle without its done, so
       a load or a private job's clear waited forever. The review also
       read the sequencer's redundant script as having unused states, but
       all 16 of its step values are used, and its copy's unused state
       returns to idle without a write.
     - hang (fault only)
     - The wipe drops its slot hold and runs its request again, so its
       done still means every word is zero. An unused kind of the blob fetch
       writes nothing and the load ends KEY_INVALID at its field check.
     - tests ``keys_fault_small`` and ``seq_small_fault``, checkers
       ``a_wipe_state_named``, ``a_fetch_kind_named`` and the copy's state
       assertion
   * - 59
     - A faulted sequencer slot left its drain once its short fences were
       back, while the adder tree still held its results, so the slot's
       next program took a late ``s_r`` or ``sigma`` and completed with a
       wrong result.
     - data corruption (fault only)
     - The slot counts its tree results in flight. A faulted program leaves
       the drain only when the count is zero and, if its ``s_r`` went out,
       once its redundant word is written.
     - test ``seq_small_fault``, the tree count assertions of the slot
       checker
   * - 60
     - A private job ignored the error bit of its two scratch conversions,
       and key setup that of its conversions from the key store, so a
       converter fault there gave a partial value and the work ran on.
     - minor (fault only, the verify check or the bank check would fail)
     - The job completes BUS_ERROR after its clear, and the load completes
       KEY_INVALID with its slot zeroized.
     - tests ``expctl_fault_small`` and ``keys_fault_small``
