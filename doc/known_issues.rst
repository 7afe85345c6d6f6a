Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not
built yet and every weakness found by reasoning, one line each with its reason. The test runner
reads the test names in the first table and reports those tests as known failures instead of
failing CI.

Failing tests
-------------

No test is listed here, because every test of ``dv/tests/ci.list`` and every unit testbench passes.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 90% of RTL lines and branches, every cover point hit (``make coverage``)
     - Lines and branches met, cover points not. ``make coverage``, run inside ``.ci/run`` on commit 89b74ad, gave 97.6% of line points (1,904 of 1,950) and 99.3% of branch points (2,129 of 2,144) in ``rtl/``, with 253 points excluded by the 7 rules of ``dv/coverage/bv_cov_exclusions.tsv``, and 80 of the 82 cover properties hit. The two missed are listed under coverage shortfalls. ``make coverage`` is part of ``make ci``, where the tests run only on the instrumented builds.
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not met, after the fifth attempt at the clock. Best figure, from ``make synth`` on this release's RTL (README, Timing at 400 MHz): worst slack -1,430.4 ps before placement at the slow corner (``bv_scoreboard``), with ``bv_lsu`` at -705.0 ps, ``bv_mask`` at -471.5 ps, ``bv_perm`` at -416.3 ps, ``bv_fpu``, ``bv_mdu`` and ``bv_alu`` at -380 to -392 ps and ``bv_vrf`` at -376.7 ps, while ``bv_issue`` (+680.3 ps), ``bv_commit`` (+301.7 ps), ``bv_mem_if`` (+72.7 ps) and the lanes (+271.1 ps, banks included) meet. The release before had -1,778.4 ps, with commit's abort tag at the start of the chain. The LSU's read requests now come from its registers and the scoreboard answer only (design review DR-80), and the chain starts at the ALU sequencer's registered write reservation, which the scoreboard counts in its announce cycle. It runs through the scoreboard's answer, the LSU's read request and the register file's read arbiter, and then, past the grant, into every unit's next scoreboard question and, through the register file's write grant (``wr_gnt_o``, which still carries the same-cycle path of an announce not requested a cycle ahead, although no writer sends one), into the scoreboard's write pointers. The next step is to form the questions from the registered grant and the write grant from the request of the cycle before only. In ``bv_perm`` the gather (-307.6 ps, -192.2 ps before) and reduction (-143.3 ps) datapaths and the cross-lane port miss on paths from the port's registered step record. The gather path got longer with the held compress mask of design review DR-85, which adds a 256-bit select in front of it. The ALU stage piece has +271.1 ps with ``vnclip.wv`` at SEW 32 in its one stage, against the +250 ps asked of it (design review DR-56). No unit that misses has +250 ps. Alone, with 750 ps on every port (``make synth SYN_TOP=<unit>``), ``bv_scoreboard`` missed by 104.6 ps from ``fix_ann_i`` to ``ok_o`` and ``bv_mask`` by 194.6 ps from ``v0_i`` on the RTL of the release before, and ``bv_perm`` did not finish synthesis whole in 33 minutes. ``bv_lsu`` alone misses by 25.3 ps from ``sb_ok_i`` to its write request ``vrf_wr_req_o`` on the RTL of DR-80, every register endpoint meets (+76.1 ps), and OpenSTA on that netlist gives its read request +645.8 ps from ``sb_ok_i`` and no path from commit's abort tag, abort or kill.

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

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr``
     - Not run whole on this release. ``make pnr`` takes the design piece by piece from one config and one SDC: the units ``bv_issue``, ``bv_commit``, ``bv_scoreboard``, ``bv_mask``, ``bv_mem_if``, ``bv_alu``, ``bv_mdu`` and ``bv_fpu`` whole (10,027 to 41,839 cells each in ``make synth``), one lane as its ALU, multiplier, divider, FMA, FP divide and bank pieces (the FMA at 56,445 cells is the largest), the LSU as its queue, mask, translation, AR, write-back, element and store pieces, and ``bv_perm`` as its FP reduction, gather, reduction and slide datapaths. ``bv_vrf`` (138,527 cells) has no datapath submodules to take and is not laid out, and neither is the own logic of the LSU (16,900 cells) or of ``bv_perm`` with its port, intake, step and setup (29,483 cells). A layout cannot share the machine with the top-level builds of the test runs, so two runs were made, and six pieces have been through the flow: ``bv_issue`` and ``bv_commit`` on the RTL of commit ef1a6f5, and the lane's divider, bank, ALU stage and FP divide on this release's RTL. All six routed with no DRC violation and no negative slack at either corner (README, Layout piece by piece), their routed netlists leave reset with their control outputs known in the bench from X, and ``top:smoke`` passes with the routed ``bv_issue``. The store charge of the commit budget changed ``bv_decode`` and ``bv_commit`` after their layout, and they were not laid out again. The first run used the target as it was before the bench from X covered every piece, so it reported ``bv_commit`` as having no bench, and the second was stopped in the synthesis of ``bv_issue``. The report check and the bench of both were run on their pieces with the target's commands afterwards. The other 20 pieces have not been laid out: ``bv_scoreboard``, ``bv_mask``, ``bv_mem_if``, ``bv_alu``, ``bv_mdu`` and ``bv_fpu``, the lane's multiplier and FMA, the eight LSU pieces and the four datapaths of ``bv_perm``. Every piece has a row in the bench's table, but the rows of those 20 were tried only on netlists from a plain Yosys synthesis to generic cells, not on routed netlists. ``bv_ram_1r1w``, ``bv_lsu_mask`` and ``bv_perm_slide`` hold no control state, so the bench checks nothing in them. The bench's model of ``fakeram7_64x256`` holds its read data during a write, as the behavioural RAM wrapper does. The platform gives only the macro's pins and timing, so that choice is not checked against the macro.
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
   * - M34 (``bv_xlane_port``, the progress report of a granted step)
     - Killed by ``unit:mask``. M34 reports read progress for every slot whenever a step goes, and for a slot that reads even before its step goes, so the last step's report keeps coming after its tag is killed or finished. The register-file stand-in fails a read progress report of a tag after its kill or finish, because that tag may already belong to a new instruction. The line moved when the port got its waiting step register, and the row follows it with the old and new text unchanged, as does M30.
   * - M35 (removed)
     - Its line (the pointer of the early write question, one entry behind the head) is gone since the port asks its write questions from registers and counts the entries at the head that may write, so the row left the table and M37 (the reset value of the request register's valid flag) was drawn in its place by ``bv_mutants.py draw`` from the same file. ``unit:mask`` kills M37, because the step that the request register holds out of reset returns to a context that is not live, which an assertion of ``bv_mask`` catches. ``bv_mutants.py run --ids M30 M34 M37`` reports all three killed. The check that M35 tripped stays in ``unit:mask``: a stream of eight mask-logic instructions whose write port is held for 4 cycles at the first announce must take at most 4 cycles more than the same stream without the stall (25 and 29 cycles on the design).
   * - M19 (``bv_lsu_st_ctrl``, ``st_adv`` of the store pointer)
     - ``st_adv`` moves a unit-stride store from the store pointer into the store queue and steps the pointer past it. The mutant never moves a store, so no unit-stride store starts, and ``unit:lsu`` reports its first random program hung (its cycle watchdog) and register groups that differ. ``dv/mutants/bv_mutants.py run --ids M19`` reports it killed by ``unit:lsu``. The store-rate checks of ``unit:lsu`` and ``unit:lsu_stream`` are not what kills it. The row runs in ``make mutants``. Its line moved to 245 when the store sequencer took the drain input of the element path, and ``bv_mutants.py run --ids M19`` reports it killed there.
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
   * - LSU's requested writes and early read-error reports seen at the ports only
     - Design review DR-96 to DR-99 and DR-104 worked the write port requested a cycle ahead and the early read-error report through from the specification, DR-73's two failing beats with the lower one later included. With the CI seed ``top:lrev_wperm_err`` (48 precise errors on a load that holds write permission, 16 of them from a base 4 bytes into a beat), ``top:lrev_v0_err`` (8 on ``v0``), ``top:lrev_two_err`` (18 cases, the higher failing beat first in all of them), ``top:lrev_wperm_abort`` (24 aborts) and ``top:lrev_reset_err`` (7 resets with a report on its way) pass, and so does ``top:lrev_fof_err`` since the fix of DR-97. The ports do not show whether a write was requested from the R handshake of a bypassed beat or from the LROB, so these tests show the results only. Seeds 2 to 6 of each also pass, run outside CI on the same ``tb_top`` binary, and they change the data, not the timing of the cases.
   * - Look-ahead generator of the element path seen at the ports only
     - Design review DR-105 and DR-106 worked the second address generator (DR-62) through from the specification: the translations of two loads on one port across an exception flush and across aborts with a slow TLB, two stores whose younger one runs its probe pass when the older one faults, a scalar store that the younger load must wait for, and a read error on a flushed look-ahead load. ``top:lrev_xlat_flush``, ``top:lrev_lookahead_order`` and ``top:lrev_lookahead_err`` pass with the CI seed and with seeds 2 to 6 (outside CI), beside the tests it was designed with (``unit:lsu`` with its CI seed and seeds 2 to 9, ``top:mem_elem_gap``, ``top:mem_elem_overlap``, ``top:mem_rate_seg``, ``top:mem_rate_stride``, ``top:mem_rate_index``, ``top:mem_elem``, ``top:mem_probe``, ``top:fault_resume`` and every ``top:mem_idx_resume`` row of the CI list, and outside CI seeds 2 to 40 of ``top:mem_idx_resume`` and 1 to 10 of ``top:fault_resume``). The ports do not show that the younger load was in the look-ahead generator when the flush came, and an index read that meets a kill in one cycle was swept by the fault element and the TLB latency, not aimed at. The hand-over between element-path stores (design review DR-100 to DR-103), in which a store reports its end before its last beat and the store behind it takes the store path before it is started, came after this review and has had none. It was tested with ``unit:lsu`` (CI seed and seeds 2 to 9), ``unit:lsu_wport``, the CI rows of ``top:mem_elem_gap``, ``top:mem_elem_overlap``, ``top:mem_elem``, ``top:mem_probe``, ``top:fault_resume``, every ``top:mem_idx_resume`` and ``top:intr_latency`` row, ``top:mem_rate_stride``, ``top:mem_rate_index``, ``top:mem_rate_seg``, ``top:random``, ``top:dr7``, ``top:dr10``, ``top:dr11``, ``top:reset_mid``, ``top:reset_quiesced`` and ``top:kernel_a``, and outside CI with the same ``tb_top`` binary seeds 2 to 20 of ``top:mem_elem_gap``, ``top:mem_probe`` and ``top:dr10``, 1 to 20 of ``top:fault_resume``, ``top:intr_latency`` and ``top:random``, 2 to 40 of ``top:mem_idx_resume`` and 2 to 10 of ``top:mem_elem`` (all passed, worst abort to ``quiesced_o`` 71 cycles, ``top:intr_latency`` seed 16).
   * - Element-path reads ask their question in the cycle they need it
     - The store data reads of an element-path store and the index and ``v0`` reads of the address generator present the scoreboard question they wait on, which the question register answers a cycle later. The register keeps the last eight ok answers to store data questions, so a repeated one is answered at once, but every EG asked about for the first time costs a cycle, and an index read that loses its bank is asked again (design review DR-82). In ``unit:lsu``, with B answering in 2 cycles, four ``vsse32.v`` of 64 elements send 256 W beats in 314 cycles (0.82 per cycle, a cycle lost at each of their 8 source EGs besides the gaps between stores), and four ``vsseg3e16.v`` send 768 in 842 (0.91), where they sent 768 in 1,562 (0.49) when only the last answer was kept.
   * - Unused read grants of the LSU
     - The LSU's read requests no longer wait for commit's abort and kill or for W room (design review DR-80), so a request that its step cannot take still wins its bank over younger readers. This happens from the cycle of an abort or a kill until the step stops, which is the next cycle except for an element-path store whose write stage still has a piece to send, and in every cycle that a store waits for W room with its next EG cleared, which an element-path store with a kept answer can do for as long as W is held. No test measures what this costs the other units.
   * - Scoreboard answer against a 1,000 ps budget
     - ``make synth SYN_TOP=bv_scoreboard`` gives +692.3 ps on the scoreboard's own registers, but -104.6 ps from a registered announce (``fix_ann_i``, 750 ps of input delay) to ``ok_o`` (750 ps of output delay). In the design the answer sits at the start of the one path between units that stays inside a cycle. A version that compares the question's EGs with this cycle's announces directly, instead of waiting for the moved write pointer, gave +25.9 ps and passed ``unit:sb``, but its ``formal:sb`` induction did not finish in the job's 300 s where the current scoreboard is proved in 92 s, so it was not kept.
   * - Streams of three or more element-path stores
     - Two element-path stores in a row meet the bound of two idle AW cycles, because the younger one probes and walks during the older one's probe and access passes (``top:mem_elem_gap``). With two address generators, the probe pass of a third store can start only when the second takes the store path, and it then runs beside the second store's access pass and ends after it. In ``unit:lsu`` (B after 2 cycles) the AW port idles 2, 5 and 5 cycles before the second, third and fourth of four ``vsse32.v`` of 64 elements, and 2, 35 and 42 cycles for four ``vsoxei32.v``. Four ``vsseg3e16.v`` stay at 2, 2 and 2. For the strided stores the lag is the round trip of the probe's first translation. For the indexed stores a trace of ``unit:lsu`` shows the probe waiting for its index EGs. The store data reads, the access pass's index reads and the probe's index reads share the element path's one scoreboard question, which answers a question a cycle after it is asked and serves the store data first and the access pass next. At 64-bit indices each pass needs a new index EG every four elements, so the probe got about one index EG in eight to nine cycles and ran at about half speed. A trial build that let the probe's question go first whenever the access pass only read ahead gave 34 and 38 cycles, and it was not kept. A second question for the probe's reads would remove this wait. For the strided gap a probe pass faster than the access pass, or a third generator, would be needed.
   * - Element-path stores with more than eight new pages translate every page twice
     - The probe pass keeps its first eight translations, and the access pass takes them when they were all of the store's new pages (checked in ``unit:lsu`` with a strided store on one page and one on two pages). A store whose probe pass takes more new pages, such as an indexed store with a page per element, asks the TLB again for every page it writes, because keeping them all would take a buffer of one translation per element.
   * - Review of the mask and permute contexts seen at the ports only
     - The write-only scoreboard question and the eight contexts of the mask and permute units were reviewed from the specification and tested at the top-level ports (``design_review.rst``, rows DR-28 to DR-40). No test can show that the two questions met on one EG in a given cycle or that all eight contexts were taken, because nothing at the ports tells, and no cover point counts either.
   * - Later changes of the mask and permute units partly reviewed
     - The cross-lane port's request register with held scoreboard answers and early write queries, its waiting step register and its promised results (design review DR-70 and DR-71) were worked through from the specification in DR-107, with ``top:lrev_compress_intr`` (32 aborts over a committed ``vcompress.vm`` chain) and ``top:lrev_fred_budget`` (34 aborts over committed FP reductions), which pass with the CI seed and with seeds 2 to 6 (outside CI). The shared dispatch intake, the byte-level compress network and the partitioned reduction adder, which came after the runs behind design review rows DR-42 to DR-49, still have no review. The tests of those rows run on them in CI.
   * - FP reduction charges below their drain
     - A committed LMUL 8 ``vfredusum.vs`` at SEW 32 is charged 70 and drains in up to 88 cycles after an abort, and one at SEW 64 with a one-EG mask instruction that reads its result (72 together) in up to 94, in ``top:lrev_fred_budget`` (design review DR-107). The 96-cycle bound held there with 2 cycles to spare instead of the 24 that the budget keeps, so a bank conflict or a slower case could pass it. No case above 96 cycles was found.
   * - Translation responses of flushed instructions not specified
     - The interface gives the outcome of translation requests outstanding at an abort, but not of those owed to an instruction flushed by an exception (design review DR-105). In ``top:lrev_xlat_flush`` the design took and discarded them and kept at most four outstanding, but there is no stated rule to check this against.
   * - Read grant formed inside the arbiter
     - The sequencer fronts ask from a register, but the read grant is still formed from the full request compare inside the register file's arbiter, not from EG compares beside it. Alone, ``make synth SYN_TOP=bv_scoreboard`` meets 2,500 ps register to register with 692 ps to spare and misses by 105 ps from ``fix_ann_i`` to ``ok_o`` with 750 ps on each port, and ``make synth SYN_TOP=bv_vrf`` meets with 779 ps to spare into its registers (the write request to its grant register included) and misses by 118 ps from ``head_tag_i`` to ``rd_gnt_o``.
   * - Trace ``fflags`` of FP work on undefined register bytes
     - The replay model keeps register bytes that no instruction wrote unknown through spills and reloads, and every replay starts from random register contents (verification plan, Spike replay). The accrued ``fflags`` records of a trace are still compared as they are, so a program whose FP instruction read an undefined byte in an active element would be held to the flags Spike raised on its zeros. The generator loads every FP operand with the instruction's own ``vl``, so no program of the seed lists should do this. That was read from the generator's source, not checked per trace. The 2,000 traces all match from random state, which shows only that no such flag differed in them.
   * - Bounded proof of the memory interface's read path
     - ``make formal`` proves the chaining invariant on the scoreboard, the commit invariant and the write path of the memory interface for every trace (k-induction), but the read path (``memif_read``) holds only to depth 10, lowered from 12 because step 11 did not finish in 10 minutes once the LROB held the state of the early read-error report. In 10 cycles no 16-beat burst completes and the 64-slot LROB never turns over. The AR queue and the LROB's run table are tied to the harness counters (``a_read_state``), but k-induction on the AR order and ID properties with them did not decide the induction step, and the contents of the LROB banks, staging registers and output queue are not tied to the beat marks, which ``a_read_exact`` and ``a_read_progress`` would need. The read progress bound is checked only on traces without kills. The element-write property of the commit job takes the LSU's restraint between its stop and the kill as an assumption, so that part rests on ``top:mem_probe``. The commit job ties the load error report off, so a precise load error and its answer are not in the proof.
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. ``interface.rst`` forbids such aliasing between vector accesses in flight.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput. Stores are now charged per write burst and beat with the write round trip once for all committed stores (design review DR-76), which removed the round trip per store, but a committed store still keeps its whole charge until its last beat. A store behind a committed load that has not landed cannot commit (34 + 36 + 5 is over 72) and waits as the oldest uncommitted tag, which may write, so only one such store moves at a time. No test measures what that costs a stream of loads and stores.
   * - FPU results are not forwarded
     - Only the ALU and the multiplier flag full writes, so a chained read of an FPU result always takes a bank read port and can lose it to an older read on the same bank.
   * - ALU ahead of older writers on the write buffer
     - The one-stage ALU takes a bank's write buffer behind a reserved write ahead of the variable writers, the LSU included, so an older load write can wait a cycle for a younger ALU write. No test measures how often this costs a load cycle.
   * - Streams of unit-stride stores
     - A translated unit-stride store leaves its pre-translation entry for the 4-entry store queue, and the next store starts in the cycle the sequencer ends the one before, so streams of 1, 2 and 4-EG stores move one W beat per cycle in ``unit:lsu`` and ``unit:lsu_stream`` (B responses after 2 cycles), and at the top level in ``top:store_rate`` since the store charge of design review DR-76. The path from the ready pointer's decision to the store pointer, and from there to the pop of the queue head, is longer than before. ``make synth`` ran on this release's RTL, and the LSU's worst path there is the chain across the units (README, Timing at 400 MHz), but these paths were not looked up in its report.
   * - Untraced hang of ``top:intr_latency`` on a design that did not land
     - A version of the registered chain cut (the scoreboard counting only registered announces in their announce cycle, commit's abort from a register and the sequencer fronts' step EGs from a register, without the read grant formed beside the arbiter) hung ``top:intr_latency`` with its CI seed (4) at cycle 50,984. During an abort the oldest uncommitted instruction, a ``vrem.vv v8,v24,v24`` that read a committed ``vle32.v v24``, never answered. That version did not land, and its RTL was not kept in the repository, so the hang cannot be rebuilt and was never traced. Its symptom is the one design review DR-51 gives (the multiply and divide sequencer dropping a resumed instruction that reuses a stopped tag), and that version predates DR-51's fix, but this is inferred from the symptom only. The parts of it that later landed run in every ``top:intr_latency`` row of CI and in the sweep of seeds 1 to 100 (verification plan, Seed sweeps) without a hang.
   * - Hangs of ``top:intr_latency`` seen before the sequencer fixes
     - Seeds 6, 10, 31, 39, 47, 53, 73, 76 and 77 of ``top:intr_latency`` hung on the design before this release (seeds 1 to 82 were swept), with a ``vdiv.vv`` or ``vrem.vv`` the oldest unanswered instruction, in an interrupt or with no abort. Seeds 2, 10 and 20 were traced to design review DR-51 (the multiply and divide sequencer dropped the steps of a resumed instruction that reused a stopped tag) and seed 6 to DR-52, and both are fixed. The six seeds that hung on the LSU's question register and store stream change without the sequencer fixes (9, 15, 19, 25, 26 and 29) were rebuilt and traced cycle by cycle to DR-51 as well (design review DR-68), and so was the hang of the CI seed (4) on commit a91d87a, which ended unit-stride stores with the step of their last beat (design review DR-88). On the merged design seeds 1 to 31, 39, 47, 53, 73, 76 and 77 pass (the tb_top binary of the merged RTL, run outside CI). Seeds 31, 39, 47, 53, 73, 76 and 77 show the symptoms of DR-51 but were not traced one by one, so their cause is taken to be DR-51 by their symptom only. On the RTL of commit 35ce9cd, with its tb_top binary run outside CI, seeds 1 to 53 of ``top:intr_latency`` and ``top:axi_stress``, 1 to 54 of ``top:fault_resume``, ``top:qrev_units`` and ``top:random``, and 1 to 55 of ``top:mem_idx_resume`` all pass. On the RTL of this release, and before on that of commit ef1a6f5, seeds 1 to 100 of those six tests pass (verification plan, Seed sweeps), the nine seeds above among them. That shows only that these seeds no longer hang, not why, so the seeds that were not traced are still attributed to DR-51 by their symptom only.
   * - One more cycle before a mask or permute step reads
     - The cross-lane port's request register, which lets the bank requests leave from registers, adds a cycle between a step's issue and its first bank request. In the unit testbenches a 16-EG ``vid.v`` and a 17-EG slide now take 25 cycles from dispatch to report (24 before), and an LMUL 8 ``vredsum.vs`` at SEW 8 takes 31 (30 before).
   * - Bank conflicts inside a mask or permute step
     - The cross-lane port moves the next step from its waiting register into its request register, where it may ask for banks, only once every read slot of the current one is granted, so a step whose two sources sit in one bank, or that loses a bank to an older read, costs the stream a cycle. Mask logic steps read two EGs (three where ``vstart`` or ``vl`` cuts a byte), the first step of a slide up to two. The EGs of ``top:short_stream`` never meet in a bank, so it runs at 1.0 EG per cycle, but a stream of ``vmand.mm`` on ``v17`` and ``v20`` (EGs 34 and 40, both in bank 0) would run at 0.5 EG per cycle by this reasoning. No test measures such a stream. Letting the free slots request the next step's EGs while one slot waits needs a second operand register per slot.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip. Unit-stride stores leave their entry once they are translated and their ordering waits are met, but loads keep it until their last beat is written, so the store queue does not help loads.
