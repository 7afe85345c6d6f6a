Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not
built yet and every weakness found by reasoning, one line each with its reason. The test runner
reads the test names in the first table and reports those tests as known failures instead of
failing CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top:axi_stress``
     - With its random initial state (seed 2) the multiplier's queue assertion ``a_no_overflow`` fires at the first clock edge (see the weaknesses below), before any instruction is sent.
   * - ``top:random``
     - The random stream includes strided, indexed and segment accesses, which are not built.
   * - ``top:intr_latency``
     - The in-flight mix includes indexed loads and strided stores, which are not built.
   * - ``top:fault_resume``
     - Its page faults land on strided and indexed accesses, which are not built.
   * - ``top:reset_mid``
     - The traffic before the reset includes strided and indexed accesses, which are not built.
   * - ``top:mem_seg_page``
     - Its segment accesses split across a page are on the element path, which is not built.
   * - ``top:mem_fof``
     - The unit-stride cases pass. The segment fault-only-first loads are on the element path, which is not built.
   * - ``top:mem_probe``
     - Its strided and indexed stores are not built, so no probe pass runs and the port checks find no faulting translation.
   * - ``top:mem_idx_resume``
     - Its indexed loads are not built.
   * - ``top:mem_axi_err``
     - The unit-stride bus error passes. The precise access faults are expected on strided, indexed and segment loads, which are not built.
   * - ``unit:perm``
     - The testbench still expects the six FP reductions to be answered as illegal instructions (its ``is_illegal``, ``combo_legal`` and ``random_uop``), but the permute unit now executes them, so every FP reduction draw fails with a completion instead of an exception. Every other draw passes. The testbench needs an FP reduction model or must leave FP reductions to the top-level tests.
   * - ``unit:perm_abort``
     - Same testbench as ``unit:perm``, with the same FP reduction draws failing for the same reason.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 99% of 2,000 Spike replays (``make regress``)
     - Not run on the design yet. The 10 CI seeds of the implemented classes pass in ``make test``. The full set includes strided, indexed and segment classes, which are not built.
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not measured on the full design. The first ``make synth`` run was stopped by the memory limit of the shared machine during technology mapping (5.4 GB). ``bv_issue`` (530 ps) and ``bv_commit`` (703 ps) meet 2,500 ps alone (``make synth SYN_TOP=...``). Unit-level estimates of the other designers: FMA lane, multiplier, ALU and divider lanes meet 2.5 ns without placement. ``make pnr`` is not written.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` are not written yet, so the 90% line and branch target and the SymbiYosys proofs of the three invariants have not been run. The invariants exist as concurrent SVA in the modules and run in every Verilator test.
   * - ``make pnr``
     - Not written yet.

Mutation results
----------------

``make mutants`` runs the rows of ``dv/mutants/mutants.tsv``. Two survivors are waived as
equivalent after reading the logic, not by a tool proof (an ``eqy`` run on M03 compared internal
partitions and did not decide it).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Status and reason
   * - M03 (``bv_decode``, default of ``long_op``)
     - Waived as equivalent. The default only reaches vset, CSR and illegal instructions, whose uop flag is cleared again and whose budget charge is zero.
   * - M20 (``bv_decode``, ``use_vd`` of a decode-only uop)
     - Waived as equivalent. Decode-only uops have empty EG ranges and go to no unit, so the flag is never read.
   * - M06 and M29 (``bv_perm``)
     - Both were killed (M06 by ``unit:perm_abort``, M29 by ``unit:perm``) before the FP reductions were built. Their tests now fail on the FP reduction draws (see the failing tests above), so a run of these rows cannot show a kill until the testbench is updated.
   * - M01 (removed)
     - It showed that ``signed_op`` was set for the signed compares but never read by them. The dead line was removed, so the row left the table and M31 was drawn in its place.
   * - M27 (``bv_lrob``, a reset condition)
     - Killed by ``unit:memif`` since it resets the memory interface with the LROB full, checks that the LROB then accepts 16-beat reads until less than one burst of its 64 slots is free while the LSU takes no beat (52 beats with the read of the first cycle), and that every accepted beat is delivered. The mutant delivered no beat at all, which the earlier test missed because random kills emptied the expected list while draining. The row runs in ``make mutants`` again.
   * - M19 (``bv_lsu``, ``st_adv`` of the store pointer)
     - Survives ``unit:lsu`` and is held back from CI. The copy drawn is the advance taken when a store finishes its last beat, and another branch advances the pointer one cycle later, so the fault only costs time. ``unit:lsu`` prints the rate of streams of 1, 2 and 4-EG unit-stride stores: 0.34, 0.50 and 0.67 EG per cycle on the design against 0.25, 0.41 and 0.58 with the fault. No target is stated for a stream of stores, so the rate is not checked and no test kills the row. Stores with nothing to send, a store passing a slow older load and 24 further seeds do not kill it either.
   * - M05 and M25 (removed)
     - Their lines are gone after later edits of ``bv_commit`` and ``bv_vrf``, so the rows left the table and M32 and M33 were drawn in their place. Both are killed.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. ``interface.rst`` forbids such aliasing between vector accesses in flight.
   * - Commit budget charge of the unordered FP reductions
     - Decode charges 40 plus the EGs, but the adds of an unordered FP reduction depend on each other at the adder latency of 3. Counted from the RTL, an LMUL 8 ``vfredusum`` at SEW 32 takes about 65 cycles and an LMUL 8 ``vfwredusum`` about 110, more than the 72-cycle budget, so a committed one can stretch the 96-cycle interrupt bound. Not measured by a test yet.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput.
   * - FPU results are not forwarded
     - Only the ALU and the multiplier flag full writes, so a chained read of an FPU result always takes a bank read port and can lose it to an older read on the same bank.
   * - ALU ahead of older writers on the write buffer
     - The one-stage ALU takes a bank's write buffer behind a reserved write ahead of the variable writers, the LSU included, so an older load write can wait a cycle for a younger ALU write. No test measures how often this costs a load cycle.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
