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
   * - ``top:mem_rate_seg``
     - A segment load (``vlseg3e16.v``, 192 single-beat reads) sends 0.54 reads per cycle against one per cycle, where it sent one per cycle before the LSU's scoreboard question left a register. The question register (``bv_lsu_query``) answers the element path's question in the cycle after the path first presents it, and keeps only its last ok answer. A segment access asks about the EG of a different field at every element, so by reasoning each element waits a cycle for its answer. Strided and indexed loads stay on one EG for several elements and keep their rate (``top:mem_rate_stride``, ``top:mem_rate_index``). No trace confirms this. The element path must form its next question a cycle ahead, as the write-back engine and the store sequencer do.
   * - ``unit:lsu_stream``
     - The store stream build of the LSU testbench checks that streams of 1, 2 and 4-EG unit-stride stores move one W beat per cycle. Stores of 2 and 4 EGs do (1.00 EG per cycle), but 48 stores of one EG take 58 cycles (0.83). Every store holds a pre-translation entry from intake until its last beat, and with the TLB answering in 2 cycles an entry is reused only every 10 cycles, so 8 entries start 8 stores in 10 cycles.
   * - ``top:store_rate``
     - Streams of sixteen unit-stride stores with AW, W and B never stalled move one W beat per cycle for 2 and 4-EG stores (1.00 EG per cycle), but 16 one-EG stores take 26 cycles (0.62 EG per cycle) against 16. A store holds a pre-translation entry from intake to its last beat, and with the TLB answering in 2 cycles an entry is reused only every 10 cycles, so one-EG stores outrun the 8 entries (``unit:lsu_stream`` shows the same limit at 0.83 EG per cycle with its own timing).
   * - ``top:mem_elem_gap``
     - Between two element-path loads in a row the AR port idles 10 (strided), 15 (indexed) and 10 (segment) cycles at an 8-cycle memory latency, and 8 cycles for segment loads at 30 cycles, against at most 2. Between two element-path stores the AW port idles 83 (strided and segment) and 89 (indexed) cycles against 72 and 74 (the probe pass of 64 elements, two translations and two cycles of hand-over). The address generator takes the next access only when the previous one has sent its last read and had its translations answered (see the weakness on the gap between element-path accesses).
   * - ``top:dr16_rd_err``
     - The LSU now reports a unit-stride load's read error four cycles after the R beat (``bv_lsu_rd_err``), and the cases behind an LMUL 8 ``vdivu.vv`` now take the precise load access fault: 112 of the 144 cases were precise, 27 took the bus-error interrupt and 5 were dropped with a flushed copy (run with the ``tb_top`` binary of the current RTL). The 11 mismatches left are all cases behind the ``vlse32.v`` that page-faults at element 13, where the re-sent load was still uncommitted 81 to 86 cycles after its SLVERR beat and committed with the bus-error interrupt. Their cause has not been traced.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 90% of RTL lines and branches, every cover point hit (``make coverage``)
     - Lines and branches met, cover points not. ``make coverage`` on commit 412d024 gave 97.4% of line points (1,838 of 1,888, with ``dv/coverage/bv_coverage.py`` rerun on its data once the constant functions and full-case defaults were excluded, and 96.8% of 1,899 before) and 98.8% of branch points (1,980 of 2,004) in ``rtl/``, and 77 of the 82 cover properties hit. The five missed are listed under coverage shortfalls. The target also fails because ``unit:lsu`` and ``top:mem_rate_seg`` fail on the instrumented build (see the weakness below), and it is not part of ``make ci``.
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not met, after the third attempt at the clock. Best figure, from ``make synth`` on this release's RTL (README, Timing at 400 MHz): worst slack -2,153.2 ps before placement at the slow corner (``bv_lsu``), with ``bv_perm`` at -1,502.7 ps, ``bv_mdu``, ``bv_fpu`` and ``bv_alu`` at -1,437 to -1,450 ps, ``bv_scoreboard`` at -1,329.1 ps, ``bv_mask`` at -1,272.0 ps, ``bv_mem_if`` at -1,122.3 ps, the lanes at -612.9 ps (the FP divide piece) and ``bv_vrf`` at -476.0 ps, while ``bv_issue`` (+693.4 ps) and ``bv_commit`` (+384.8 ps) meet. Before the registered unit boundaries the worst was -2,740.6 ps (``bv_perm``, commit 113ab30). The remaining chain starts at commit's registered kill and passes the multiply and divide unit, the scoreboard, the LSU and the register file (106 cells into the LSU). The mask and permute units still take their write grant in the announce cycle, and their grants still reach their own state in that cycle, so the rule of the architecture (Timing at the unit boundaries) is not yet built in them. The LSU now requests its writes a cycle ahead, and no whole-design run has been made on that RTL. Synthesized alone with 750 ps on its ports (``make synth SYN_TOP=bv_lsu``), the LSU has a worst slack of -375.3 ps against 2,500 ps, on the search of a read error report from ``v0_i`` (since split into two cycles and not timed again), then -309.5 ps from ``abort_tag_i`` into the store pointer of the pre-translation queue, -268.5 ps from ``kill_i`` to the store's register read request, -146.3 ps in the element address generator and -114.9 ps into the scoreboard question register. The writeback control has +93.1 ps and the translation pointer +101.4 ps, both under the +250 ps asked of every LSU path. No unit that misses has +250 ps, and the ALU stage of the lane has +74.3 ps against the +250 ps asked of it (design review DR-17), with the operation select from the operand queue's head mux as its worst path. Sending the lane's operation and SEW fields from a register would remove it.

Coverage shortfalls
-------------------

``make coverage`` reads the names in this table. A figure under its target, or a cover point
never hit, fails the target unless it is named here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - What is missing and why
   * - ``cover:c_axi_r_stall``
     - ``bv_mem_if`` holds ``r_ready`` high out of reset, so R is never stalled and the property cannot be hit. The plan row asks for all five channels stalled.
   * - ``cover:c_axi_b_stall``
     - ``bv_mem_if`` holds ``b_ready`` high out of reset, so B is never stalled and the property cannot be hit.
   * - ``cover:c_chained_read_lsu``
     - No test has a read of a load's destination EG granted in the cycle the LSU's write of that EG is granted. Whether the scoreboard allows it has not been worked out. A directed test would queue a consumer of each EG of a unit-stride load right behind it.
   * - ``cover:c_chained_read_mask``
     - As for the LSU, with a mask instruction as the producer. The ALU, multiplier and FPU chained reads are hit.
   * - ``cover:c_chained_read_perm``
     - As for the LSU, with a permute instruction as the producer.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr``
     - Set up, not run on this release. ``make pnr`` takes the design piece by piece from one config and one SDC: the units ``bv_issue``, ``bv_commit``, ``bv_scoreboard``, ``bv_mask``, ``bv_mem_if``, ``bv_alu``, ``bv_mdu`` and ``bv_fpu`` whole (10,027 to 41,839 cells each in ``make synth``), one lane as its ALU, multiplier, divider, FMA, FP divide and bank pieces (the FMA at 56,445 cells is the largest), the LSU as its queue, mask, translation, AR, write-back, element and store pieces, and ``bv_perm`` as its FP reduction, gather, reduction and slide datapaths. ``bv_vrf`` (138,527 cells) has no datapath submodules to take and is not laid out, and neither is the own logic of the LSU (16,900 cells) or of ``bv_perm`` with its port, intake, step and setup (29,483 cells). ``pnr/bv_pnr_check.py`` reads cells, area, setup and hold slack at both corners and the router's DRC count per piece and fails on a missing report or an unparsed line, but was tried on hand-made reports only. Only ``bv_issue`` has a bench from X, so every other piece fails that check until its bench is written. No piece was run through the flow on this release, because a layout cannot share the machine with the top-level builds of the test runs. The last run of ``bv_issue`` (an earlier release) met timing after global routing (+367 ps setup, +10 ps hold) and did not finish detailed routing.
   * - Gate-level ``top:smoke`` on the synthesized ``bv_vpu``
     - Not run. The whole-design netlist of ``make synth`` is about 1.17 million cells. A step that runs ``top:smoke`` on it with the platform's cell models and a ``fakeram7_64x256`` model was written but not built, because its build never got a top-level build slot on the shared machine, so it is not in the Makefile and its build time and memory are not known.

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
     - Killed by ``unit:mask``. M34 reports read progress for every slot whenever a step goes, and for a slot that reads even before its step goes, so the last step's report keeps coming after its tag is killed or finished. The register-file stand-in now fails a read progress report of a tag after its kill or finish, because that tag may already belong to a new instruction. M35 asks the early write question for the entry below the head instead of the one behind it. That entry has left the queue, so after a stall every write waits a cycle for its own question. A stream of eight mask-logic instructions whose write port is held for 4 cycles at the first announce must take at most 4 cycles more than the same stream without the stall (25 and 29 cycles on the design, 43 with M35). The stand-in also fails an announce whose write question was never answered ok, which M35 trips as well. Both rows run in ``make mutants`` again.
   * - M19 (``bv_lsu_st_ctrl``, ``st_adv`` of the store pointer)
     - The store pointer now steps past a store in the cycle the sequencer finishes it, so the next store starts in that cycle. The mutant keeps the pointer on the finished store, which costs two cycles per store, and ``unit:lsu`` fails when a stream of 2 or 4-EG stores moves less than one W beat per cycle. ``dv/mutants/bv_mutants.py run --ids M19`` reports it killed by ``unit:lsu``. The line moved from ``bv_lsu.sv`` into ``bv_lsu_st_ctrl.sv`` with the split of ``bv_lsu``. The row runs in ``make mutants`` again.
   * - M02, M10, M14, M26, M28, M31 and M32 (rows on ``unit:lsu``)
     - ``unit:lsu`` passes with its CI seed again, so these rows count. The lines of M02, M10, M19, M23, M27, M28 and M31 moved with the element path and the Verible reflow, and those of M02, M10 and M31 moved again into ``bv_lsu_ptq.sv`` when the queue left ``bv_lsu.sv``. Their rows follow them with the old and new text unchanged.
   * - M24 (removed)
     - Its line in ``bv_commit`` (the tail pointer step of a dispatch) is gone since the window's next state is formed in one block for the registered outputs, so the row left the table and M36 (a done report that clears the done flag) was drawn in its place by ``bv_mutants.py draw``. ``unit:ctrl`` kills it.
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
     - The address generator takes the next strided, indexed or segment access only once the previous load has sent its last read and had its translations answered, and then needs a walk step and a translation before the first read. The AR port idles 10 cycles between two strided loads and 13 between two indexed loads (TLB answering in 2 cycles), so eight 64-element loads in a row run at 0.88 and 0.85 reads per cycle at an 8-cycle read latency instead of one element per cycle. ``unit:lsu`` prints these rates and the largest AR gap between two loads of each stream, counting only cycles with a read ID free: 10 and 13 cycles at an 8-cycle read latency, 2 and 2 at a 30-cycle latency, against the aim of at most 2 at any latency. The gap is printed, not checked, because the aim is not met. Element-path stores still run one at a time, as the ordering rules require of a store behind an element-path load, but also behind an element-path store.
   * - Element-path stores with more than eight new pages translate every page twice
     - The probe pass keeps its first eight translations, and the access pass takes them when they were all of the store's new pages (checked in ``unit:lsu`` with a strided store on one page and one on two pages). A store whose probe pass takes more new pages, such as an indexed store with a page per element, asks the TLB again for every page it writes, because keeping them all would take a buffer of one translation per element.
   * - Review of the mask and permute contexts seen at the ports only
     - The write-only scoreboard question and the eight contexts of the mask and permute units were reviewed from the specification and tested at the top-level ports (``design_review.rst``, rows DR-28 to DR-40). No test can show that the two questions met on one EG in a given cycle or that all eight contexts were taken, because nothing at the ports tells, and no cover point counts either.
   * - Hang of a re-sent ``vcpop.m`` after an abort (design review row DR-40)
     - Before the LSU's pre-translation queue moved into its own module, ``top:qrev_units`` with seed 6 hung. An abort interrupted an uncommitted ``vmul.vv`` while ``vcpop.m`` and ``vfirst.m`` of an ALU-written mask waited in the mask unit behind it, and the re-sent masked ``vcpop.m`` (program item 81) never got a commit response. With the current LSU the timing differs and the seed passes, and a directed sweep of that stretch (``top:qrev_abort_ctx``) never hung. The fault is taken to be present and not reproduced. Seeds 1 to 110 of ``top:qrev_units`` passed before the cross-lane port got its request register, and they have not been run since. The mask unit, its port and the dispatch intake were read for a mechanism and none was found. In that stretch the unit sees no abort, because the abort names the oldest uncommitted tag (the ``vmul.vv``) and every younger tag is killed. A kill clears every place that holds the tag: both pending slots, the contexts, the port's request register, its operand stages, its write-queue entries and its pending read-progress reports, so a re-sent instruction that reuses the tag finds nothing left behind. ``unit:mask`` and ``unit:perm`` now test that directly: they kill the unreported instructions of a batch of one to three at a random cycle and send them again in the next cycle with the same tags, and seeds 1 to 20 of ``unit:mask`` and 1 to 16 of ``unit:perm`` pass. The hang was seen on the design of that time, whose mask unit still had its own pending slot and asked the scoreboard in the cycle a step was offered. No trace of seed 6 on that design has been taken, so the tag that stops answering and the check it waits on are not known, and the scoreboard, the ALU's mask writes and the commit unit were not read for this case.
   * - Later changes of the mask and permute units without a design review
     - The cross-lane port's request register with held scoreboard answers and early write queries, the shared dispatch intake, the byte-level compress network and the partitioned reduction adder came after the runs behind design review rows DR-42 to DR-49. The tests of those rows run on them in CI, but no reviewer has worked cases through them.
   * - Write grants of the mask and permute units in their announce cycle
     - The register file grants a variable writer its slot a cycle before its announce, and the scoreboard counts in the announce cycle only registered announces (the fixed pipelines and the requested writes). The dividers and the LSU request ahead. The mask unit and the permute unit still announce unrequested, so their writes count as written from the next cycle, which costs each of their chained readers a cycle. The sequencer fronts ask from a register, but the read grant is still formed from the full request compare inside the arbiter, not from EG compares beside it. No whole-design timing has been run on this design. Alone, ``make synth SYN_TOP=bv_scoreboard`` meets 2,500 ps register to register with 692 ps to spare and misses by 105 ps from ``fix_ann_i`` to ``ok_o`` with 750 ps on each port, and ``make synth SYN_TOP=bv_vrf`` meets with 779 ps to spare into its registers (the write request to its grant register included) and misses by 118 ps from ``head_tag_i`` to ``rd_gnt_o``.
   * - Replay reference takes Spike's values of undefined register bytes
     - Register contents are undefined after reset (interface specification, Reset), and the reference model marks such bytes unknown. When a program spills a register that no instruction wrote and loads it back, the trace's register record carries Spike's value (zero, because Spike starts with a cleared register file), and the model takes it as known from then on. In replay seed 1136 the unit spilled zeros for these registers too, so the comparison held. A unit whose register file held other values after reset would fail such a comparison although it follows the specification.
   * - Bounded proofs of commit and the memory interface
     - ``make formal`` proves the chaining invariant on the scoreboard for every trace, but the commit and memory interface jobs hold only to depth 12. In 12 cycles at most 12 tags are dispatched, so the 16-tag window never wraps, and 12 cycles cover two bursts answered out of order, but neither a full 16-beat burst nor a full LROB. k-induction fails its induction step on the memory interface at depth 4 (``a_write_exact``), because the contents of the write buffer and the LROB banks are not tied to the harness counters by any invariant, and did not decide the commit job (see the verification plan). The read progress bound is checked only on traces without kills. The element-write property of the commit job takes the LSU's restraint between its stop and the kill as an assumption, so that part rests on ``top:mem_probe``. The commit job ties the load error report off, so a precise load error and its answer are not in the proof.
   * - ``unit:lsu`` and ``top:mem_rate_seg`` under coverage
     - Built with ``--coverage-line``, ``unit:lsu`` fails ``a_out_stable`` of ``bv_lrob`` (at 525 ns in the run on commit 412d024). Built without counters, with ``--coverage-user`` alone or at ``-O1`` alone it passes. The LROB's output, displayed at each clock edge, is unchanged across the stalled cycles, so the failure may come from when the assertion samples its signals rather than from the LROB, but the cause is not found. In the same run ``top:mem_rate_seg`` saw its ``vlseg3e16.v`` send 192 reads in 355 cycles instead of 192, with no data mismatch. It was not run without counters in that measurement. Both keep ``make test`` from running on instrumented builds.
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. ``interface.rst`` forbids such aliasing between vector accesses in flight.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput.
   * - FPU results are not forwarded
     - Only the ALU and the multiplier flag full writes, so a chained read of an FPU result always takes a bank read port and can lose it to an older read on the same bank.
   * - ALU ahead of older writers on the write buffer
     - The one-stage ALU takes a bank's write buffer behind a reserved write ahead of the variable writers, the LSU included, so an older load write can wait a cycle for a younger ALU write. No test measures how often this costs a load cycle.
   * - Streams of unit-stride stores
     - A unit-stride store ends with the step of its last beat, and the next store starts in that cycle, so streams of 2 and 4-EG stores move one W beat per cycle in ``unit:lsu`` (B responses after 2 cycles). Streams of one-EG stores reach 0.83 EG per cycle, bound by the pre-translation queue (see ``unit:lsu_stream`` above). An earlier change that ended a store with the step of its last beat made ``top:intr_latency`` hang at cycle 66772 with stores and loads in flight. That hang was not rebuilt or traced. This version passes the CI seed of ``top:intr_latency`` but hangs with other seeds (see the row below).
   * - Hangs of ``top:intr_latency`` seen before the sequencer fixes
     - Seeds 6, 10, 31, 39, 47, 53, 73, 76 and 77 of ``top:intr_latency`` hung on the design before this release (seeds 1 to 82 were swept), with a ``vdiv.vv`` or ``vrem.vv`` the oldest unanswered instruction, in an interrupt or with no abort. On the LSU's question register and store stream change without the sequencer fixes, seeds 9, 15, 19, 25, 26 and 29 hung, seed 9 with an aborted tag left the oldest uncommitted while the LSU held no entry. Seeds 2, 10 and 20 were traced to design review DR-51 (the multiply and divide sequencer dropped the steps of a resumed instruction that reused a stopped tag) and seed 6 to DR-52, and both are fixed. On the merged design seeds 1 to 31, 39, 47, 53, 73, 76 and 77 pass (the tb_top binary of the merged RTL, run outside CI). The other seeds show the symptoms of DR-51 but were not traced one by one, so their cause is taken to be DR-51 by their symptom only.
   * - Hang of ``top:qrev_units`` seed 12 on the previous design
     - On the design before this release, seed 12 of ``top:qrev_units`` (seeds 1 to 84 were swept) hung with no abort: the committed masked ``vmul.vv v30, v10, v27`` never reported completion, and one AXI write had sent no W beat since cycle 404. The seed passes on the merged design (run outside CI with its tb_top binary) and is a CI test. Its cause was not traced, so the fault is taken to be present and not reproduced.
   * - One more cycle before a mask or permute step reads
     - The cross-lane port's request register, which lets the bank requests leave from registers, adds a cycle between a step's issue and its first bank request. In the unit testbenches a 16-EG ``vid.v`` and a 17-EG slide now take 25 cycles from dispatch to report (24 before), and an LMUL 8 ``vredsum.vs`` at SEW 8 takes 32 (30 before), because a reduction result returns with no step and asks its write query in the cycle after it is queued.
   * - Bank conflicts inside a mask or permute step
     - The cross-lane port takes the next step into its request register only once every read slot of the current one is granted, so a step whose two sources sit in one bank, or that loses a bank to an older read, costs the stream a cycle. Mask logic steps read two EGs (three where ``vstart`` or ``vl`` cuts a byte), the first step of a slide up to two. The EGs of ``top:short_stream`` never meet in a bank, so it runs at 1.0 EG per cycle, but a stream of ``vmand.mm`` on ``v17`` and ``v20`` (EGs 34 and 40, both in bank 0) would run at 0.5 EG per cycle by this reasoning. No test measures such a stream. Letting the free slots request the next step's EGs while one slot waits needs a second operand register per slot.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
