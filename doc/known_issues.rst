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
   * - ``top:mem_idx_resume_seed19``
     - Seed 19 of ``top:mem_idx_resume``, with the same hang as the row below.
   * - ``top:mem_idx_resume_seed14``
     - Of seeds 1 to 100 of ``top:mem_idx_resume`` (each with the same Verilator seed), 11 hang (14, 17, 19, 20, 47, 56, 57, 59, 80, 86 and 93) and two stop on an assertion at time 0 (67 and 96). Verilator seed 67 stops every test on that assertion (``top:intr_latency``, ``top:fault_resume``, ``top:qrev_units``, ``top:random`` and ``top:axi_stress`` with seed 67 did). The rows below give what the watchdog prints for each hang. An indexed load with a page per element never gets its commit response, with no AXI read outstanding and no abort active. In seeds 14, 17 and 20 the load had trapped on a fault and was resumed at its ``vstart`` (seed 14 after a page fault at element 2 and an access fault at element 4), and in seed 19 a masked ``vluxei64.v`` hangs on its first run. An abort came earlier in the test in every case. The cause is not found.
   * - ``top:mem_idx_resume_seed17``
     - Seed 17 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 21,665 with ``vluxei16.v v16, (x10), v24`` (program item 54, issued at cycle 1,661) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed20``
     - Seed 20 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 21,906 with ``vluxei16.v v16, (x10), v24`` (program item 54, issued at cycle 1,902) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed47``
     - Seed 47 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 20,808 with ``vluxei64.v v16, (x10), v24, v0.t`` (program item 24, issued at cycle 804) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed56``
     - Seed 56 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 20,701 with ``vluxei64.v v16, (x10), v24, v0.t`` (program item 24, issued at cycle 697) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed57``
     - Seed 57 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 21,351 with ``vloxei64.v v16, (x10), v24, v0.t`` (program item 46, issued at cycle 1,350) the oldest instruction without a commit response, ``abort_req_i`` high since cycle 1,392 and ``quiesced_o`` low, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed59``
     - Seed 59 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 20,497 with ``vloxei32.v v16, (x10), v24`` (program item 16, issued at cycle 493) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed80``
     - Seed 80 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 21,473 with ``vloxei64.v v16, (x10), v24, v0.t`` (program item 46, issued at cycle 1,469) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed86``
     - Seed 86 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 21,662 with ``vluxei16.v v16, (x10), v24`` (program item 54, issued at cycle 1,658) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed93``
     - Seed 93 of ``top:mem_idx_resume`` hangs. The watchdog fires at cycle 20,786 with ``vluxei64.v v16, (x10), v24, v0.t`` (program item 24, issued at cycle 782) the oldest instruction without a commit response, no abort, and no AXI transaction or translation outstanding.
   * - ``top:mem_idx_resume_seed67``
     - Seed 67 of ``top:mem_idx_resume`` stops on the assertion ``a_elem_log_in_range`` of ``bv_mask_dp`` at time 0, before the reset has ended, with the random initial values of Verilator seed 67. Seed 96 does the same. The assertion is evaluated on the initial state.
   * - ``top:mem_idx_resume_seed96``
     - Seed 96 of ``top:mem_idx_resume``, with the assertion failure of the row above.
   * - ``top:intr_latency_seed6``
     - Seed 6 of ``top:intr_latency`` hangs in an interrupt. ``abort_req_i`` rises at cycle 54,571, and ``quiesced_o`` never follows. The oldest instruction without a commit response is ``vrem.vv v8, v8, v16`` (program item 296, issued at cycle 54,482), with no AXI transaction or translation outstanding when the watchdog fires at cycle 74,494. The run takes about 75 s.
   * - ``top:intr_latency_seed10``
     - Seed 10 of ``top:intr_latency`` hangs with no abort active. The oldest instruction without a commit response is ``vdiv.vv v16, v8, v24`` (program item 53, issued at cycle 13,407), with 23 younger instructions sent behind it, ``issue_ready_o`` low and no AXI transaction or translation outstanding when the watchdog fires at cycle 33,431.
   * - ``top:store_rate``
     - Streams of sixteen unit-stride stores with AW, W and B never stalled run at 0.35 (1 EG), 0.52 (2 EGs) and 0.68 (4 EGs) W beats per cycle against one per cycle, because each store costs about two cycles beyond its beats (see the weakness on streams of unit-stride stores).
   * - ``top:mem_elem_gap``
     - Between two element-path loads in a row the AR port idles 10 (strided), 13 (indexed) and 10 (segment) cycles at an 8-cycle memory latency against at most 2 (see the weakness on the gap between element-path accesses). At a 30-cycle latency the loads meet the bound (18 idle cycles, 16 of them with all read IDs in use). Between two element-path stores the AW port idles 86 cycles (90 for indexed stores) against the bound of 72 (74) derived from the probe pass and the two translations.
   * - ``top:dr16_rd_err``
     - The current design classifies every read error on a unit-stride load as imprecise. In 76 of 144 cases the load was still waiting for its commit response long after its failing beat (74 to 1,102 cycles in the first run), behind an LMUL 8 ``vdivu.vv`` of ``vl`` 8 or more or an older faulting ``vlse32.v``, and it committed with the bus-error interrupt instead of taking the precise load access fault. The rule that commit classifies the error from its own state is not in the RTL yet. In the four cases where a flushed copy of the load saw the error, it was dropped.
   * - ``top:intr_latency_seed31``
     - Seed 31 of ``top:intr_latency`` hangs with no abort active, as seed 10 does. The watchdog fires at cycle 20,532 with ``vdiv.vv v16, v8, v24`` (program item 5, issued at cycle 508) the oldest instruction without a commit response, 23 younger ones sent behind it, ``issue_ready_o`` low and no AXI transaction or translation outstanding. Seed 39 shows the same at cycle 20,494 (issued at cycle 470).
   * - ``top:intr_latency_seed39``
     - Seed 39 of ``top:intr_latency``, with the hang of the row above.
   * - ``top:intr_latency_seed47``
     - Seed 47 of ``top:intr_latency`` hangs with no abort active. The watchdog fires at cycle 28,899 with ``vdiv.vv v16, v8, v24`` (program item 37, issued at cycle 8,875) the oldest instruction without a commit response, 23 younger ones behind it and no AXI transaction or translation outstanding.
   * - ``top:intr_latency_seed53``
     - Seed 53 of ``top:intr_latency`` hangs in an interrupt. ``abort_req_i`` rises at cycle 305 and ``quiesced_o`` never follows. The oldest instruction without a commit response is ``vdiv.vv v16, v8, v24`` (program item 5, issued at cycle 282), with no AXI transaction or translation outstanding when the watchdog fires at cycle 20,298.
   * - ``top:qrev_units_seed12``
     - Seed 12 of ``top:qrev_units`` hangs with no abort active. The committed ``vmul.vv v30, v10, v27, v0.t`` (program item 112, issued at cycle 497, committed at cycle 501) never reports completion, ``vs1r.v v10`` (program item 123, issued at cycle 508) is the oldest instruction without a commit response, and one AXI write is outstanding with no W beat since cycle 404 when the watchdog fires at cycle 20,550.
   * - ``top:intr_latency_seed73``
     - Seed 73 of ``top:intr_latency`` hangs in an interrupt. ``abort_req_i`` rises at cycle 13,040 and ``quiesced_o`` never follows. The oldest instruction without a commit response is ``vdiv.vv v16, v8, v24`` (program item 53, issued at cycle 13,032), with no AXI transaction or translation outstanding when the watchdog fires at cycle 33,040. Seed 77 shows the same with the abort at cycle 380 and the ``vdiv.vv`` (program item 5) issued at cycle 313.
   * - ``top:intr_latency_seed77``
     - Seed 77 of ``top:intr_latency``, with the hang of the row above.
   * - ``top:intr_latency_seed76``
     - Seed 76 of ``top:intr_latency`` hangs with no abort active, as seeds 10, 31, 39 and 47 do. The watchdog fires at cycle 54,554 with ``vdiv.vv v16, v8, v24`` (program item 133, issued at cycle 34,530) the oldest instruction without a commit response, 23 younger ones behind it and no AXI transaction or translation outstanding.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 90% of RTL lines and branches, every cover point hit (``make coverage``)
     - Not measured. ``make coverage`` is written (it builds every CI testbench with coverage counters and runs the CI tests), but no full run has finished, because the top-level testbench built with coverage was still compiling after 68 minutes on the loaded machine. No figure exists, and the target is not part of ``make ci``.
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not met after two attempts at the clock. Best figure, from ``make synth`` on this release's RTL before its last two LSU changes, with the timing step run by hand while ``bv_perm`` was still in ABC (so ``bv_perm`` is a black box): worst slack -2,526 ps before placement at the slow corner (``bv_mask``), with ``bv_lsu`` at -2,375 ps, ``bv_alu``, ``bv_mem_if``, ``bv_mdu`` and ``bv_fpu`` at -2,288 to -2,322 ps, the lanes at -1,743 ps, ``bv_vrf`` at -1,707 ps and ``bv_scoreboard`` at -1,439 ps, while ``bv_issue`` (+709 ps) and ``bv_commit`` (+427 ps) meet. The first whole-design run had ``bv_lsu`` at -6,742 ps and every other failing unit 700 to 830 ps worse. The removed ``v0`` forward, the LSU mask check as trees and the registered cross-lane bank requests made the difference. Every worst path now starts at commit's abort tag register and passes the LSU's scoreboard question, its write grant and the scoreboard a second time before the register-file arbiter, in one cycle (114 cells to ``bv_mask``). The cut of that chain did not land (see the weakness below). ``bv_perm`` has no timing figure: its restructured datapaths hand ABC 134,122 generic gates against 251,347 before, but no Yosys run of it has finished on the shared machine (the last was in ABC for over 80 minutes). Figures include ABC's buffer chains on high-fanout nets, which the layout flow removes. ``make pnr`` takes ``bv_issue`` alone (see its row under features not built).

Coverage shortfalls
-------------------

``make coverage`` reads the names in this table. A figure under its target, or a cover point
never hit, fails the target unless it is named here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - What is missing and why
   * - ``cover:chained_read``
     - The test plan's chained-read cover point has no cover property. A read granted in its producer's announce cycle shows only inside the register-file arbiter, and the cover module watches the ports and the testbench alone.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr``
     - Partly built. ``make pnr`` takes ``bv_issue`` alone through the stock OpenROAD flow. Its first run on this release's RTL (13,660 instances with the clock tree, hold buffers and tap cells) met timing after global routing, with a worst setup slack of +367 ps and a worst hold slack of +10 ps over both corners on estimated parasitics and no slew or capacitance violation, but had not finished detailed routing when this row was written, so routing, router DRC and the slack after extraction are not known yet. No other unit is taken. Every unit but ``bv_issue`` and ``bv_commit`` misses 400 MHz in ``make synth``, so its layout cannot pass, and ``bv_commit`` (22,700 cells) would not have routed in the time left on the shared machine. The Icarus check from X was run on the flow's synthesized ``bv_issue`` netlist, not yet on the routed one, and keeps ``issue_ready_o`` and ``disp_valid_o`` known through reset and after it (a copy of the bench that never asserts reset fails it). The top-level test with that netlist in place of the RTL (``top:smoke`` under Verilator with the PDK's cell models) was started twice and stopped both times during its C++ compile to give memory back to the shared machine, so it has not run.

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
   * - M34 and M35 (``bv_xlane_port``, the progress report of a granted step and the pointer of the early write question)
     - Drawn when the cross-lane port's lines of M17 and M21 were removed, and first run in the last CI run of this release, where both survived ``unit:mask``. M34 reports read progress for every slot whenever a step goes, and for a slot that reads even before its step goes, and M35 asks the early write question for the entry below the head instead of the one behind it. Neither can be waived (M03 and M20 take both waivers), and no test that kills them has been written or run yet, so both are held back from CI with ``--hold-ids`` until one is. Whether a top-level test (such as ``top:trev_war`` or ``top:qrev_war`` for M34) kills them has not been tried.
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
   * - Gap between element-path accesses
     - The address generator takes the next strided, indexed or segment access only once the previous load has sent its last read and had its translations answered, and then needs a walk step and a translation before the first read. The AR port idles 10 cycles between two strided loads and 13 between two indexed loads (TLB answering in 2 cycles), so eight 64-element loads in a row run at 0.88 and 0.85 reads per cycle at an 8-cycle read latency (printed by ``unit:lsu``) instead of one element per cycle. Element-path stores still run one at a time, as the ordering rules require of a store behind an element-path load, but also behind an element-path store.
   * - Element-path stores translate every page twice
     - The probe pass keeps no translations, so the access pass asks the TLB again for every page it writes.
   * - Review of the mask and permute contexts seen at the ports only
     - The write-only scoreboard question and the eight contexts of the mask and permute units were reviewed from the specification and tested at the top-level ports (``design_review.rst``, rows DR-28 to DR-40). No test can show that the two questions met on one EG in a given cycle or that all eight contexts were taken, because nothing at the ports tells, and no cover point counts either.
   * - Hang of a re-sent ``vcpop.m`` after an abort (design review row DR-40)
     - Before the LSU's pre-translation queue moved into its own module, ``top:qrev_units`` with seed 6 hung. An abort interrupted an uncommitted ``vmul.vv`` while ``vcpop.m`` and ``vfirst.m`` of an ALU-written mask waited in the mask unit behind it, and the re-sent masked ``vcpop.m`` (program item 81) never got a commit response. With the current LSU the timing differs and the seed passes, and a directed sweep of that stretch (``top:qrev_abort_ctx``) never hung. The fault is taken to be present and not reproduced. Seeds 1 to 110 of ``top:qrev_units`` passed before the cross-lane port got its request register, and they have not been run since. The mask unit, its port and the dispatch intake were read for a mechanism and none was found. In that stretch the unit sees no abort, because the abort names the oldest uncommitted tag (the ``vmul.vv``) and every younger tag is killed. A kill clears every place that holds the tag: both pending slots, the contexts, the port's request register, its operand stages, its write-queue entries and its pending read-progress reports, so a re-sent instruction that reuses the tag finds nothing left behind. The scoreboard, the ALU's mask writes and the commit unit were not read for this case.
   * - Later changes of the mask and permute units without a design review
     - The cross-lane port's request register with held scoreboard answers and early write queries, the shared dispatch intake, the byte-level compress network and the partitioned reduction adder came after the runs behind design review rows DR-42 to DR-49. The tests of those rows run on them in CI, but no reviewer has worked cases through them.
   * - Cut of the request, scoreboard and arbiter chain not landed
     - The scoreboard counting only the fixed-latency announces in their announce cycle (the LSU's write grant leaves the same-cycle chain), commit's ``abort_o`` from a register, the sequencer front's step EGs from a register and a read grant from EG compares formed beside the arbiter were written. With all but the last, ``top:intr_latency`` hung at cycle 50,984: during an abort the oldest uncommitted instruction, a ``vrem.vv v8,v24,v24`` reading a committed ``vle32.v v24``, never answered. The cause was not found, so none of it is in the RTL, and the chain through the read requests, the arbiter and the scoreboard remains. Of the timing changes only the late ``v0`` read of masked instructions, the LSU mask check as trees, the store AW sent ahead of its first beat's answers and the cross-lane units' registered bank requests landed. Design review rows DR-47 to DR-49 hold the cases for the rest.
   * - Replay reference takes Spike's values of undefined register bytes
     - Register contents are undefined after reset (interface specification, Reset), and the reference model marks such bytes unknown. When a program spills a register that no instruction wrote and loads it back, the trace's register record carries Spike's value (zero, because Spike starts with a cleared register file), and the model takes it as known from then on. In replay seed 1136 the unit spilled zeros for these registers too, so the comparison held. A unit whose register file held other values after reset would fail such a comparison although it follows the specification.
   * - Bounded proofs of commit and the memory interface
     - ``make formal`` proves the chaining invariant on the scoreboard for every trace, but the
       commit job (no write after a faulting ``vstart``) holds only to depth 12 and the memory
       interface job (no AXI response lost or duplicated, stores in order) only to depth 10,
       because ``abc pdr`` decided neither in 15 minutes, k-induction on the commit job with its
       window invariants asserted did not decide it in five, and k-induction on the memory
       interface was not tried. The memory interface job asserts no progress
       bound, so an LROB that held a beat forever would pass it, and the commit job checks write
       permission, not the element writes of the faulting instruction itself.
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
   * - One more cycle before a mask or permute step reads
     - The cross-lane port's request register, which lets the bank requests leave from registers, adds a cycle between a step's issue and its first bank request. In the unit testbenches a 16-EG ``vid.v`` and a 17-EG slide now take 25 cycles from dispatch to report (24 before), and an LMUL 8 ``vredsum.vs`` at SEW 8 takes 32 (30 before), because a reduction result returns with no step and asks its write query in the cycle after it is queued. The commit budget still charges mask and permute instructions 3 cycles of read-to-write latency, which is now one cycle short, so a chain of them can drain later than the budget assumes.
   * - Bank conflicts inside a mask or permute step
     - The cross-lane port takes the next step into its request register only once every read slot of the current one is granted, so a step whose two sources sit in one bank, or that loses a bank to an older read, costs the stream a cycle. Mask logic steps read two EGs (three where ``vstart`` or ``vl`` cuts a byte), the first step of a slide up to two. The EGs of ``top:short_stream`` never meet in a bank, so it runs at 1.0 EG per cycle, but a stream of ``vmand.mm`` on ``v17`` and ``v20`` (EGs 34 and 40, both in bank 0) would run at 0.5 EG per cycle by this reasoning. No test measures such a stream. Letting the free slots request the next step's EGs while one slot waits needs a second operand register per slot.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
