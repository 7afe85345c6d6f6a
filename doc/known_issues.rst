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
   * - ``top:short_stream``
     - Streams of one-EG instructions reach 0.660 EG per cycle for mask logic, 0.500 for slides and 0.969 interleaved, against 1.0. The causes given here come from reading the RTL and are not confirmed in a waveform. A mask logic step reads three EGs, and when two of them sit in one bank the step waits a cycle, because the port hands out the next step only once every slot of the current one is granted. A one-EG slide takes two steps, the priming read and the step that writes.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not measured on the whole design, so the per-unit worst slack of the full build is not known and no failing path outside the commit unit has been found or fixed. The first whole-design ``make synth`` run was stopped by the memory limit of the shared machine during technology mapping (5.4 GB). A second run on the final RTL was still in Yosys's generic optimization after 40 minutes and was stopped there to leave the machine to the final CI run. Run alone (``make synth SYN_TOP=bv_issue`` and ``SYN_TOP=bv_commit``), ``bv_issue`` meets 2,500 ps with 530 ps of slack and ``bv_commit`` with 703 ps, after its budget sum and report select were restructured (it was at -596 ps before). These figures are before placement and time data pins only. ``make pnr`` is not written.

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
   * - M01 (removed)
     - It showed that ``signed_op`` was set for the signed compares but never read by them. The dead line was removed, so the row left the table and M31 was drawn in its place.
   * - M27 (``bv_lrob``, a reset condition)
     - Killed by ``unit:memif`` since it resets the memory interface with the LROB full, checks that the LROB then accepts 16-beat reads until less than one burst of its 64 slots is free while the LSU takes no beat (52 beats with the read of the first cycle), and that every accepted beat is delivered. The mutant delivered no beat at all, which the earlier test missed because random kills emptied the expected list while draining. The row runs in ``make mutants`` again.
   * - M19 (``bv_lsu``, ``st_adv`` of the store pointer)
     - Survives ``unit:lsu`` and is held back from CI. The copy drawn is the advance taken when a store finishes its last beat, and another branch advances the pointer one cycle later, so the fault only costs time. ``unit:lsu`` prints the rate of streams of 1, 2 and 4-EG unit-stride stores: 0.34, 0.50 and 0.67 EG per cycle on the design against 0.25, 0.41 and 0.58 with the fault. The requirements state no rate for a stream of stores, so the rate is not checked, no test kills the row, and it stays held because both waivers are taken by M03 and M20. Stores with nothing to send, a store passing a slow older load and 24 further seeds do not kill it either. A check that stores of n beats start n + 1 cycles apart killed it while stores ended with the step of their last beat, but that change is out again (see the weakness on streams of unit-stride stores). On the current design stores start n + 2 cycles apart and the mutant makes it n + 3, but no check of that spacing is in the testbench yet, so the row stays held.
   * - M02, M10, M14, M26, M28, M31 and M32 (rows on ``unit:lsu``)
     - ``unit:lsu`` passes with its CI seed again, so these rows count. The lines of M02, M10, M19, M23, M27, M28 and M31 moved with the element path and the Verible reflow, and those of M02, M10 and M31 moved again into ``bv_lsu_ptq.sv`` when the queue left ``bv_lsu.sv``. Their rows follow them with the old and new text unchanged.
   * - M05 and M25 (removed)
     - Their lines are gone after later edits of ``bv_commit`` and ``bv_vrf``, so the rows left the table and M32 and M33 were drawn in their place. Both are killed.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - ``unit:lsu`` under Verilator seed 23
     - ``unit:lsu`` passes with its CI seed and with Verilator seeds 2 to 22 and 24 to 30. With seed 23 it stops at time 537835 on the assertion ``a_ann_with_entry`` of ``bv_lsu`` (a register write announced for an engine whose queue entry is no longer valid). The same stop shows on the design before the queue split and the translation fix, so it is older than both. The cause is not found.
   * - Element-path accesses run one at a time
     - The element engine takes the next strided, indexed or segment access only when the previous one has finished, so two element-path loads in a row do not overlap their reads, and younger memory instructions wait to translate until an element-path load has sent its last read.
   * - Index reads of indexed accesses
     - The address generator holds one EG of indices and reads the next one only when it needs it, so each new index EG costs two cycles of address generation (one EG per four elements at index EEW 64).
   * - Element-path stores translate every page twice
     - The probe pass keeps no translations, so the access pass asks the TLB again for every page it writes.
   * - Architecture changes without a design review
     - The second scoreboard query per unit (a write-only query for the mask and permute units) and the eight instruction contexts of those units changed the architecture after the last design review and have not been through one. The Kernel A forwarding change has (see ``design_review.rst``).
   * - Length of ``make ci``
     - ``make ci`` aims at ten minutes. The last ``.ci/run`` took 43 minutes on 8 cores, shared with other jobs for about half of it. The top-level testbench build (8 to 11 minutes), the unit testbench builds and the mutants that rebuild the top-level testbench (M11, M13) take most of it.
   * - Replay seeds 1136 and 1332
     - They fail only the testbench's store-order check, on ``vs8r.v`` spills of registers that no trace record wrote (seed 1136: v9 to v15 at 0x80008f20), while the final memory and registers match. The check does not skip bytes whose value the reference model cannot know, or the model marks them as known. The cause is not settled, so these two seeds are counted as failures in the 99.90%.
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. ``interface.rst`` forbids such aliasing between vector accesses in flight.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput.
   * - FPU results are not forwarded
     - Only the ALU and the multiplier flag full writes, so a chained read of an FPU result always takes a bank read port and can lose it to an older read on the same bank.
   * - ALU ahead of older writers on the write buffer
     - The one-stage ALU takes a bank's write buffer behind a reserved write ahead of the variable writers, the LSU included, so an older load write can wait a cycle for a younger ALU write. No test measures how often this costs a load cycle.
   * - Streams of unit-stride stores
     - Back-to-back unit-stride stores with B responses after 2 cycles run at 0.34 EG per cycle for 1-EG stores, 0.46 for 2-EG and 0.67 for 4-EG stores (printed by ``unit:lsu`` with its CI seed), so each store costs about two cycles beyond its beats. No rate is required for store streams. Ending a store with the step of its last beat, so that the next store starts a cycle earlier (0.47, 0.62 and 0.80 EG per cycle in ``unit:lsu``), passed ``unit:lsu`` on 30 seeds but made ``top:intr_latency`` hang at cycle 66772 with stores and loads left in flight. The cause was not found, so that change was taken out again.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
