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
   * - ``top:rf_hop_fma``
     - A chained read of an FMA result goes through the bank arbiter, because every unit still reads on the combinational answer and grant, and there the register file forwards only the announced whole writes of the ALU and the multiplier (see Registered read protocol not used by the units, below). ``vle32.v v0`` of two EGs, ``vfmacc.vv v20,v0,v4``, ``vadd.vv v8,v20,v16`` and ``vse32.v v8`` take 14 cycles from the last R handshake to WLAST against 13, so the FMA adds 8 cycles against its hop of 6.
   * - ``top:rf_hop_perm``
     - A one-EG slide's consumer waits longer than the hop of 4 cycles that the test takes from the permute charge. ``vslidedown`` by 3 or 5 adds 10 cycles and ``vslide1down.vx`` adds 7 to the chain ``vle8.v``, slide, ``vadd.vv``, ``vse8.v`` (16 and 13 cycles against 11). Slides publish their destination when they finish (architecture, Chaining and the scoreboard), and on the combinational answer permute results are never served from the write-through, which accounts for part of it. The rest has not been traced.
   * - ``top:rf_ra1``
     - Kernel A with ``v4``, ``v12``, ``v20`` and ``v28`` takes 13 cycles from the last R handshake to WLAST against 12. The load's write slot request now leaves the memory interface's registers a cycle after the R handshake (architecture, LSU register writes), so a load writes three cycles after its last beat instead of two, and the rest of the chain still reads on the combinational protocol. The plan's walk of 11 cycles needs the multiplier's read of the load's EGs served from the write-through. The requirement's Kernel A (``v0``, ``v4``, ``v8``, ``v16``) takes 10 cycles, and the set ``v16``, ``v24``, ``v0`` 12.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not met, and ``make synth`` fails. Best figure, from ``make synth`` on commit df127e6 (README, Timing at 400 MHz): worst slack -10.6 ps before placement at the slow corner, at 7 endpoints inside the LSU's element address generator (``field_va_q`` -10.6 ps and -3.8 ps, ``elem_va_q`` -2.4 ps). The path runs from the register that marks the second piece of a split element through the page compare of the piece's address, which ABC maps as a chain of 22 OR gates, and the piece push into the next field's address register. Every other unit meets, the closest being ``bv_perm`` (+18.7 ps) and ``bv_scoreboard`` (+146.9 ps), and no path between units fails. Commit 69ea01d had -486.8 ps (``bv_lsu``), -155.5 ps (``bv_mdu``) and four other failing units. In ``make pnr`` the 9 pieces with a layout meet, and the other 18 were not laid out on this release (see ``make pnr`` below).

Coverage shortfalls
-------------------

``make coverage`` reads the names in this table. A figure under its target, or a cover point
never hit, fails the target unless it is named here.

No shortfall is named at present. A row would give the name (``cover:`` and the property, or
``coverage:`` and the figure) and what is missing and why.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr``
     - Not run whole, so it is not known to pass. It lays out every unit in 27 pieces, one at a time on 4 cores (README, Layout piece by piece), and no run of all of them fits in a working session. On this release 9 pieces went through the flow and all passed: ``bv_fma_lane``, ``bv_fdiv_lane``, ``bv_perm_slide``, ``bv_lsu_query`` and ``bv_issue`` with this release's config, and ``bv_alu_lane``, ``bv_div_lane``, ``bv_ram_1r1w`` and ``bv_rst_sync`` without the 50 ps setup margin that came after them. The other 18 pieces have not been laid out on this release: ``bv_vrf_reduced``, ``bv_lsu_elem``, ``bv_perm_reduced``, ``bv_lsu_st_ctrl``, ``bv_scoreboard``, ``bv_perm_fred``, ``bv_fpu``, ``bv_mask``, ``bv_mem_if``, ``bv_lsu_ptq``, ``bv_mdu``, ``bv_lsu_wb_ctrl``, ``bv_perm_gather``, ``bv_alu``, ``bv_mul_lane``, ``bv_commit``, ``bv_lsu_access`` and ``bv_perm_red``. ``bv_commit`` was laid out on an older RTL. The rows of the bench's table for ``bv_scoreboard`` and for the LSU's parts were checked against their RTL ports through slang, but not on routed netlists. A run of ``bv_mul_lane`` and one of ``bv_fma_lane`` were stopped by the out-of-memory killer in detailed routing (10.0 and 11.3 GB) while other work shared the machine, and ``bv_vrf_reduced`` was stopped by hand after placement for the same reason, so none of them has a result on 4 cores. The three largest pieces (``bv_vrf_reduced`` at about 84,000 cells, ``bv_lsu_elem`` at 79,000 and ``bv_perm_reduced`` at 74,000 after the flow's synthesis) have never been through detailed routing, so their memory and time are not known. ``top:smoke`` passes with this release's routed ``bv_issue``, built and run with the target's commands.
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
     - ``unit:lsu`` passes with its CI seed again, so these rows count. The lines of M02, M10, M19, M23, M27, M28 and M31 moved with the element path and the Verible reflow, and those of M02, M10 and M31 moved again into ``bv_lsu_ptq.sv`` when the queue left ``bv_lsu.sv``. Their rows follow them with the old and new text unchanged, except M28: the condition it changes (a new request may enter the translation request register while no abort is raised and the register is free or sending) now forms the register's ready, so the row changes the first ``&&`` of ``req_ready_o`` to ``||`` and ``unit:lsu`` kills it.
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
     - The LSU's read requests do not wait for commit's abort and kill (design review DR-80), so a request that its step cannot take still wins its bank over younger readers from the cycle of an abort or a kill until the step stops. That is the next cycle, except for an element-path store whose write stage still holds a piece to send. Such a store requests only in cycles with AW and W room while that piece waits, and it stops in the cycle after the piece leaves, so a younger reader of the bank loses at most those two cycles. No test measures this wait. A store that waits for AW or W room does not request (design review DR-115).
   * - Scoreboard answer against a 1,000 ps budget
     - The scoreboard's registered answer (``ans_o``, ``wr_ans_o``) meets with +532.0 ps alone, but the combinational ``ok_o`` and ``wr_ok_o`` that every unit still uses miss by 171.9 ps from a registered announce (``fix_ann_i``, 750 ps of input delay) to ``ok_o`` (750 ps of output delay). They leave the scoreboard when the last unit reads on the registered answer.
   * - Streams of three or more element-path stores
     - Two element-path stores in a row meet the bound of two idle AW cycles, because the younger one probes and walks during the older one's probe and access passes (``top:mem_elem_gap``). With two address generators, the probe pass of a third store can start only when the second takes the store path, and it then runs beside the second store's access pass and ends after it. In ``unit:lsu`` (B after 2 cycles) the AW port idles 2, 5 and 5 cycles before the second, third and fourth of four ``vsse32.v`` of 64 elements, and 2, 35 and 42 cycles for four ``vsoxei32.v``. Four ``vsseg3e16.v`` stay at 2, 2 and 2. For the strided stores the lag is the round trip of the probe's first translation. For the indexed stores a trace of ``unit:lsu`` shows the probe waiting for its index EGs. The store data reads, the access pass's index reads and the probe's index reads share the element path's one scoreboard question, which answers a question a cycle after it is asked and serves the store data first and the access pass next. At 64-bit indices each pass needs a new index EG every four elements, so the probe got about one index EG in eight to nine cycles and ran at about half speed. A trial build that let the probe's question go first whenever the access pass only read ahead gave 34 and 38 cycles, and it was not kept. A second question for the probe's reads would remove this wait. For the strided gap a probe pass faster than the access pass, or a third generator, would be needed.
   * - Element-path stores with more than eight new pages translate every page twice
     - The probe pass keeps its first eight translations, and the access pass takes them when they were all of the store's new pages (checked in ``unit:lsu`` with a strided store on one page and one on two pages). A store whose probe pass takes more new pages, such as an indexed store with a page per element, asks the TLB again for every page it writes, because keeping them all would take a buffer of one translation per element.
   * - Review of the mask and permute contexts seen at the ports only
     - The write-only scoreboard question and the eight contexts of the mask and permute units were reviewed from the specification and tested at the top-level ports (design review, rows DR-28 to DR-40). No test can show that the two questions met on one EG in a given cycle or that all eight contexts were taken, because nothing at the ports tells, and no cover point counts either.
   * - Later changes of the mask and permute units partly reviewed
     - The cross-lane port's request register with held scoreboard answers and early write queries, its waiting step register and its promised results (design review DR-70 and DR-71) were worked through from the specification in DR-107, with ``top:lrev_compress_intr`` (32 aborts over a committed ``vcompress.vm`` chain) and ``top:lrev_fred_budget`` (34 aborts over LMUL 8 FP reductions, which were committed then and are treated as long since their charge counts a cycle per source EG), which pass with the CI seed and with seeds 2 to 6 (outside CI). The shared dispatch intake, the byte-level compress network and the partitioned reduction adder, which came after the runs behind design review rows DR-42 to DR-49, still have no review. The tests of those rows run on them in CI.
   * - LMUL 8 unordered FP reductions treated as long
     - An unordered FP reduction asks for a source EG only once the one before has gone into its adder, and that step takes 4 cycles through the port against the adder's 3. Before it was charged the extra cycle per source EG, a committed LMUL 8 ``vfredusum.vs`` at SEW 32 was charged 70 and drained in up to 88 cycles after an abort in ``top:lrev_fred_budget`` (design review DR-107). With that cycle the LMUL 8 forms at SEW 32 (86) and SEW 64 (83) exceed the 72-cycle budget, so they now commit only when complete, and an interrupt stops them and they restart from the beginning (``top:lrev_fred_budget``, worst 11 cycles from ``abort_req_i`` to ``quiesced_o`` over 34 aborts). No test drains a committed FP reduction at LMUL 4 or below (54 cycles at SEW 32 and LMUL 4), so those charges rest on the reasoning in the architecture specification (Commit charges) only. Asking for the next source EG a step ahead would bring the charge back to 3 cycles per EG.
   * - Bank read address leaves the register file unregistered
     - The bank read arbiter forms its grant from tag compares beside the head compare, but the bank's read address register sits in ``bv_ram_1r1w`` inside the lane, so the arbiter's address leaves ``bv_vrf`` unregistered. ``make synth SYN_TOP=bv_vrf`` gives +196.8 ps from ``rd_req_i`` to ``rd_gnt_o`` and ``bank_rd_addr_o`` with the units on the combinational protocol, and a copy with every unit on the registered protocol +56.3 ps from ``head_tag_i`` to ``bank_rd_addr_o``, against the +250 ps asked of a unit alone. The register-file banks and their control are one block in the rule at the unit boundaries, so the whole-design run decides whether this path needs a read address register in ``bv_vrf``.
   * - Registered read protocol not used by the units
     - The scoreboard gives a registered answer a cycle after the question, with a flag per source read that is written whole in the next cycle, and the register file serves units of its ``RegRead`` parameter from a three-deep queue per operand slot with a registered grant, and serves promised reads from the bank's whole writes of their cycle (architecture, Register file). ``unit:sb``, ``unit:vrf`` and ``formal:sb`` check them. In ``bv_vpu`` ``RegRead`` is still zero, so every unit reads on the combinational answer and grant, which both blocks keep until the last unit moves. The moves of the ALU, multiply and FPU sequencers, of the cross-lane port of the mask and permute units and of the LSU were built on this protocol but did not pass every test, and did not land. On the sequencers' move the three units alone met with +395.5, +346.9 and +258.2 ps, but Kernel A took 13 cycles, Kernel B 0.887 and ``top:chain_perm`` failed. After a step answered wait gets its go, the question already in flight is that step again, so every later EG of a streaming producer is asked a cycle after its announce and misses the write-through, and a chained step's other operand goes to the arbiter in its request cycle and arrives a cycle after the write-through one. Reading the operands that wait on no producer a step ahead of the chained one would remove both. On the mask and permute units' move the whole top-level list passed except the three tests listed above and ``top:rf_hop_mask``, where a two-EG ``vmand.mm`` or ``vmxor.mm`` added 5 cycles against its hop of 4, because the port asks its later EGs too late for the write-through, which also puts their drain a cycle above the mask and permute charge. A one-line fault drawn in the new port (``busy_o`` of a late step cleared) survived ``unit:mask``, and alone ``bv_mask`` had +244.4 ps and both units +37.1 and +97.3 ps from ``kill_i`` to ``done_o``. On the LSU's move ``make synth SYN_TOP=bv_lsu`` missed by 1,357 ps from ``sb_ans_i`` through the choice of the next question to the question register (the next question must be formed from registers only, taking the question in flight as answered go), and ``unit:lsu`` failed its element-path gap checks (6 idle AR cycles between indexed loads, 4 and 74 idle AW cycles between element-path stores, against 2). The chaining checker ``bv_sb_check`` keeps each registered requester's bank requests in order and checks them in the cycle of their registered grant, and write-through reads in their request cycle.
   * - Trace ``fflags`` of FP work on undefined register bytes
     - The replay model keeps register bytes that no instruction wrote unknown through spills and reloads, and every replay starts from random register contents (verification plan, Spike replay). The accrued ``fflags`` records of a trace are still compared as they are, so a program whose FP instruction read an undefined byte in an active element would be held to the flags Spike raised on its zeros. The generator loads every FP operand with the instruction's own ``vl``, so no program of the seed lists should do this. That was read from the generator's source, not checked per trace. The 2,000 traces all match from random state, which shows only that no such flag differed in them.
   * - Read path of the memory interface proved at a small size
     - ``memif_read`` proves the read path for every trace (k-induction), but at 8 LROB slots, 4 read IDs, 4 tags and bursts of at most 4 beats (verification plan, Formal proofs). The 64 slots and 16-beat bursts of the reduced configuration are checked by the Verilator run of the same harness and by ``unit:memif``, not by a proof. The proved progress bound covers a beat once every beat before it has been delivered. The bound for a beat behind killed beats (2 counted cycles plus one per killed beat) is checked only in the Verilator run. The harness holds back requests while 12 or more beats are requested and not delivered, which only kills can reach. The element-write property of the commit job takes the LSU's restraint between its stop and the kill as an assumption, so that part rests on ``top:mem_probe``. The commit job also assumes the LSU's side of the load error report: no done report in the cycle of the report, and a further report on a load naming a lower element.
   * - AR of a flushed load sent under AR back-pressure
     - With ARREADY held low, the second AR in the memory interface's two-entry queue can belong to a load flushed by the abort. It is not dropped, because the LROB has already given it a read ID and slots, so the LSU reports itself idle only once that AR is being offered, and ``quiesced_o`` can wait for the handshake of the AR in front of it (interface specification, Interrupts and abort). The flushed AR is then taken after ``quiesced_o`` and its R data discarded. ``unit:memif`` holds two reads of a flushed load behind ARREADY and checks the read side's flag, and ``a_quiet_no_new_read`` in ``bv_vpu`` checks the port rule in every top-level test, and ``top:drain_ar_held`` holds ARREADY low over aborts with several loads queued.
   * - Minimum arrival of the reset at the pieces
     - ``make synth`` times the top's reset distribution against the 750 ps that the layout SDC assumes as the latest arrival on each piece's ``rst_ni`` (146.4 ps, +603.6 ps on commit df127e6, README, Timing at 400 MHz), but not against the 50 ps it assumes as the earliest, so the hold side of the reset at the piece boundaries is checked by no run until the top's own logic is laid out.
   * - Testbench runs without a reset between them
     - The environment's run loop ends after it applies a cycle's handshakes and before it drives that cycle, so a second ``env.run()`` without a reset of the unit between them sees the last drive again at the next edge. Every top-level test starts each program after a reset, and the AXI model fails a B handshake with no response due, but a repeated R beat or translation response would not be caught by the models themselves.
   * - Element-path store data wanted without the step's go
     - The element path's store-data want, which the kept answers are matched against, leaves out the step's go term, because go depends on the start of the next store. A store that walked ahead and waits for go has no kept answer for its next piece, so it cannot hold a bank that way. This rests on reading the RTL, and no test checks it.
   * - Late selects shaped for ABC without arrival times
     - ``make synth`` maps every unit in its own ABC run with one delay target and no arrival time on the unit's inputs, so ABC sees the read grant, the scoreboard answer and the abort tag as early inputs and can fold a late select back into deeper logic. The units' late selects (architecture, Timing at the unit boundaries) were therefore measured, not derived, and the same RTL moved by 20 to 50 ps between runs in whole-design timing, and some internal paths of ``bv_mask`` by up to 200 ps. The margins of ``bv_perm`` (+18.7 ps) and of the worst LSU endpoints may not survive placement, and no unit on the chain has been laid out on this release.
   * - Changes for timing proved equal only outside CI
     - The restructured ``bv_alu``, ``bv_mdu``, ``bv_fpu``, ``bv_mask``, ``bv_perm``, ``bv_scoreboard``, ``bv_vrf``, ``bv_lsu`` and ``bv_commit`` were each proved equal to their RTL before the change with Yosys and ABC, every register matched by name and its next state and every output compared for all inputs and register values (asynchronous reset taken as synchronous, undriven bits as free inputs). The scripts are not in the repository and the proofs are not repeated by any target. The unit and top-level tests of CI run on the changed RTL.
   * - Scoreboard proof time
     - The scoreboard's answer now compares a reader's EGs against each registered announce, which made the ``formal:sb`` job take 432 s instead of 156 s when run alone on a loaded machine, and 593 s instead of 221 s inside ``.ci/run`` (commit d54bc18), against the job's 900 s limit. That run took 35 min 5 s in all, against 28 min 16 s on the release before and the half hour asked.
   * - Logic of ``bv_lsu`` itself not laid out
     - ``make pnr`` lays out the LSU as its six parts, because the whole LSU is about 160,000 cells even at the reduced build's size. The logic in ``bv_lsu`` itself (the selection of queue entries for the element path, the merge of the AR, AW and W of the element path and of the sequencers onto the memory port, the idle flag and the register that marks the first edge after reset) is in no layout, so its wires between the parts are timed only by ``make synth`` before placement.
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. The interface specification (Memory ordering) forbids such aliasing between vector accesses in flight.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput. Stores are now charged per write burst and beat with the write round trip once for all committed stores (design review DR-76), which removed the round trip per store, but a committed store still keeps its whole charge until its last beat. A store behind a committed load that has not landed cannot commit (34 + 36 + 5 is over 72) and waits as the oldest uncommitted tag, which may write, so only one such store moves at a time. No test measures what that costs a stream of loads and stores.
   * - FPU results are not forwarded
     - Only the ALU and the multiplier flag full writes, so a chained read of an FPU result always takes a bank read port and can lose it to an older read on the same bank.
   * - ALU ahead of older writers on the write buffer
     - The one-stage ALU takes a bank's write buffer behind a reserved write ahead of the variable writers, the LSU included, so an older load write can wait a cycle for a younger ALU write. No test measures how often this costs a load cycle.
   * - Streams of unit-stride stores
     - A translated unit-stride store leaves its pre-translation entry for the 4-entry store queue, and the next store starts in the cycle the sequencer ends the one before, so streams of 1, 2 and 4-EG stores move one W beat per cycle in ``unit:lsu`` and ``unit:lsu_stream`` (B responses after 2 cycles), and at the top level in ``top:store_rate`` since the store charge of design review DR-76. The path from the ready pointer's decision to the store pointer, and from there to the pop of the queue head, is longer than before. The store sequencer's registers and the store queue meet in the ``make synth`` run of commit df127e6 (README, Timing at 400 MHz), where the LSU's only failing paths are inside its element address generator.
   * - Untraced hang of ``top:intr_latency`` on a design that did not land
     - A version of the registered chain cut (the scoreboard counting only registered announces in their announce cycle, commit's abort from a register and the sequencer fronts' step EGs from a register, without the read grant formed beside the arbiter) hung ``top:intr_latency`` with its CI seed (4) at cycle 50,984. During an abort the oldest uncommitted instruction, a ``vrem.vv v8,v24,v24`` that read a committed ``vle32.v v24``, never answered. That version did not land, and its RTL was not kept in the repository, so the hang cannot be rebuilt and was never traced. Its symptom is the one design review DR-51 gives (the multiply and divide sequencer dropping a resumed instruction that reuses a stopped tag), and that version predates DR-51's fix, but this is inferred from the symptom only. The parts of it that later landed run in every ``top:intr_latency`` row of CI and in the sweep of seeds 1 to 100 (verification plan, Seed sweeps) without a hang.
   * - Hangs of ``top:intr_latency`` seen before the sequencer fixes
     - Seeds 6, 10, 31, 39, 47, 53, 73, 76 and 77 of ``top:intr_latency`` hung on an earlier design (seeds 1 to 82 were swept), with a ``vdiv.vv`` or ``vrem.vv`` the oldest unanswered instruction, in an interrupt or with no abort. Seeds 2, 10 and 20 were traced to design review DR-51 (the multiply and divide sequencer dropped the steps of a resumed instruction that reused a stopped tag) and seed 6 to DR-52, and both are fixed. The six seeds that hung on the LSU's question register and store stream change without the sequencer fixes (9, 15, 19, 25, 26 and 29) were rebuilt and traced cycle by cycle to DR-51 as well (design review DR-68), and so was the hang of the CI seed (4) on commit a91d87a, which ended unit-stride stores with the step of their last beat (design review DR-88). On the merged design seeds 1 to 31, 39, 47, 53, 73, 76 and 77 pass (the tb_top binary of the merged RTL, run outside CI). Seeds 31, 39, 47, 53, 73, 76 and 77 show the symptoms of DR-51 but were not traced one by one, so their cause is taken to be DR-51 by their symptom only. On the RTL of commit 35ce9cd, with its tb_top binary run outside CI, seeds 1 to 53 of ``top:intr_latency`` and ``top:axi_stress``, 1 to 54 of ``top:fault_resume``, ``top:qrev_units`` and ``top:random``, and 1 to 55 of ``top:mem_idx_resume`` all pass. On the RTL of commit d7b4f06, and before on that of commit ef1a6f5, seeds 1 to 100 of those six tests pass (verification plan, Seed sweeps), the nine seeds above among them. The sweep has not been repeated on this release's RTL. That shows only that these seeds no longer hang, not why, so the seeds that were not traced are still attributed to DR-51 by their symptom only.
   * - One more cycle before a mask or permute step reads
     - The cross-lane port's request register, which lets the bank requests leave from registers, adds a cycle between a step's issue and its first bank request. In the unit testbenches a 16-EG ``vid.v`` and a 17-EG slide take 25 cycles from dispatch to report, against 24 without the register.
   * - Bank conflicts inside a mask or permute step
     - The cross-lane port moves the next step from its waiting register into its request register, where it may ask for banks, only once every read slot of the current one is granted, so a step whose two sources sit in one bank, or that loses a bank to an older read, costs the stream a cycle. Mask logic steps read two EGs (three where ``vstart`` or ``vl`` cuts a byte), the first step of a slide up to two. The EGs of ``top:short_stream`` never meet in a bank, so it runs at 1.0 EG per cycle, but a stream of ``vmand.mm`` on ``v17`` and ``v20`` (EGs 34 and 40, both in bank 0) would run at 0.5 EG per cycle by this reasoning. No test measures such a stream. Letting the free slots request the next step's EGs while one slot waits needs a second operand register per slot.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip. Unit-stride stores leave their entry once they are translated and their ordering waits are met, but loads keep it until their last beat is written, so the store queue does not help loads.
