Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show. A second review of
the plan followed later with the same brief. Every fault they found was fixed in the plan, and each
row names the test or run that covers it. The forwarding of chained reads, added later to meet the
Kernel A target, had its own review from the requirements and the changed specification only, and
its cases are in the third table. The write-only scoreboard question and the eight instruction
contexts of the mask and permute units were reviewed in the same way, and their cases are in the
fourth table. The fifth table holds the review of the later changes to the mask and permute units
and of the timing changes to the ``v0`` read, the scoreboard and the abort. Faults that tests found
after the reviews follow, then hangs of earlier designs traced later and the faults found on the
write ports of the mask and permute units, then the review of the timing rule at the unit
boundaries, the timing faults of the lane units, the faults found while building the LSU's
requested writes, the slow chains behind ``viota`` and ``vcompress``, the hand-over between
element-path stores, the timing fault of the LSU's read requests with the faults found while fixing
it, and the cases of the store charge in the commit budget follow. The review of the LSU's
requested writes and early read-error reports, the element path's look-ahead generator and the
cross-lane port of the mask and permute units follows, the review of the registered scoreboard
answer, which the second miss of the whole-design timing led to, follows, then the faults found at
the top-level ports, and the late grants and the layout run close the document. Test names are those of ``dv/tests/ci.list`` (``top:``) and
of the unit testbenches in ``dv/unit`` (``unit:``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - ``vsetvli e32,m4``, a long ``vlse32.v v8``, ``vsetvli e8,m1``, ``vadd``. The ``vlse32`` faults or is aborted after decode already moved to e8,m1, so the handler saves the wrong ``vtype`` and ``vl`` and the resumed load runs at SEW 8. A younger ``csrwi vxrm`` does the same.
     - data corruption
     - Commit keeps committed ``vtype``, ``vl``, ``vxrm`` and ``vstart`` and every flush reloads decode from them.
     - ``unit:ctrl`` (flush restore); ``top:dr1``
   * - DR-2
     - A faulting instruction with a younger ``vadd`` still in the instruction queue: the ``vadd`` runs after the trap, sends an unexpected response and runs again when re-sent. An illegal instruction flushed nothing either.
     - data corruption, duplicated response, hang
     - Every exception, illegal included, and every interrupt flushes younger tags, decode and the queue. Flushed instructions get no response.
     - ``unit:ctrl`` (response counting); ``top:dr2``
   * - DR-3
     - LMUL 8 ``vfdiv`` with a divide by zero at element 3 is interrupted at ``vstart`` 40. DZ only reached the core through completion reports of committed instructions, so the resumed run never sets it. The same holds for ``vxsat``.
     - wrong architectural result
     - Exception and interrupted responses carry the ``fflags`` and ``vxsat`` accrued below ``vstart``.
     - ``unit:ctrl`` (accrual below vstart); ``top:dr3``
   * - DR-4
     - ``viota.m`` uncommitted under a full budget, interrupted after 4 EGs and reported with ``vstart`` 32. RVV requires ``vstart`` 0 for ``viota`` and its kin, so the resume traps or computes a wrong prefix.
     - wrong result or spurious trap
     - The vstart-zero instructions, reductions and ``vcompress`` restart from 0 on abort, and decode raises illegal instruction when ``vstart`` is nonzero.
     - ``unit:ctrl`` (illegal on nonzero vstart); ``top:dr4``
   * - DR-5
     - ``vsadd.vv`` that saturates late, ``csrwi vxsat,0``, ``csrr a0,vxsat``: the write runs in decode before the ``vsadd`` completes, which then sets ``vxsat`` again, and the read returns 1.
     - wrong result
     - Every read and write of ``vxsat`` and ``vcsr`` waits for every older instruction to complete.
     - ``unit:ctrl`` (CSR wait); ``top:dr5``
   * - DR-6
     - LMUL 8 ``vle32 v16``, masked ``vfadd.vv v8,v8,v16,v0.t``, independent ``vmseq.vx v0,v24,a1``: the ``vmseq`` overwrites ``v0`` while the chained ``vfadd`` still needs the old mask.
     - data corruption
     - ``v0`` is a separate tracked source of every ``v0`` reader, released when the last EG that uses those bits issues. The shadow takes writes with the banks.
     - ``unit:sb`` (v0 WAR); ``top:dr6``
   * - DR-7
     - A scalar store in the core's store buffer and a vector load that waits for it while the core holds the store behind the pending load: hang. Or ``vle32``, ``vse32``, ``lw`` reading old memory because a pending-store level was low.
     - hang, data corruption
     - Counts in both directions: completed vector loads and stores out, and the core tags scalar accesses with the vector loads and stores sent before them.
     - ``top:dr7``
   * - DR-8
     - Kernel B stepped by 128 bytes at LMUL 4 means ``vl`` 32 (4 EGs per instruction). The six-cycle FMA accumulator loop then caps it at 0.67 EG per cycle.
     - requirement missed
     - Kernel B is ``vl`` 64 with a 256-byte step (8 EGs per instruction). Kernel A is ``vl`` 64.
     - ``top:kernel_b``
   * - DR-9
     - ``vfredusum.vs`` at SEW 32 on {2^24, 1, 1, -2^24}: Spike sums in order and gets 0, the butterfly gets 1, so trace comparison fails on correct hardware.
     - requirement missed
     - The butterfly stays. The architecture specification fixes the tree order and identity, and the checker takes these two instructions' expected values from an independent implementation in that order.
     - ``top:dr9`` (that case, then the random ``vfredusum`` and ``vfwredusum`` vectors, with SoftFloat expected values in the tree order); ``top:fred``
   * - DR-10
     - Oldest uncommitted ``vsse8.v`` at LMUL 1 aborted just after element 0 of EG 1: stopping at the EG boundary needs 31 more single-beat writes against 8 outstanding, about 100 to 124 cycles.
     - requirement missed (96-cycle bound)
     - Element-path instructions stop at the next element or segment.
     - ``top:dr10``; ``top:intr_latency``
   * - DR-11
     - Committed ``vse32 v1``, ``vle32 v2``, ``vse32 v3``, ``vle32 v4`` to one address wait a full round trip each (about 130 cycles) while the budget charged 8 EG-cycles. A committed load followed by 14 page-crossing committed stores needs about 128 cycles.
     - requirement missed (96-cycle bound)
     - Memory instructions commit only after their ordering waits are met and are charged their round trips, stores per write transaction against the 8-write limit.
     - ``top:dr11``; ``top:intr_latency``
   * - DR-12
     - Abort while four translation requests are outstanding and the TLB misses: waiting for them can take hundreds of cycles.
     - requirement missed when the TLB misses
     - On abort the LSU stops requesting, counts the requests outstanding and discards that many responses, without waiting for them before ``quiesced_o``.
     - ``top:dr12``
   * - DR-13
     - The write-data buffer at 16 x (256 + 32) bits is 4,608 bits, above the flop limit, and the LROB's even and odd banks cannot share one macro.
     - minor
     - Write-data buffer in flops with data and strobes in separate arrays of at most 4,096 bits. LROB as two 32-slot one-port banks, each on a ``fakeram7_64x256`` with its upper half unused.
     - ``make elab`` (memory sizes in the Yosys statistics)
   * - DR-14
     - Kernel A meets 12 cycles only if the grant and bank arbitration of a chained read happen in the producer's announce cycle. A separate arbitration cycle per hop gives 13. ``vnclip`` at SEW 32 is estimated at 2.3 to 2.5 ns in the one ALU stage.
     - requirement missed, timing
     - Grant and arbitration happen in the announce cycle. Widening and narrowing shuffles sit in the operand stage.
     - ``top:kernel_a``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-15
     - At SEW 32, LMUL 1, ``vl`` 16, a ``vle32ff.v`` trims ``vl`` to 5 and commits. The committed ``vl`` stays 16 because only ``vsetvl`` and CSR tags updated it, so a later fault flushes decode back to ``vl`` 16. The committed ``vstart`` had the same gap.
     - data corruption
     - A committing fault-only-first load updates the committed ``vl``. Exception and interrupted responses set the committed ``vstart``, and every other commit clears it, except a CSR write to ``vstart``.
     - ``unit:ctrl`` (fault-only-first then fault); ``top:rev1``; ``model/bv_commit_pipe.m``
   * - DR-16
     - Three ``vse32.v`` are sent, an interrupt stops the first and flushes the others, and all three are sent again. The core's sent count becomes 16 while the unit completes 13, so the next scalar load waits for a count that never comes.
     - hang
     - On every exception or abort the core rolls its sent counts back to the instructions that received a committed response, and a trapped instruction is counted once, when its resumed copy completes. The interface specification states this.
     - ``top:rev2``; ``model/bv_protocol.m``
   * - DR-17
     - ``vdiv.vv``, ``sw t0,(a0)``, ``vle32.v v8,(a0)``: the store count carried by the load omitted the uncommitted ``sw``, so the load read memory before the store drained and received stale data.
     - data corruption
     - The carried count covers every scalar store earlier in program order, committed or not. The core rolls back the uncommitted ones on a trap.
     - ``top:rev3``; ``model/bv_protocol.m``
   * - DR-18
     - The budget charged one cycle per EG. A load and fifteen dependent ``vfmacc.vf v16,fa0,v8`` at ``vl`` 8 all commit, and draining them takes about 30 + 15 x 6 = 120 cycles after an abort.
     - requirement missed (96-cycle bound)
     - Each tag is charged its unit's full read-to-write latency plus its EGs, and each reduction its whole tree latency. A tag stays uncommitted and abortable while the total exceeds the budget.
     - ``unit:ctrl`` (budget); ``top:rev4``
   * - DR-19
     - An abort while every tag is committed, with a ``csrr vxsat`` waiting in decode and a ``vfmacc.vf`` queued behind it. Nothing triggered a flush, so the two ran inside the handler and again on return.
     - data corruption
     - ``abort_req_i`` always flushes decode and the queue before ``quiesced_o`` rises, and the core re-sends every instruction without a response.
     - ``unit:ctrl`` (abort with no uncommitted tag); ``top:rev5``; ``model/bv_protocol.m``

Review of chained-read forwarding
---------------------------------

Forwarding of full ALU and multiplier writes to chained reads, and the ALU's use of a bank's write
buffer ahead of the variable writers, were reviewed against the register file, chaining and
pipeline sections of the architecture specification and against the interface specification,
without the RTL. Each case below was turned into a top-level test with expected values from the
reference model. None of them broke the design, so no fix was needed, and the severity column gives
the damage the case would have done. The testbench sees only the top's ports, so these tests show
that the results are right under the stated traffic, not that a given read was forwarded or that a
given write took the buffer. The cover point for a forwarded read is not written yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-20
     - An interrupt in the announce cycle of a forwarded write. Chains of ``vmul.vv v8,v0,v16``, ``vadd.vv v16,v16,v8`` and ``vxor.vv v24,v16,v8`` at LMUL 8 (SEW 32 at VLMAX, SEW 64 at VLMAX minus 3) exceed the commit budget, so later producers are uncommitted when the abort arrives 0 to 26 cycles after issue. A reader that took a withdrawn write from the bus, or a resumed run that skipped or repeated an EG, would leave wrong registers.
     - data corruption
     - None needed. 48 aborts, 45 interrupted responses, all resumed runs equal the unbroken run, and ``quiesced_o`` came within 70 cycles at worst.
     - ``top:karev_abort``
   * - DR-21
     - A page fault on an older ``vlse32.v v4`` at element 2 to 7 while the younger ``vmul.vv v8,v0,v4``, ``vadd.vv v16,v16,v8``, ``vsub.vv v20,v16,v8`` and ``vse32.v v20`` chain behind it. The flushed producers must leave no forwarded data behind.
     - data corruption
     - None needed. Six exceptions were taken and resumed, and the final registers and memory match.
     - ``top:karev_fault``
   * - DR-22
     - Partial writes with a chained ALU and multiplier reader, which must read the old bytes through the bank: masked with mask undisturbed, tail undisturbed at ``vl`` 37, prestart with ``vstart`` 5 and 11, ``vnsrl.wi``, ``vnclip.wv`` and ``vnclipu.wx``, compares read as data and as a mask, ``vwmul.vv``, ``vwadd.vv``, ``vwadd.wv``, ``vzext.vf2``, ``vsext.vf4``, ``vsext.vf8``, and a ``vwmul.vv`` at ``vl`` 19 read after a change to SEW 64.
     - data corruption
     - None needed. Every saved reader result matches and no assertion fired, ``a_fwd_full`` included.
     - ``top:karev_partial``
   * - DR-23
     - ALU, multiplier, FPU and LSU writes on one bank pair (``v5``, ``v10``, ``v15``, ``v17``, ``v20``, ``v27`` and ``v30`` all place their EGs in banks 0 and 1 at LMUL 1) in the same cycles, with a multiplier and an ALU write to ``v17`` in program order, a load overwriting an ALU result, and random interrupts at a 30-cycle memory latency.
     - data corruption, requirement missed (96-cycle bound)
     - None needed. All results match, and ``quiesced_o`` came within 23 cycles over 7 aborts.
     - ``top:karev_bank``
   * - DR-24
     - ``v0`` written in full by the ALU (``vxor.vv v0``, ``vadd.vv v0``) while the multiplier writes the same banks, followed by a masked ``vadd``, a masked ``vmul.vv v27,v20,v0`` and ``vmerge.vxm`` at every SEW, with all four policy settings and random interrupts. A reader that used the mask shadow before the buffered write reached it would use the old mask.
     - data corruption
     - None needed. All results match.
     - ``top:karev_v0``
   * - DR-25
     - ``vmul.vv v17`` and then ``vadd.vv v17,v3,v4`` at LMUL 1, with 0 to 3 ALU instructions and an optional multiplier write of ``v15`` in front to shift them, so both write the same EGs in the same or adjacent cycles. The multiplier (``vmul.vv v27,v17,v6``), the FPU (``vfsgnj.vv v10,v17,v17``) and a store read ``v17`` at once, and a younger multiplier and ALU pair rewrites it. A reader forwarded the older unit's bus, or the bank keeping the multiplier's value, would be wrong.
     - data corruption
     - None needed. All results and stored data match.
     - ``top:karev_waw``
   * - DR-26
     - A load of ``v17`` lands while 24 multiplier and ALU instructions write ``v5``, ``v10``, ``v15``, ``v20``, ``v27`` and ``v30`` (the same banks), then a younger ``vadd.vv v17,v17,v3`` and a store read the loaded data. The ALU takes the buffer ahead of the older load write, so a reader that counted the load's announce as a write before its grant would read stale data. Random interrupts ran too, but only one landed in this run.
     - data corruption, requirement missed (96-cycle bound)
     - None needed. All results match, and the one abort quiesced in 12 cycles. The bound under this traffic is shown by a single abort only.
     - ``top:karev_starve``
   * - DR-27
     - A load of ``v17`` while 4 to 18 multiplier writes of ``v10`` and ``v15`` hold its banks, then a younger ``vadd.vv v17,v3,v4`` or ``vmul.vv v17,v3,v4`` that does not read ``v17``, read by ``vmul.vv v27,v17,v17`` and a store. If the younger write reached the bank before the buffered load write, ``v17`` would end with the loaded data.
     - data corruption
     - None needed. All results and stored data match.
     - ``top:karev_load_waw``

Review of the mask and permute contexts
---------------------------------------

The second, write-only scoreboard question of the mask and permute units and their eight
instruction contexts were reviewed against the scoreboard, chaining, commit and permute sections of
the architecture specification and against the interface specification, without the RTL. Each case
below was turned into a top-level test with expected values from the reference model, and the tests
with interrupts also compare the resumed run with an unbroken one. The testbench sees only the
top's ports, so it cannot tell how many contexts were taken in a given cycle or which question a
write used. The tests show only that results, responses and the interrupt bound are right under the
stated traffic. Where a row gives a figure, it is the worst over the aborts of that test with its
CI seed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-28
     - RAW across two contexts. Each of the eight mask logic instructions writes ``v5`` and is read by the next mask instruction (``vmor.mm v17,v5,v20``) after 0 to 3 independent one-EG mask instructions, so that at one of the spacings the older context's write question and the younger one's read question name EG 10 in the same cycle. The results go on through ``vmsbf``, ``vcpop``, ``vfirst``, three dependent one-EG slides and an ALU add, then an LMUL 8 ``viota`` read by an LMUL 8 slide, integer reductions over the slide, and ``vwredsum`` and ``vwredsumu`` behind a slide of their source group. A reader that ran ahead of the older context's write would see the old data.
     - data corruption
     - None needed. All saved registers and scalar results match.
     - ``top:qrev_raw``
   * - DR-29
     - WAR where the older instruction still reads. An LMUL 4 ``vrgather.vv`` or ``vrgatherei16.vv`` reads ``v8`` and ``v24`` while a younger slide rewrites ``v8``, ``vmxor.mm`` rewrites ``v24`` and an ALU add rewrites ``v26``. The same with an LMUL 8 reduction against a younger ``viota`` and slide, ``vcompress`` against a younger writer of its mask ``v5``, and LMUL 8 ``vfsgnjx``, ``vdivu`` and a store against younger slide and mask writes.
     - data corruption
     - None needed. All saved registers and stored data match.
     - ``top:qrev_war``
   * - DR-30
     - WAR against a read that is late. A store of ``v5`` waits a full memory round trip for an older load of overlapping bytes, and a younger ``vid.v``, ``vmv.s.x``, ``vmand.mm`` or ``vslide1up`` writes ``v5``. A slide, ``vrgather``, ``vcompress`` or ``vredsum`` reads ``v5`` behind twelve older ALU and multiplier instructions that read the same bank, and a younger ``vid.v`` or ``vmv.s.x`` rewrites it. A load of ``v7`` is followed by a younger ``vid.v`` or slide into ``v7`` (WAW), and a load of ``v9`` by mask and slide readers (RAW).
     - data corruption
     - None needed. The stored bytes hold the old ``v5`` and every register matches.
     - ``top:qrev_late``
   * - DR-31
     - WAW between two contexts of one unit and between the units. Three mask instructions write ``v5`` back to back, three slides write ``v16`` followed by an ALU add, a slide and a mask write of ``v16``, an LMUL 2 ``viota`` is overlapped by a slide into ``v17`` and a ``vmsbf`` into ``v16``, and an LMUL 8 ``vid.v`` and slide are overlapped by single-register mask, slide and reduction writes inside the group. A ``vwredsum`` writes ``v17`` inside a ``vid.v`` group.
     - data corruption
     - None needed. All saved registers match.
     - ``top:qrev_waw``
   * - DR-32
     - Full contexts and the ninth instruction. Twelve one-EG mask and slide instructions, half of them ``vcpop`` and ``vfirst`` that write no register, queue behind an uncommitted LMUL 8 ``vdivu``, an LMUL 8 ``vrgather.vv`` or a ``vlse32.v`` that page-faults at element 4, 7 or 10. They can read but not write, so the contexts and the write queue fill and the later instructions wait at the unit. Three rounds run through, three take the fault, which kills the queued tags, and in six an abort comes 12 to 280 cycles after the last issue.
     - data corruption, hang, duplicated response
     - None needed. All results and scalar values match, every response came once, 4 of the aborts got an interrupted response, and ``quiesced_o`` came within 26 cycles.
     - ``top:qrev_full``
   * - DR-33
     - The 96-cycle bound with eight long permute instructions queued. Eight ``vrgather.vv`` at SEW 8 and LMUL 8 (up to 16 source EGs per destination EG), eight ``vrgatherei16.vv`` at SEW 8 and LMUL 4, or eight ``vrgather.vv`` at SEW 64 and LMUL 8 are interrupted 3 to 900 cycles after the last issue. In a second test two LMUL 4 gathers follow a load and two ``vfmacc.vf`` whose charges fit the budget, so those commit and drain while a gather is the oldest uncommitted tag, and the abort comes 5 to 59 cycles after issue.
     - requirement missed (96-cycle bound), data corruption
     - None needed. The resumed runs equal the unbroken runs, and ``quiesced_o`` came within 67 cycles over 9 aborts (8 interrupted responses), and within 65 cycles over 10 aborts (8 interrupted responses) in the second test.
     - ``top:qrev_intr``; ``top:qrev_intr_mix``
   * - DR-34
     - ``vl`` 0 and ``vstart`` at or past ``vl`` inside a stream. A slide, ``vcompress``, ``vredsum``, ``vwredsum``, ``viota``, ``vrgather``, mask logic, ``vcpop``, ``vfirst`` and ``vid.v`` run at ``vl`` 0 between a producer and a reader of their destinations, then slides, ``vrgather``, mask logic and ``vid.v`` run with ``vstart`` at ``vl`` and past it, and a slide with ``vstart`` 5. A ``vcompress`` with ``vstart`` 3 must raise illegal instruction. A zero-step instruction that never left its context would hang the unit, and one that wrote would change its destination.
     - hang, data corruption
     - None needed. Nothing was written, ``vcpop`` gave 0 and ``vfirst`` -1, and the ``vcompress`` trapped with cause 2.
     - ``top:qrev_empty``
   * - DR-35
     - ``vsetvli`` changes SEW, LMUL and ``vl`` between each pair of chained instructions: a slide at SEW 8 read by a slide at SEW 32, a ``vid.v`` and ALU ``vrsub`` at SEW 16 feeding ``vrgather.vv``, an LMUL 8 ``vredsum`` at SEW 64, an ALU compare at SEW 8 and ``vl`` 37 read by mask logic, ``vcompress`` at SEW 64, ``viota`` at SEW 16 and a scalar move and reduction at SEW 32.
     - data corruption
     - None needed. All saved registers and scalar results match.
     - ``top:qrev_vset``
   * - DR-36
     - A mask or permute write that must wait for its bank. A load of ``v3`` is read by ``vmand.mm``, a slide, ``viota`` or ``vslide1up`` into ``v17``, while 24 multiplier and ALU instructions write ``v5``, ``v10``, ``v15``, ``v20``, ``v27`` and ``v30`` (the banks of ``v17``), and the multiplier, the ALU, the mask unit, the permute unit and a store read ``v17`` at once, with random interrupts. A reader that counted the write as done before its grant would read stale data.
     - data corruption
     - None needed. All results and stored data match, and ``quiesced_o`` came within 30 cycles over 8 random aborts (7 interrupted responses).
     - ``top:qrev_starve``
   * - DR-37
     - Commit budget. Mask and permute tags are charged 3 cycles plus their EGs, so sixteen dependent one-EG instructions (64 cycles) can all be committed at once. By the timing of the chaining section a dependent mask or permute hop takes about 4 to 5 cycles (grant one cycle after the producer's announce, operands two cycles after the grant, then the write queue), and a slide adds its priming step. Chains of sixteen mask instructions whose three operands share bank 0, and of alternating mask and slide instructions, are interrupted 0 to 15 cycles after the last issue.
     - requirement missed (96-cycle bound)
     - None needed. ``quiesced_o`` came within 31 cycles over 16 aborts (3 interrupted responses, the others found every tag committed) with the CI seed and with seeds 2 to 6, so the charge was not seen to fall short.
     - ``top:qrev_budget``
   * - DR-38
     - Reset in mid-stream. The unit is reset 10, 55 and 100 cycles into a stream of an LMUL 8 ``vdivu``, six mask logic instructions each followed by ``vcpop``, six slides, an LMUL 8 ``vrgather`` and a ``viota`` (7, 14 and 14 instructions in flight), with the TLB and AXI models reset too, and the same stream then runs from the first cycle after reset. A context that survived the reset would answer or write for a dropped instruction.
     - data corruption, spurious response
     - None needed. No response came for a dropped instruction, and the final run matches.
     - ``top:qrev_reset``
   * - DR-39
     - Mask, permute, ALU, multiplier, FPU and memory instructions at random on ``v5``, ``v10``, ``v15``, ``v17``, ``v20``, ``v27``, ``v30`` (EG 0 of each in bank 0), ``v1`` to ``v3`` as masks and ``v0``, with random SEW and ``vl``, policies and interrupts.
     - data corruption
     - None needed with the CI seed (8 aborts, worst 22 cycles). Seed 6 hung on the design before the LSU's pre-translation queue was split out, and was traced to DR-51 (DR-40). On the current design seeds 1 to 110 pass, and the worst abort over them took 70 cycles.
     - ``top:qrev_units``
   * - DR-40
     - An abort while a masked ``vcpop.m`` and a ``vfirst.m`` of a mask just written by the ALU (``vmsltu.vx v3``) wait in the mask unit behind an uncommitted ``vmul.vv``, with slides and a ``vmv.x.s`` in the permute unit, at SEW 16 and ``vl`` 24 (``top:qrev_units`` with seed 6, program items 71 to 85). The interrupted ``vmul.vv`` and everything after it are sent again, items 77 to 80 commit, and the re-sent ``vcpop.m`` gets no commit response for 20,000 cycles, so the unit hangs. Traced on that design, the cause is DR-51 and not the mask unit. The abort stops ``vmul.vv v20,v20,v5`` (item 77, tag 15) in the back end of the multiply and divide sequencer (interrupted report in cycle 478), which records tag 15 for dropping. The re-sent ``vmul.vv`` gets tag 15 again and commits in cycle 499, and the back end drops both of its steps in cycles 501 and 502, so ``v20`` is never written. The committed ``vsub.vv v15,v27,v20`` (item 78) waits in the ALU for EG 40 of ``v20``, the ``vmsltu.vx v3,v20`` behind it (item 79) never issues, and the ``vcpop.m`` (item 81, tag 3) waits for ``v3``. A ``vcpop.m`` commits only with its value, so it never gets a response.
     - hang
     - DR-51's fix, in the sequencer shared by the ALU, the multiplier and divider and the FPU. The drop record of a stopped tag is cleared once the front and the operand buffer hold no step, so the re-sent instruction is not dropped.
     - ``top:qrev_units_seed6``, which hangs on that design as above; ``top:intr_latency`` and its seed rows (DR-51)
   * - DR-41
     - Slides and mask logic whose window or old destination comes late. ``vslidedown`` and ``vslide1down`` in place at LMUL 2 with ``vl`` 8, 9, 16 and 17 (one or two EGs), slides whose LMUL 2 source is written by an ALU add behind an LMUL 2 ``vdivu``, so its upper EG arrives last, and mask logic with ``vl`` 37 to 51 and ``vstart`` 4 to 10 (bytes cut at both ends) whose old destination a ``vdivu`` writes just before. A slide that skipped a read of its upper EG, or mask logic that did not wait for its old destination, would merge stale bits.
     - data corruption
     - None needed. All saved registers match. This runs on the current read pattern. The narrower reads of slides and mask logic that are planned for the permute unit are not on this design yet, so this test says nothing about them until they land.
     - ``top:qrev_readpat``

Review of the later mask, permute and timing changes
----------------------------------------------------

Two sets of changes were reviewed here against the architecture and interface specifications,
without the RTL. The first set is the two pending slots with a registered dispatch ready in front
of the mask and permute contexts, the one-step read of a slide window (the lower EG through the
old-vd slot) and the skipped old-destination read of byte-aligned mask logic steps. The second set
removes same-cycle paths for timing: a masked read of ``v0`` no longer sees a write in its announce
cycle, the scoreboard answers with other units' read progress of the previous cycle, and commit's
abort comes from a register. Each case became a top-level test with expected values from the
reference model, and the tests with interrupts also compare the resumed run with an unbroken one.
As before, the testbench sees only the top's ports, so it cannot tell which pending slot held an
instruction, which slot read a window EG or in which cycle a check was answered. A figure in a row
is the worst over the aborts of that test with its CI seed.

The rows were first run on the design from before the shared dispatch intake, the restructured
permute datapaths and the second set, with a first version of each test. Of the second set only
the late ``v0`` read was then built into the RTL. The scoreboard's read progress of the previous
cycle and the registered abort were written, but with them ``top:intr_latency`` hung, so they were
not taken in (see the known issues). Rows DR-47 and DR-48 therefore test the current design, and
their cases stay ready for that change. The figures below come from ``make test`` on the merged
design (late ``v0`` read, registered cross-lane bank requests, shared intake and restructured
permute datapaths) with the final version of every test, in which all seven ``top:trev_*`` tests
pass.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-42
     - Abort while the oldest uncommitted mask or permute instruction sits in a context before its first step, in the first or second pending slot, or still in the instruction queue. An LMUL 8 ``vle32.v v8`` and a dependent LMUL 8 or LMUL 4 ``vadd`` or ``vfsgnjx`` leave room in the 72-cycle budget for 0 to 3 one-EG instructions. Then 1 to 3 mask logic instructions or slides read the load, followed by an in-place ``vmxor.mm v5,v5,v9`` (with ``vstart`` 8 to 24 in half of the rounds), a masked ``vcpop.m``, a ``vslidedown`` or a ``vmv.x.s``, and the abort comes 0 to 12 cycles after the last issue. A pending instruction that missed the abort and still wrote, an in-place result applied twice, or a re-sent ``vcpop.m`` without a response (DR-40) would show.
     - data corruption, hang
     - None needed. All saved registers and scalar results match, and the resumed runs equal the unbroken run. 36 aborts gave 21 interrupted responses, and ``quiesced_o`` came within 70 cycles.
     - ``top:trev_pend``
   * - DR-43
     - A one-step slide window whose two EGs come from different producers. At SEW 32 and LMUL 2 the source group is ``v8`` and ``v9``, one of them loaded (late) and the other written by the ALU, so a window such as ``v8`` EG 1 and ``v9`` EG 0 has its lower or its upper EG late. The slides are ``vslidedown`` with offsets 1 to 15 (also masked and in place), ``vslide1down``, ``vslide1up`` and ``vslideup`` and ``vslidedown`` with ``vstart`` in either EG, at ``vl`` 1 to 16. In three rounds of four a younger ALU, multiplier, FPU, mask or permute instruction then writes the register that was ready. A window EG read through the old-vd slot without its RAW check, or released for a younger writer before it was read, would merge stale or new data.
     - data corruption
     - None needed. All saved registers match over 56 rounds.
     - ``top:trev_window``
   * - DR-44
     - Byte-aligned mask logic that skips the old destination read, against older writers and readers of that destination that are late. At SEW 8 and LMUL 8 with ``vl`` 40, 64, 256, 296, 512 and 37 and ``vstart`` 0, 8 to 32 or 3 to 6, each of the eight mask logic instructions writes ``v5`` after a load of ``v5``, an ALU add, a slide or a ``vmsbf`` into ``v5`` that waits for a load (WAW), or after an ALU add and a store that read ``v5`` and wait for a load (WAR). A masked ``vmsif`` or ``vmsof`` then keeps the inactive bits of an old destination that an ALU add writes late. A write ordered only by the skipped read would leave the older data in the written bytes, or give the older reader the new bits.
     - data corruption
     - None needed. All saved registers and stored bytes match over 36 rounds.
     - ``top:trev_mlogic``
   * - DR-45
     - A masked instruction right after a producer of ``v0`` in each unit. The producers are an ALU compare and ``vxor``, a ``vmul``, a ``vfsgnjx``, a ``vle8`` and a ``vlm``, a ``vmxor.mm``, a ``vslidedown``, a ``vmsbf`` and a ``vdivu``, each writing all of ``v0``. The readers are a masked ``vadd``, ``vmerge``, ``vadc``, ``vmacc``, FP sign injection, unit-stride load and store, ``vslidedown``, ``vslideup``, a compare into ``v0`` under ``v0``, ``vredsum``, ``vcpop.m``, ``viota``, ``vmsbf`` and ``vid``, at every SEW, LMUL 1 and 2, random ``vl`` and policies and a nonzero ``vstart`` in every other round. In a third of the rounds multiplier and ALU writes hold the banks of ``v0``. A reader that took the mask before the write reached the shadow would use the old mask.
     - data corruption
     - None needed. With producer inputs that change every round, so that a stale ``v0`` always differs, all results match on the design with the late ``v0`` read.
     - ``top:trev_v0``
   * - DR-46
     - Aborts over masked chained readers of a fresh ``v0``. An LMUL 4 load is read by an in-place masked ``vadd``, ``vmacc`` and ``vfsgnjx``, a masked ``vslideup`` and a masked store at SEW 32 and 64, right behind each of the ten ``v0`` producers of DR-45, with ``vstart`` 1 to 5 in a third of the rounds. The chain passes the commit budget, and the abort comes 0 to 19 cycles after the last issue, so the resumed readers start again at their ``vstart`` with ``v0`` already written. An in-place EG written past the reported ``vstart`` would be applied twice.
     - data corruption, requirement missed (96-cycle bound)
     - None needed. 40 aborts gave 36 interrupted responses, all resumed runs equal the unbroken run, and ``quiesced_o`` came within 68 cycles.
     - ``top:trev_v0_abort``
   * - DR-47
     - WAR against read progress seen a cycle late. An older reader in the ALU, the multiplier, the FPU, the mask unit, the permute unit or a store has not read ``v8`` yet, because an older instruction of its own unit waits for a load (or the store waits for an overlapping load), or because it reads the late register in the same EG. A younger writer of ``v8`` in each other unit is issued right after it. Zero to four ``vsetvli`` in front move the reader's tag round the window, every seventh load takes a page fault so the pair is flushed and sent again on fresh tags, and every third reader has ``vstart`` 8 to 15. Six LMUL 8 readers are also chased EG by EG by a younger writer of their source group. A writer that passed a reader whose pointer it saw from the tag's previous owner would change what the reader read.
     - data corruption
     - None needed on the current design, whose scoreboard still answers with this cycle's read progress (the change did not land). All saved registers and stored bytes match, and 7 faults were taken.
     - ``top:trev_war``
   * - DR-48
     - Aborts in every cycle of a chain that outgrows the commit budget. An LMUL 4 ``vle32.v``, ``vfmul.vf`` and in-place ``vfmacc.vf``, ``vadd``, ``vmacc``, ``vfsgnjx``, ``vmxor.mm`` and a ``vslideup`` and a store behind them, with the abort 0 to 47 cycles after the last issue, so it meets chained read grants, commits that the released charge of the load allows, and write announces. Then a ``vlse32.v`` that page-faults at element 2 to 7 with in-place readers behind it, with the abort 0 to 30 cycles after issue, so it also meets the fault report. With a registered abort a unit learns of it a cycle later, so an EG issued in that cycle must count in ``vstart``, and an instruction that commits in that cycle must not be stopped.
     - data corruption, duplicated response, requirement missed (96-cycle bound)
     - None needed on the current design, whose abort is still combinational (the change did not land). 80 aborts gave 58 interrupted responses and every one of the 16 faults was taken, the resumed runs equal the unbroken run, and ``quiesced_o`` came within 66 cycles.
     - ``top:trev_abort``
   * - DR-49
     - Budgets under the second set. The registered abort adds one cycle between ``abort_req_i`` and the stop of the oldest uncommitted instruction, which leaves 23 of the 24 cycles that the 72-cycle budget keeps for it. The late ``v0`` read adds one cycle to every hop whose consumer is masked by a ``v0`` written just before, and two for a masked LSU access, which the charges of ALU 2, multiplier 4 and mask or permute 3 do not include. By the hop timing of the architecture document a chain of sixteen masked compares through ``v0`` at one EG each would drain in about 64 cycles, within the 96-cycle bound, but that is reasoning and not a run. Kernel A and Kernel B use no mask and no abort, and their only WAR (a later ``vle32`` of ``v8`` against the ``vfmacc`` that reads it) is resolved about 30 cycles early by the memory latency, so the read progress of the previous cycle costs them nothing.
     - requirement missed (96-cycle bound, Kernel A and B targets)
     - None needed for the late ``v0`` read, the only part of the second set in the RTL. On it ``top:kernel_a`` measures 11 cycles (limit 12), ``top:kernel_b`` 0.906 FMA EGs per cycle (target 0.9), and the chain of masked compares in ``top:trev_abort`` drains within 66 cycles. The registered abort and its budget were not run, because that change did not land.
     - ``top:kernel_a``; ``top:kernel_b``; ``top:trev_abort``

Faults found by tests
---------------------

A fault that a test finds after the reviews gets a row here with the same columns, and the test
that found it stays in CI.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-50
     - An indexed load with a page per element, whose first element in an EG crosses into the next page, and the translation of that second page faults. This is the element at ``vstart`` of a resumed load, the first active element of a masked load, or the first element of a later EG. The read of the first piece returns into the load path's collect buffer as an open element. The buffer dropped open bytes only together with complete elements, so with no complete element waiting the open bytes stayed, and the load never finished although no read was outstanding.
     - hang
     - The load path drops the open element once no read of the load is left, whether or not complete elements wait for the drain, and an assertion checks it.
     - ``top:mem_idx_resume`` with seeds 14, 17, 19, 20, 47 and 56 (CI rows ``top:mem_idx_resume_seedN``); ``unit:lsu`` (indexed accesses with 16-bit offsets over every page of the region)
   * - DR-61
     - A ``vlseg3e16.v`` of 64 segments at SEW 16 and LMUL 2, whose three fields lie in three register groups. The element load path presented the question of each drain write in the cycle it needed the answer, and the LSU's question register answers a question a cycle after it is first presented and keeps only its last ok answer. Every field is in another EG than the field before it, so each field waited a cycle for its answer, the drain wrote a field every second cycle and the reads backed up behind it. A scratch copy of ``unit:lsu`` that printed the drain each cycle showed the question presented in one cycle, answered and written in the next, and the next field presented in the cycle after: eight such loads sent 1,536 reads in 3,082 cycles, and ``top:mem_rate_seg`` saw 0.54 reads per cycle.
     - requirement missed (one element field per cycle)
     - The load path forms the question of the next cycle's drain write on a querier of its own in ``bv_lsu_query``, as the writeback engine does, and keeps an ok answer while it waits for the write port. Assertions check that an answer always belongs to the write in the drain and that an unanswered write always asks.
     - ``top:mem_rate_seg`` (192 reads on 192 cycles on the fixed design); ``unit:lsu`` (the segment load stream, 1,536 reads in 1,567 cycles)
   * - DR-62
     - Two ``vlse32.v``, ``vluxei32.v`` or ``vlseg2e32.v`` in a row at an 8-cycle memory latency. The address generator took the second load only once the first had sent its last read and had its translations answered, reported issued and the queue's pointers had moved on, and then needed a walk step, for an indexed load an index read, and a translation before the first read. The AR port idled 10, 15 and 10 cycles between the two. Two element-path stores in a row waited for the older to finish and commit before the younger's probe pass began, so the AW port idled 83 and 89 cycles, against the 72 and 74 of the probe pass, two translations and two cycles of hand-over.
     - requirement missed (at most two idle AR cycles between element-path loads)
     - A second address generator walks and translates the entry behind a load that sends its reads, or runs the probe pass of the entry behind a store that writes, when that is an element-path access of the same kind. The load takes over the load path in the cycle the older load's last piece has left, and the store starts its access pass when the store sequencer starts it. Translation requests carry the entry of their generator.
     - ``top:mem_elem_gap`` (on the fixed design 1 idle AR cycle between the loads at an 8-cycle memory, and 11, 14 and 11 idle AW cycles between the stores); ``unit:lsu`` (load and store streams, and accesses begun ahead in its random programs)
   * - DR-108
     - ``csrw vstart`` with 511, then at ``vsetvli e64, m1`` a ``vadd.vv v31, v12, v12``, whose ``vstart`` lies past ``vl``. The scoreboard started each pointer at the EG of ``vstart`` by adding 127 EGs to the start of the range on a 7-bit pointer, so the destination pointer of ``v31`` (EGs 62 and 63) wrapped to EG 61 and the source pointer of ``v12`` (EGs 24 and 25) to EG 23. Until the ``vadd`` finished, readers and writers of EG 61 and writers of EG 23 waited, and ``a_wr_ptr_range`` stopped the simulation. With ``v1`` as destination the pointer wraps to EG 1, and masked instructions wait as well.
     - false hazards, simulation stop
     - The offset of ``vstart`` is compared with the length of the range before the add, so a pointer starts at most at the end of its range.
     - ``unit:sb`` (the case above with a reader of EG 61, a masked reader and writers of EGs 23 and 62 behind it, which fails on the former rule, and random ``vstart`` up to 511)

Faults found on the registered unit boundaries
----------------------------------------------

These faults were found while the rule of the architecture document on timing at the unit
boundaries was built into the scoreboard, the register file and the sequencers, together with
commit's registered abort, flush, write permission and head tag. ``top:intr_latency`` was run with
seeds 1 to 30 on a scratch copy of that design with printouts of the multiplier and divider
sequencer and of commit's abort each cycle. Seeds 2, 10 and 20 hung, seed 6 stopped on an
assertion of the operand buffer and seed 11 on the forwarding assertion of the register file.
The printouts were traced cycle by cycle to the first two faults below. Seed 11 stopped with no
abort or kill in that cycle, and the printouts do not cover the ALU, so its cause was not traced.
The third fault was found by reasoning about it. No reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-51
     - An abort stops the oldest uncommitted ``vrem.vv`` (tag 2 in seed 2) in the back end of the multiply and divide sequencer, which reports it interrupted and drops the steps of that tag still queued. The drop record was cleared only when a step of another tag reached the head. The interrupted response rewinds the window, so the ``vrem.vv`` that the core sends again after the trap gets tag 2 again, and every one of its steps was dropped. It never answered, and the younger instructions waiting on its result hung (no progress from cycle 21,733 in seed 2, and the same dropped steps in seeds 10 and 20).
     - hang
     - The back end clears the drop record once the front and the operand buffer hold no step, and the front drops the steps of a tag that the back end has stopped instead of waiting for the abort to name it. Before, a front that held such a step with its buffer full saw the abort go away when the tag reported, and then asked for the step normally (cycle 224 of seed 4), so only the flush of the reported tag kept it from waiting on a tag without write permission.
     - ``top:intr_latency`` with seeds 1 to 30, all passing on the fixed design, worst abort 71 cycles over 4,109 aborts
   * - DR-52
     - An abort kills the younger instructions while the front of the multiply and divide sequencer holds a killed step and its three-entry operand buffer is full of steps of the divide being stopped. The front abandons its step and clears the operand-present bits of the buffer's tail entry. With the buffer full the tail is the head, so the divide's queued step lost its operands and could never issue (seed 6, caught by the assertion that the head of the next cycle is ready when it was announced ready).
     - hang
     - The front abandons a step only when it has reads granted, which needs buffer room, so the tail entry is free. An assertion checks that an abandoned tail entry is never a queued step.
     - ``top:intr_latency`` with seeds 1 to 30, all passing on the fixed design
   * - DR-53
     - The one-stage ALU reserves its write slot and announces the write a cycle before it issues. An abort that becomes visible in that cycle converted the step into a stop without a write, and a step of an instruction stopped in the cycle before was dropped, so the scoreboard and a forwarded reader saw a write that never came. The readers are younger and flushed, but a forwarded read took a bus without data.
     - minor
     - A step whose write is announced always issues with it, so the stop takes the next boundary and the step's EG counts below the reported ``vstart``. A step that will be dropped, or where a visible abort may stop the instruction, reserves no slot.
     - ``top:intr_latency`` with seeds 1 to 30, ``top:karev_abort`` and ``top:trev_abort``, all passing on the fixed design

Hangs traced on earlier designs
-------------------------------

Hangs that were seen on earlier commits and never traced were traced later on a copy of the
commit that hung, with printouts of the commit window, dispatch, every unit's scoreboard
questions, reports and writes, and the multiply and divide sequencer's front and back end in
each cycle. DR-88 was traced instead on a waveform of cycles 45,900 to 47,000, from a build of
that commit with tracing compiled in. No reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-68
     - ``top:intr_latency`` with seeds 9, 15, 19, 25, 26 and 29 on the design with the LSU's question register and store stream change but without the sequencer fixes. In each seed an abort stops the oldest uncommitted ``vdiv.vv v16,v8,v24`` (tag 8 in seed 9, tag 4 in seed 15) in the back end of the multiply and divide sequencer, which reports it interrupted and records its tag for dropping. No step of another tag reaches the back end's head afterwards, so the record stays. The core sends the divide again, it gets the same tag, and the back end drops every one of its 16 steps (cycles 33,831 to 33,846 in seed 15), so it never reports. In seed 9 a second abort then names it while the LSU holds no entry, and in the other seeds the full window waits behind it. This is DR-51. The LSU only waits for write permission behind the divide. On that design the LSU's read-error answer port was not yet connected, so with assertions on seeds 9, 15, 25, 26 and 29 stop earlier on ``a_answer_awaited`` of ``bv_lsu_ldwb``, and the hangs were reproduced with assertions off.
     - hang
     - DR-51's fix. The back end now forgets the stopped tag once the front and the operand buffer hold no step, and the front drops the stopped tag's steps at once, so the record is gone a few cycles after the stop. The re-sent divide cannot come sooner, because its interrupted response must reach the core and the core must send it again through the queue and decode.
     - ``top:intr_latency`` with seeds 9 and 15, which hang on that design (no progress from cycles 33,767 and 33,849). On the merged design they are among seeds 1 to 31, which pass in the sweep the known issues give. They were not rerun on the current design and are not CI rows.
   * - DR-69
     - ``top:qrev_units`` with seed 12 on the design before the merged release, which hung with no abort in progress: the committed masked ``vmul.vv v30,v10,v27`` (item 112) never reported completion, and an AXI write sent its AW and no W beat. Traced on that design, the cause is DR-51. An earlier abort stops that ``vmul.vv`` as tag 0 in the back end of the multiply and divide sequencer (interrupted report in cycle 482), which records tag 0 for dropping. The re-sent ``vmul.vv`` gets tag 0 again, commits in cycle 501 and has its one step dropped in cycle 504, so EG 60 of ``v30`` is never written and the tag never finishes. The ``vfsgnjn.vv v5,v30,v5`` behind it (tag 1) waits for that EG in the FPU front, and the ``vse32.v v5`` (item 122, tag 10) sends its AW in cycle 520 and then waits for ``v5`` in its scoreboard question, so no W beat follows.
     - hang
     - DR-51's fix, as for DR-40.
     - ``top:qrev_units_seed12``, which hangs on that design as above
   * - DR-88
     - ``top:intr_latency`` with its CI seed (4) on commit a91d87a, which ended a unit-stride store with the step of its last beat. It hung with no progress from cycle 46,772 (reported at 66,772) and seven memory instructions left in the LSU's queue. Traced on that commit, the cause is DR-51 and not the store change. An abort names the oldest uncommitted ``vdiv.vv v16,v8,v24`` (LMUL 8, SEW 64, tag 15) in cycle 46,730 while its first step is in the iterative divider. The back end of the multiply and divide sequencer stops it, reports it interrupted with ``vstart`` 0 and records tag 15 for dropping. The only step that reaches the back end's head before the divide is sent again is a second step of tag 15, which the front pushed in cycle 46,732 and the flush killed, and a dead step does not clear the record. The re-sent divide gets tag 15 again (dispatched in cycle 46,749), and the back end drops all 16 of its steps in cycles 46,753 to 46,768. Tag 15 never reports and stays at the head of a full window as the only tag with write permission, so the LSU's entries (tags 0 to 14) wait for permission. The store sequencer is idle and every AW has had its B (8,492 of each), so no write is left open.
     - hang
     - DR-51's fix, as for DR-40. The current store path ends a store the same way and also starts the next store in that cycle (architecture, Memory), so the store ending needs no fix of its own.
     - ``top:intr_latency`` with seed 4 on a91d87a, which hangs as above, and on a copy of a91d87a with the fixes of DR-51 and DR-52 ported by hand, which passes. On that copy seeds 1 to 40 end without a hang, but seeds 2, 6 and 18 stop on ``a_ann_with_entry`` of ``bv_lsu``. In seed 6, traced on a91d87a itself, an element-path load announces a register write in cycle 53,172, 15 cycles after a flush killed its entry, with the store sequencer idle. Seed 6 stops the same way on the parent of a91d87a with the same ported fixes, so that fault does not come from the store change, and seeds 2, 6 and 18 pass on the current design. On a copy of the current design with DR-51's fix taken out, ``top:intr_latency`` (seed 4) and ``top:intr_latency_seed31`` hang (no progress from cycles 50,676 and 13,288, not traced), and both pass on the current design.

Faults found on the write ports of the mask and permute units
-------------------------------------------------------------

These faults were found by reasoning while the mask and permute units were changed to request
their write ports a cycle ahead, as the rule on timing at the unit boundaries asks. No reviewer
worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-70
     - A committed ``vcompress.vm v8,v16,v0`` at LMUL 8 behind a chain of mask instructions. Which destination EG a source EG fills, and whether it fills one at all, follows from the popcount of its mask bits, so the result is known only in the cycle it returns from the datapath. The port asked the write question for such a result in that cycle from the datapath's outputs, which is a question that does not leave a register. Asked from the write queue in the next cycle instead, the result requests its port a cycle later still and writes two cycles after a slide result, so a compress hop takes 6 cycles against its charge of 4 plus its EGs, and a committed chain can drain past the budget.
     - requirement missed (96-cycle bound), timing
     - Every write question leaves a register: the write of a step is asked while its operands arrive, and a reduction names its result a cycle ahead. A ``vcompress`` result is asked from the queue, and decode charges ``vcompress`` 6 plus its EGs.
     - ``unit:perm`` (every op, SEW and LMUL with random grants, results and reports checked). No test measures a ``vcompress`` hop. ``top:lrev_compress_intr`` interrupts a committed chain with one (DR-107).
   * - DR-71
     - A stream of one-EG ``vmand.mm`` behind an LMUL 8 ``vle32.v`` whose reads take banks every cycle. The port took the step offered in cycle c only if the held step's last read slot was granted in c, and the read grant depends on the other units' read requests, which follow from their scoreboard answers in c. The grant then reached the mask sequencer's step counter, its contexts and the dispatch intake in the same cycle, past the grant register that the rule allows.
     - timing
     - A second register behind the request register takes the next step whenever it is empty, so the unit's handshake depends on registers only, and the grant chooses only which of the two registers the new step enters.
     - ``unit:mask`` and ``unit:perm`` (rates and latencies unchanged: 25 cycles for a 16-EG ``vid.v`` and a 17-EG slide). The worst paths of both units in the last whole-design ``make synth``, on the RTL before the fix, came in through the read grant. No whole-design run has been made on the fix. ``top:short_stream`` keeps 1.000 EG per cycle on its three streams.

Review of the timing rule at the unit boundaries
------------------------------------------------

The rule in the section Timing at the unit boundaries of the architecture document was reviewed in
the plan before it was written into the RTL, by a reviewer with the requirements and the plan
only, and its four faults are DR-54 to DR-57. A second pass worked cases through the rule as
the architecture document states it, again from the requirements and the specification without the
RTL, and found DR-58 to DR-60. The tests below state the rule at the ports. They were written and
first run on the design before the rule was built into it, and they run in CI on the current one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-54
     - Kernel A with the load's last beat taken through the LROB bypass. If the LSU may ask for its write port only a cycle after the R handshake, its announce and write slip a cycle, and the banks of ``v0``, ``v8`` and ``v16`` at LMUL 4 (0, 1, 2, 3, 1, 0, 3, 2 against 1, 0, 3, 2, 0, 1, 2, 3 and 2, 3, 0, 1, 3, 2, 1, 0 by EG) make the load writes of ``v0`` EGs 4 to 7 meet the multiplier writes of ``v8`` EGs 0 to 3 in the same cycles, which pushes WLAST to 13 cycles.
     - requirement missed (Kernel A)
     - The LSU asks for its write port from the R handshake of a bypassed beat, a path from an input to a grant register. Chained reads of full ALU and multiplier writes take the write bus, and a writer that loses its port parks its data in the bank's write buffer and keeps its announce. Walked with the banks under the rule, the four meetings go to the buffers of banks 1, 0, 3 and 2 in turn, each drained in the next cycle, and the walk stays at 10 cycles.
     - ``top:kernel_a`` (at most 12 cycles). It was not rerun for this review. On the design that follows the rule, where the LSU requests its write slot from the R handshake of a bypassed beat, it measures 9 cycles.
   * - DR-55
     - An uncommitted ``vle32.v v8`` gets SLVERR on EG 3 in the cycle commit commits it. The LSU sees a registered committed flag that is a cycle old and reports a precise fault for a tag that already has its response, so commit either sends a second response or drops the fault and leaves EGs 3 to 7 unwritten.
     - data corruption, hang
     - Only commit classifies a read error, from its own state in the cycle the report arrives: precise while the tag is uncommitted (and then it never commits), imprecise once it is committed. The LSU reports the element with its tag, holds that EG and writes or stops by the answer.
     - ``top:dr16_rd_err`` (SLVERR on each of 16 beats, behind nine kinds of older work, 144 cases). It failed on the design that classified every such error at writeback: in 77 cases the load was still uncommitted 74 to 1,102 cycles after its failing beat and committed with the bus-error interrupt. With the LSU's report four cycles after the R beat it passes: 112 precise load access faults, 28 bus-error interrupts and 4 errors dropped with a flushed copy, every case with exactly one response.
   * - DR-56
     - ``vnclip.wv`` at SEW 32 in the one-stage ALU was estimated at 2.3 to 2.5 ns, over the 2,250 ps a stage gets under the rule.
     - timing
     - None in the plan. The whole-design timing run decides, and if the ALU stage misses, the per-element shift of ``vnclip`` and ``vssra`` moves to the operand stage.
     - ``make synth``: ``bv_alu`` at least +250 ps. Not run for this review. The last whole-design run (known issues, targets not met) has ``bv_alu`` at -2,288 to -2,322 ps, on the cross-unit chain that the rule removes.
   * - DR-57
     - ``vle32.v v1`` (tag 5) faults in cycle e while decode dispatches ``vadd.vv v2,v2,v3`` as tag 6 in the same cycle. A registered kill set taken from commit's window in cycle e does not hold tag 6, so the ``vadd`` writes ``v2``, and the re-sent ``vadd`` later gets tag 6 again.
     - data corruption
     - Flush by age: the flush leaves a register as the oldest tag it kills, every unit kills every tag at or younger than it by age against the head, micro-ops arriving in that cycle included, and dispatch drops what it sent in the cycle before.
     - ``top:dr18_flush`` (24 faults, 12 illegal instructions and 20 aborts against the dispatch of seven in-place instructions and a store). It passes on the current design, whose kill is not registered yet: every flushed instruction left the registers, the stored bytes and the responses unchanged, and ``quiesced_o`` came within 10 cycles.
   * - DR-58
     - A ``vlse32.v`` (tag 4) page-faults at element 13 after its first 13 reads have gone out, and waits for them before it reports. Behind it the uncommitted ``vle32.v v8`` (tag 5) translates and reads, and one of its beats returns SLVERR close to the cycle f in which the flush of tag 5 leaves commit. The LSU formed its report before it saw the flush, so the report reaches commit in f or later, when tag 5 is no longer in the window. Commit answers precise only for a tag that is still uncommitted and imprecise otherwise, so it latches the syndrome of a load that never ran and raises ``bus_err_irq_o``, and since only the first error is latched, a real error after it is lost.
     - spurious interrupt, wrong syndrome
     - Commit answers imprecise only for a committed tag, and drops a report for a tag that is no longer live or that the flush it is sending kills, as the interface specification (AXI4 usage) already states for a flushed load.
     - ``top:dr16_rd_err`` (the 16 cases behind the ``vlse32.v``). The test first charged the re-sent load with the SLVERR beat of its flushed copy when that beat came back up to 11 cycles after the re-send, although the flushed read was sent before the kill and its error is rightly dropped. The re-sent load then commits before its own read of the beat fails, so its bus-error interrupt is correct. The test now ties every SLVERR beat to the read request it answers and ignores beats of reads sent before the issue that got the load's first response, and all 16 cases pass.
   * - DR-59
     - A load of ``v17`` (EG 34, bank 0) lands while the multiplier writes ``v5`` and the ALU writes ``v10`` (EGs 10 and 20, also bank 0) every cycle. In cycle W-3 the multiplier reserves bank 0's port for cycle W. In W-2 the R handshake of the load's beat makes the LSU ask for bank 0 for W, and with the port reserved it is granted the write buffer, so its registered announce leaves in W-1 and counts as written. In the same cycle W-2 the ALU, which registers its announce in the stage before and takes a bank ahead of every variable writer, claims bank 0 for W and also takes the buffer. Under the rule neither claim can see the other in the cycle it is made, so three writes reach a bank that takes two, and the load write is lost after it was counted written (a chained reader takes the old bytes through the write-through) unless the fixed-latency ALU stalls.
     - data corruption
     - A variable-latency writer that asks two cycles ahead is granted only when both the port and the write buffer of its bank are free in its write cycle, as registered when it asks, so a late ALU claim always finds one of them. In Kernel A this delays the load write of ``v0`` EG 4 by one cycle behind the multiplier's write of ``v8`` EG 0, after which no write meets another, and the walk takes 11 cycles instead of 10.
     - ``top:tmrev_bank`` (32 rounds). It passes on the current design, which still arbitrates the two claims in one cycle.
   * - DR-60
     - A committed ``vle32.v v24`` at the head of the window waits for its data at a 30-cycle memory, and 15 ``vsetvli`` behind it commit in decode, so all 16 tags are live and committed. ``abort_req_i`` rises. With no tag uncommitted the flush kills only what dispatch sent in the cycle before, and it names the next tag to be allocated. In a full window that number equals the head's, so every tag counts as at or younger than it by age against the head, and the committed load is killed with the rest: it never writes ``v24`` or reports completion, and ``quiesced_o`` waits for it or rises with ``v24`` stale.
     - hang, data corruption
     - The flush names the oldest killed tag together with its age against the head on one bit more than the tag, so a full window gives age 16 and kills no live tag. Every unit compares ages on that width.
     - ``top:tmrev_full_abort`` (30 aborts over 11 to 16 ``vsetvli`` behind the load). It passes on the current design, whose kill is not by age: no interrupted response, every completion report came, and ``quiesced_o`` came within 41 cycles.

Timing faults of the lane units
-------------------------------

The last whole-design ``make synth`` charged the ALU stage, the FP divide piece and the end of
the chain across units to the units below. These faults were found by reading their worst paths and the
RTL behind them. No reviewer worked them. The figures come from ``make synth SYN_TOP=<unit>``
on the fixed RTL, where every port carries 750 ps of external delay. No whole-design run has
been made on it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-65
     - ``vnclip.wv`` at SEW 32 issued by the ALU sequencer. The operation and SEW left the operand buffer's three-entry head multiplexer, were buffered out to four lanes and were decoded inside the one ALU stage, so the stage ended at +74.3 ps against the +250 ps of DR-56.
     - timing
     - The sequencer also presents the control of the step that will be at the head in the next cycle. Each lane registers that step's decoded controls and its scalar broadcast at SEW, so the stage starts from flops and keeps its one-cycle latency. An assertion checks every issued step against what was decoded.
     - ``unit:alu`` (idle cycles present unrelated steps), ``top:alu``, ``top:fixpt``, ``top:kernel_a`` (12 cycles). ``make synth SYN_TOP=bv_alu_lane``: the worst path (-6.3 ps) starts at an operand port with its 750 ps of external delay, and the paths that start at the lane's own registers have +615.8 ps.
   * - DR-75
     - A multiply announces its write in the cycle commit's kill of its tag arrives. The announce of the multiplier and the FMA was gated by that kill, so the kill went through the sequencer into the scoreboard's answer to every other unit, and from there into the LSU and the register file. It is the only path from the kill through the multiply and divide unit into an answer.
     - timing
     - The announce leaves the stage register as it is. The write that follows a killed announce carries no byte enables, and every reader of it is younger and killed in the same cycle, as for the ALU.
     - ``top:intr_latency``, ``top:dr18_flush``, ``top:tmrev_full_abort``, ``top:karev_abort`` and the other abort rows of ``dv/tests/ci.list``, with every assertion on (``a_fwd_full`` of ``bv_vrf`` checks that no read takes the forward of a write with missing byte enables).
   * - DR-66
     - An abort names a ``vfdiv.vv`` while its sequencer is about to issue an EG. The abort tag decides the issue, and the issue valid, gated again by the kill, started the FP divide units, whose operand and result registers all loaded on the start. The path ended at -612.9 ps in the FP divide piece.
     - timing
     - The operand and result registers load in every idle cycle and hold from the start on, and the start and the kill drive only the control state. A kill still drops an operation presented in its cycle.
     - ``unit:fdiv`` (now also presents operations in the cycle of a kill). ``make synth SYN_TOP=bv_fdiv_lane``: +403.8 ps, and +1,348.2 ps from the issue valid. The top-level abort tests (``top:dr3``, ``top:intr_latency``) have not been run on it yet.
   * - DR-67
     - A ``vadd.vv`` step whose last source is granted in the cycle the LSU's read request wins a bank. The grant picked the next step, and the next question was formed after it, through the step adders and the EG arithmetic of every operand, so another unit's read request reached the ALU's question register through about 800 ps of the ALU's own logic (``bv_alu``, ``bv_mdu`` and ``bv_fpu`` at -1,437 to -1,450 ps at the end of the chain across units).
     - timing
     - The front forms the shapes of the current step, the next step and the first step of the next micro-op from its registers, and the answer and the grants only pick one and mark the operands already granted.
     - Yosys ``equiv_simple`` proves the new front equivalent to the old one (1,142 points). ``make synth SYN_TOP=bv_alu``: +833.2 ps on the question register, from +682.8 ps.

Faults found while building the LSU's requested writes
-------------------------------------------------------

The LSU's register writes were moved to requests a cycle ahead of the announce, and its read
error reports to the cycles after the R beat. These faults were found by reasoning about the new
design before it ran, and each was fixed before the first run. No reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-72
     - The writeback engine hands the last EG of a ``vle32.v v8`` to the write port in cycle M and ends the load. The port loses the slot in M, M + 1 and M + 2 to older writers. The queue reports the load done in M + 2, so the scoreboard counts all of ``v8`` written from M + 3, and a chained reader granted in M + 3 reads the bank in M + 4. The EG is announced in M + 4 and written in M + 5, so the reader gets the old bytes.
     - data corruption
     - A tag with a write waiting in the port's queue keeps its entry from being reported done, so the done report follows the last announce.
     - ``unit:lsu`` (no write of a tag is requested after its finish, with random grants); with the fix removed on a copy, ``unit:lsu`` fails that check and its register compare
   * - DR-73
     - A ``vle32.v`` at LMUL 8 reads in two bursts, and memory answers the second one first. Beat 10 fails and is reported first, and commit answers precise, so the load would stop at the element in beat 10. Beat 3 of the first burst also fails but arrives later. A report on the first failing beat by arrival alone would write beat 3 as returned and raise the fault above it.
     - data corruption
     - A failing beat is reported again when it lies below the last reported beat of its load, and the lowest precise answer sets the limit.
     - ``top:dr73_rd_err_order``: in 54 cases an LMUL 8 ``vle32.v`` across a page fails on one beat of each page, and the burst with the lower beat is answered 24 to 200 cycles after the other while a ``vdivu.vv`` holds the load uncommitted. Every case must fault at the lower beat's element, and all 54 do on the RTL of commit ef1a6f5. Also ``top:lrev_two_err`` (18 cases with the higher failing beat returned first, see DR-98).
   * - DR-74
     - Commit answers a precise report in cycle A, and the new byte limit reaches the writeback engine's register in A + 1. The failing beat, held only while the report is on its way, moves in A + 1 with the old limit and writes bytes of the faulting element.
     - data corruption
     - The engine holds a failing beat one cycle past the answer, and an assertion checks that a failing beat never moves while a lower limit is pending.
     - ``unit:lsu`` and ``top:dr16_rd_err`` with the assertion on

Slow chains behind viota and vcompress
--------------------------------------

``top:chain_mask`` and ``top:chain_perm`` failed their bound of 5 cycles between the producer's
completion report and its consumer's, and the traces of those runs led to the first two faults
below. The third was found while tracing ``top:chain_perm``. The fixes were designed from these
traces and the architecture document, and no reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-84
     - ``viota.m v8,v1`` at SEW 32, LMUL 8 and ``vl`` 125, with ``vadd.vv v24,v8,v16`` queued right behind it. The mask unit reads ``v1`` EG 2 (bank 2) on every one of its 16 steps, and as the older tag it wins bank 2 in every cycle. The ``vadd.vv`` read of ``v16`` EG 32, also in bank 2, waits until the last step, so the consumer reports 14 cycles after the ``viota.m`` instead of at most 5.
     - target missed
     - A ``viota`` step reads its mask EG only in the first of the 8 << ``vsew`` steps that EG serves, and the unit holds it in a register for the others. The step record says whether the EG came with it.
     - ``top:chain_mask`` (worst 3 cycles, limit 4 since the fix of DR-107, 5 before). ``unit:mask``, which fails its register compare on ``viota.m`` at SEW 8 and LMUL 8 when the read of the second mask EG is removed on a copy.
   * - DR-85
     - ``vcompress.vm v8,v16,v3`` keeping every element at LMUL 8, with ``vadd.vv v24,v8,v16`` behind it. The scoreboard counts every permute tag as a writer that publishes its destination at finish, so the consumer reads nothing before the compress reports and follows it by 3 + EGs cycles (19 at LMUL 8). Once the compress writes were counted at their announces, the compress still read its mask EG (``v3`` EG 6, bank 3) on every step and held back the consumer's reads of bank 3, which in a build with only the scoreboard change left 10 cycles at SEW 32.
     - target missed
     - ``vcompress`` counts as an ordered writer in ``bv_scoreboard``, in the checker ``bv_sb_check``, in the proof harness and in the ``unit:sb`` model, because it writes every destination EG once, in increasing order, and publishes only its tail at finish. The compress step reads the mask EG of ``vs1`` once per mask EG and the unit holds it, as for ``viota``.
     - ``top:chain_perm`` (worst 3 cycles over the EG-by-EG cases, limit 4 since the fix of DR-107, 5 before). ``formal:sb``. ``unit:sb``, whose model reports mismatches against a copy with the old rule. ``unit:perm``, which fails its register compare on ``vcompress.vm`` at SEW 8 and LMUL 8 when the read of the second mask EG is removed on a copy.
   * - DR-86
     - The scoreboard published the destination of ``vmv.s.x`` and ``vfmv.s.f`` at finish, while the architecture document's list of instructions that publish at finish does not name them. A consumer of ``v8`` behind ``vmv.s.x v8`` then waits for the move's report before reading EG 0.
     - minor
     - The scoreboard follows the list. Both moves write EG 0 of their destination with one announce and publish the rest of the register at finish, so they count as ordered writers. The architecture document now names ``vcompress``, ``vmv.s.x`` and ``vfmv.s.f`` as writers counted at their announces.
     - ``unit:sb``, which draws both moves, and ``formal:sb``. The ``vmv.s.x`` cases of ``top:chain_perm`` pass, but they are held to the looser bound of a destination published at finish, so no test measures the earlier read of EG 0.

Hand-over between element-path stores
-------------------------------------

Element-path stores were changed to follow each other with at most two idle AW cycles. The first
row is the failing case that asked for the change. The others are faults of the first versions of
the new design, found by ``unit:lsu`` and traced cycle by cycle with a scratch copy of
``bv_lsu_elem`` that printed its state. No reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-100
     - Two ``vsse32.v``, ``vsuxei32.v`` or ``vsseg2e32.v`` of 64 fields in a row, with the TLB answering in 2 cycles and B never held. The younger store's probe pass ran while the older one wrote, but its access pass began only when the store sequencer started it, after the older store had sent its last W beat, reported its end through the queue and committed. The walk step, the translation and the first data read followed, and the AW port idled 11, 14 and 11 cycles between the two stores.
     - requirement missed (at most two idle AW cycles between element-path stores)
     - The younger store walks its access pass in its generator right after its probe pass and takes the store path in the cycle the older store sends its last beat, reading ahead and holding its first beat until it is started. The older store reports its end once its last piece is read and then drains, so commit hands on write permission while that piece is sent. The completion queue counts a beat sent in the start cycle for the new store.
     - ``top:mem_elem_gap`` (two idle AW cycles at most, for strided, indexed and segment stores); ``unit:lsu`` (at most two before the second store of each of its three store streams, with write permission passed on as late as ``bv_commit`` does it, and at least one first beat sent in its store's start cycle)
   * - DR-101
     - A store reported its end while up to three of its pieces still waited in the address generator. It retired a few cycles later, and its last pieces then asked the scoreboard about their source EGs under a tag that had finished. The scoreboard model of ``unit:lsu`` answers no question of a finished tag, so the pieces waited and the program hung. In the design a younger writer of those registers, no longer held by the store's read pointer, could overwrite them before the store read them.
     - data corruption, hang
     - A store reports its end only once its last piece has been read (``read_all_o`` of ``bv_lsu_est``).
     - ``unit:lsu`` (random programs, CI seed and seeds 2 to 9)
   * - DR-102
     - A store reported its end while its last piece still waited to be sent. A younger unit-stride store, given write permission by the commit of the older one, was started and pushed its own entry into the store completion queue, so the older store's last burst was counted for the younger one. The queue's assertion that a burst belongs to an open store fired.
     - wrong store count, out-of-order writes
     - The store sequencer starts no store, and no store with nothing to send completes, while an element-path store drains (``el_drain_i`` of ``bv_lsu_st_ctrl``), and the LSU is not idle to commit then.
     - ``unit:lsu`` with its assertions on
   * - DR-103
     - A masked store whose elements were all masked off in ``v0`` was walked ahead of its start. Its access pass had no piece, so it ended at once while the store was not yet started, and its end was not reported. When the store sequencer then started the store, the engine had nothing left to report, and the program hung.
     - hang
     - An access pass that may not write yet does not end, so an empty store ends and reports once it is started.
     - ``unit:lsu`` (random programs with masked stores)

The LSU's read requests
-----------------------

The last whole-design ``make synth`` (README, Timing at 400 MHz) started the worst path of every
failing unit at commit's registered abort tag and ran it through the LSU's read request. The fix
was worked out by reading the LSU's request logic, and the two faults after it were found by
reasoning about the fixed design before it ran. No reviewer worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-80
     - An abort names the unit-stride store in work in the cycle the scoreboard clears its next EG. The store's read request was gated by the compare of ``abort_tag_i`` with its tag, by the pad and stop decisions built on it and by the AW and W ready of the memory interface. The element path's store data and index requests also carried the abort, the kill and the write stage's room, through its question, the compare with the question register and the eight kept answers. Commit's abort tag therefore reached the register file's read arbiter through about 1.1 ns of LSU logic, and from there every unit's question register.
     - timing
     - The requests depend on registers and the scoreboard answer only. The store sequencer requests from its step registers, its permission pointer, the abort it registered in an earlier cycle and the AW and W room, which the memory interface gives from its counter registers. The element path requests store data from the question as it stands before the abort, kill and go terms, matched against the kept answers and the question register, and index EGs from the question register. The abort and the kill only decide whether the step takes its grant. A register term (the element path wants store data) picks the owner of the vd slot, so the answer reaches only the valid bits. Assertions check that every taken read had its request on the slot and that the element path and the store sequencer never want the vd slot together.
     - ``unit:lsu`` (its CI seed and Verilator seeds 2, 3, 5, 7, 11 and 13), ``unit:lsu_stream``, ``unit:lsu_wport`` and ``unit:memif``, with every rate that ``unit:lsu`` prints unchanged. Every row of ``dv/tests/ci.list`` on one ``tb_top`` build of this RTL: 120 pass, and ``top:store_rate``, ``top:chain_mask`` and ``top:chain_perm`` fail as listed in the known issues. ``top:kernel_a`` gives 9 cycles, ``top:kernel_b`` 0.906 FMA EGs per cycle and ``top:intr_latency`` at most 59 cycles from abort to ``quiesced_o``. The Spike replays were not run on it. On the netlist of ``make synth SYN_TOP=bv_lsu`` OpenSTA finds no path from ``abort_tag_i``, ``abort_i`` or ``kill_i`` to ``vrf_rd_req_o``, and the read request has +645.8 ps from ``sb_ok_i`` with 750 ps on each port.
   * - DR-81
     - A ``vse32.v`` of ``v8`` at the head of the store path is cleared for EG 3 and its read of ``v8`` EG 3 is granted in a cycle when the W queue is full, so the step does not go. With the request no longer waiting for W room, read progress taken from the grant would count EG 3 as read, and a younger ``vadd.vv v8`` could overwrite it before the store reads it again.
     - data corruption
     - Read progress counts the reads the step takes, not the grants. The element path already counted taken reads only.
     - Assertion ``a_take_requested`` in ``bv_lsu_store``. No test places a younger writer on an EG whose grant went unused, and ``unit:lsu`` has no other writer, so this case rests on reasoning.
   * - DR-82
     - An indexed load's index question for EG 2 of ``v4`` is answered ok and its read loses the bank, so the question is asked again and meets a kept answer. The index request now comes from the question register, which holds another question in that cycle, so the address generator would take a grant meant for another EG, or a grant of nothing.
     - data corruption
     - Only store data answers are kept. An index question is always answered through the question register, which also forms its request, so an index read that loses its bank costs two more cycles instead of one.
     - Assertions ``a_el_index_requested`` and ``a_el_data_requested`` in ``bv_lsu`` and ``a_kept_data_only`` in ``bv_lsu_query``, on in ``unit:lsu`` (indexed loads and stores with random grants) and ``top:mem_idx_resume``.

Store charge in the commit budget
---------------------------------

The commit budget charged a unit-stride store the memory round trip plus its EGs until it
completed. It now charges a store per write burst and per beat, with the write round trip once for
all committed stores, and the interrupt bound of the architecture specification (Interrupt bound)
was worked again for that charge. These cases were found by tests and by reasoning while the change
was made. No reviewer has worked cases through the new charge or the new bound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-76
     - Sixteen one-EG ``vse32.v`` with AW, W and B never stalled took 26 cycles for their 16 W beats. Decode charged each store 32 + 2 until its completion, so the 72-cycle budget held only two committed, unfinished stores, and the store at the head of the store queue waited for write permission.
     - target missed
     - A unit-stride store is charged 4 per write burst and 1 per beat, counted in decode from the page offset of its base and its byte span. Commit adds 36 once while any committed store is incomplete or the candidate is a store. The interrupt bound now bounds the wait of every committed burst for one of the eight write slots.
     - ``top:store_rate`` (16 W beats in 16 cycles for one-EG stores, 32 in 32 and 64 in 64 for 2 and 4-EG stores, after DR-77); ``top:intr_store_run`` (worst 34 cycles from ``abort_req_i`` to ``quiesced_o`` over 40 aborts, with 8 writes outstanding); ``unit:ctrl`` (how many aligned, page-crossing and load-led stores commit)
   * - DR-77
     - With that charge the same stream took 17 cycles. The first store starts in the cycle the LSU names it safe, commit took the safe flag a cycle later, and the second store's write permission came two cycles after the first store started.
     - target missed
     - Commit takes the safe report of the candidate in its own cycle. The formal harness of commit lets the LSU fault only before the cycle it names a tag safe, which the LSU already keeps.
     - ``top:store_rate`` (17 cycles before the fix, 16 after); the commit job of ``make formal`` (``formal/bv_fv_commit.sby``) passes by k-induction, run alone
   * - DR-78
     - Seven committed one-EG stores fill the budget (36 + 35 = 71) while the write slots are held by finished stores, and an LMUL 8 ``vse32.v`` across a page (charged 25) is the oldest uncommitted tag behind them. Adding its charge to the sum would give 96 + 6 cycles.
     - none
     - None needed. Its first burst is at most the eighth committed burst, whose AW leaves by cycle 47, and an interrupt pads the rest of that burst (at most 16 beats) without waiting for data, so the store stops by cycle 63 and ``quiesced_o`` rises by about 69.
     - ``top:intr_store_run`` (every fourth round puts that store behind sixteen one-EG stores, with B after 30 cycles)

Review of the LSU's requested writes, the look-ahead generator and the cross-lane port
---------------------------------------------------------------------------------------

The LSU's write port requested a cycle ahead and its early read-error report (DR-72 to DR-74), the
look-ahead address generator of the element path (DR-61, DR-62) and the cross-lane port of the mask
and permute units with its request register, waiting step register and promised results (DR-70,
DR-71) had been worked through only while they were designed. This review took them from the
requirements and the architecture and interface specifications, without the RTL. Each case became a
top-level test with expected values from the reference model, and the tests with interrupts also
compare the resumed run with an unbroken one. The testbench sees only the ports, so a passing test
shows that results, responses and the interrupt bound are right under the stated traffic, not that
a given path inside the LSU or the port was taken. Figures are from the CI seed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-96
     - A precise read error on a load that may write. An LMUL 8 ``vle32.v v8`` at SEW 32 sits behind a committed LMUL 8 ``vfredusum.vs``, whose charge of 70 keeps the load from committing, so the load is the oldest uncommitted tag, holds write permission and writes its EGs as the beats come, asking for the slot of each bypassed beat from its R handshake. SLVERR comes on beat k. A slot request for the beat above the failing one, or a failing beat that moved before the answer, would write bytes at or past the fault. From a base 4 bytes into a beat, the EG of the fault element also takes bytes of the beat below and is written only in part. In ``top:dr16_rd_err`` no load that was uncommitted at its error had write permission, so its writeback always reached the failing beat after the answer. The same case on a ``vle8.v v0`` whose fault element lies inside an EG, with a masked store after the trap that takes its mask from the ``v0`` shadow.
     - data corruption
     - None needed. 48 cases at 8 and 16 cycles of memory latency, 16 of them from the misaligned base, gave 48 precise load access faults with nothing at or past ``vstart`` written (register dump after the trap). 8 cases on ``v0`` gave 8 precise faults, and the masked stores after the trap match.
     - ``top:lrev_wperm_err``; ``top:lrev_v0_err``
   * - DR-97
     - ``vle32ff.v v8`` at SEW 32, LMUL 8 and ``vl`` 128, behind an uncommitted LMUL 8 ``vdivu.vv`` or behind the ``vfredusum.vs`` of DR-96, with SLVERR on beat 1, 2, 5, 9 or 15. The load is uncommitted when its error is classified, so the answer is precise. The interface specification (AXI4 usage) then trims ``vl`` to the first element of the beat and commits the load. The architecture document (Load bus errors) says that the tag never commits after a precise answer, and that commit raises the fault only when the done report carries no trimmed ``vl``, so for this case it gives neither a commit nor a fault. In the design the load commits once the instruction in front has finished, and in that cycle the commit unit's assertion ``a_err_no_commit`` stops the simulation. With SLVERR on beat 0 the load traps as it should.
     - commit assertion stopped the simulation, from a contradiction between the two documents
     - The design follows the interface. The architecture document (Load bus errors) now says that a fault-only-first load whose failing element is not element 0 reports a trimmed ``vl``, commits with it and raises no fault, and ``a_err_no_commit`` allows the commit of a completed fault-only-first load with a trimmed ``vl``.
     - ``top:lrev_fof_err``: 12 cases, 2 precise load access faults at beat 0, and 10 fault-only-first loads committed with ``vl`` trimmed and no trap.
   * - DR-98
     - The case of DR-73. A page-crossing ``vle32.v v8`` at SEW 32 and LMUL 8 reads beats 0 to 11 in one burst and beats 12 to 15 in another, and memory serves the second burst as soon as it is due, ahead of beats 1 to 11. SLVERR comes on beat 12, 14 or 15 and on beat 6, 9 or 11, so the higher failing beat is reported first and answered precise, and the lower one is reported again later. A design that kept the first answer would fault at the higher beat and write the elements in between.
     - data corruption
     - None needed. In all 18 cases, behind an uncommitted ``vdivu.vv`` and behind the ``vfredusum.vs`` of DR-96 (so that the load writes as the beats come), the higher beat returned first, and the load faulted at the first element of the lower beat with nothing at or past it written.
     - ``top:lrev_two_err``
   * - DR-99
     - An abort 0 to 44 cycles after the load of DR-96 without an error, at 16 and 30 cycles of memory latency, with a chained ``vadd.vv`` behind it. Once its reads have left, the aborted load writes every EG and has then finished, so it must commit rather than report an interrupt with ``vstart`` at ``vl`` (interface, Requests that meet at abort), and a slot granted before the abort must still be written.
     - data corruption, duplicated response
     - None needed. 24 aborts gave 4 interrupted responses (among the earliest aborts) and 20 committed loads, every resumed run equals the unbroken run, and ``quiesced_o`` came within 87 cycles, which is the drain of the committed ``vfredusum.vs`` (DR-107).
     - ``top:lrev_wperm_abort``
   * - DR-104
     - A reset of the unit with the TLB and memory models 1 to 7 cycles after a SLVERR beat of a ``vle32.v`` held uncommitted behind an LMUL 8 ``vdivu.vv``, so that the error report (4 cycles after the beat), commit's answer (5) or the hold of the failing beat (6) is on its way. Two loads, an add and a store follow from the first cycle after reset. A report, an answer or a held beat that outlived the reset would fault a load or raise ``bus_err_irq_o``.
     - spurious fault or interrupt
     - None needed. After each of the seven resets the results match, no exception came, ``vbuserr`` read 0 and ``bus_err_irq_o`` stayed low.
     - ``top:lrev_reset_err``
   * - DR-105
     - Two strided loads in a row, or a strided and an indexed one, at a 20 or 40-cycle TLB. The older one touches two pages and page-faults on the second at element 2 or 6, while the look-ahead generator has sent translations for the younger one (a page per element). The exception flushes the younger load with those requests outstanding, and the core sends both loads again at once, so the re-sent older load asks for its page before the flushed requests are answered. Then the same pair with aborts 0 to 150 cycles after the issue at a 120-cycle TLB, so that the older load's own requests or the look-ahead's are outstanding at ``quiesced_o`` and answered after the re-send, and two strided stores whose older one faults while the younger one runs its probe pass. A response paired with the wrong request would access the wrong page, and a unit that forgot the flushed requests would have more than four outstanding. The interface gives the outcome for requests outstanding at an abort (Requests that meet at abort), but not for those of an instruction flushed by an exception. Whether their responses are taken and discarded, and whether they count toward the four outstanding, is not stated.
     - data corruption; gap in the specification
     - None needed in the design. 8 exceptions, 10 aborts (10 interrupted responses, ``quiesced_o`` within 21 cycles) and 2 store faults kept at most 4 translations outstanding, and all results equal the unbroken run. The interface now states that responses owed to an instruction flushed by an exception are taken, discarded in order and counted toward the four outstanding, as for an abort (Instruction flow at the ports), and ``top:lrev_xlat_flush`` checks that rule: the TLB model answers every such request with a page that nothing maps, and any access to that page fails the test. No fault was planted to show that check firing.
     - ``top:lrev_xlat_flush``
   * - DR-106
     - Two cases of the load waiting in the look-ahead generator. A scalar store between two element-path loads writes a word that the younger load reads at element 0 or 7 (strided and indexed), and drains 3, 15 or 40 cycles after it retires, which the core allows only once the older load is done, so the younger load, already walked and translated, must wait for its ``st_cnt``. And the older of two such loads page-faults at element 2, 6 or 10 while the younger one has reads outstanding, one of which returns SLVERR before or after the flush. The core repairs that beat for the copy it sends again, so only the flushed copy's read fails, and it must neither fault the re-sent load nor raise ``bus_err_irq_o``.
     - data corruption, spurious fault
     - None needed. The 12 store cases read the stored word, and in all 18 flush cases the flushed copy's failing beat returned and the re-sent load committed without a fault.
     - ``top:lrev_lookahead_order``; ``top:lrev_lookahead_err``
   * - DR-107
     - Two points of the cross-lane port and its budget. First, the documents disagree on when a write of the mask unit, the permute unit or the LSU counts as written. The register file section says that these units win their slot a cycle before their announce and that no variable writer announces unrequested, and the mask and permute hop under Commit, traps and interrupts counts such an announce as written in its own cycle. The chaining section still says that the three units send announces granted in their own cycle, which count only from the next cycle, and the chained hop table says that consumers of mask and permute results are granted a cycle later. A test of a hop cannot take its bound from this, and the bound of 5 cycles in ``top:chain_mask`` and ``top:chain_perm`` rests on the older text. Second, the commit charges. The port charge of the FP reductions (3 cycles per add and per fold level, plus 13) follows the integer one by reasoning only. With the abort right behind the committed work, an LMUL 8 ``vfredusum.vs`` at SEW 32 (charged 70) drains in up to 88 cycles, and one at SEW 64 (67) with a one-EG ``vmand.mm`` or masked ``vmsbf.m`` that reads its result (5) in up to 94, against the 72 cycles in which the architecture says committed work drains. That leaves 2 cycles of the 96 instead of 24 for the oldest uncommitted instruction and for bank conflicts. A committed LMUL 8 load and a ``vcompress.vm`` that reads it (48 and 22) drained within 70.
     - requirement at risk (96-cycle bound); contradiction in the specification
     - The first point is fixed. The chaining section and the text under the chained hop table now say that the LSU, mask and permute writes are requested a cycle ahead and count as written in their announce cycle, and ``top:chain_lsu``, ``top:chain_mask`` and ``top:chain_perm`` take their bound from that hop (an ALU consumer writes two cycles after its producer, plus two cycles for the reports, so 4 cycles instead of 5). They pass with worst figures of 2, 3 and 3 cycles. The second point is not fixed (see the known issues). The FP reduction charges must follow their measured drain (the two figures fit about 4 cycles per add and fold level, not 3), or the port must feed the adder faster. No abort passed 96 cycles: 34 aborts over the reductions gave 7 interrupted responses and a worst of 94 cycles, and 32 aborts over the ``vcompress.vm`` chain gave 4 interrupted responses and a worst of 70, with every resumed run equal to the unbroken run.
     - ``top:lrev_fred_budget``; ``top:lrev_compress_intr``

Review of the registered scoreboard answer
------------------------------------------

The second whole-design timing run still missed by 1.4 ns, because the scoreboard's answer and
the bank read arbiter sat in one cycle. The rule at the unit boundaries therefore became the plain
one: every signal between control units leaves a register, the scoreboard's answer included, and
a chained read of a whole EG is served from the write-through without a bank port. One reviewer
with only the requirements and the changed plan worked it through. The claim that a go answer
never turns back to wait held for kills, stops, tag reuse, ``vstart`` restart, SEW changes, WAR and
WAW. The scoreboard and the register-file side of the change are in this release, and the units
still read on the combinational answer and grant (known issues, Registered read protocol not used
by the units), so the rows below say which part each fix has reached.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RA-1
     - Kernel A. If the LSU's load slot request must first leave an LSU register after realignment, the load writes 4 cycles after the last R handshake instead of 2, and since ``v0`` EG ``j + 4`` and ``v8`` EG ``j`` share a bank, WLAST lands 13 cycles after the last R handshake.
     - target missed
     - The memory interface registers, at the R handshake, which head slot and EG the beat fills, and the LSU's slot request leaves that register in the next cycle, so a load writes 3 cycles after its last beat. A load write that meets the multiplier's reserved write parks in the bank's write buffer, and the multiplier's read of it is to come from the buffer through the write-through, which needs the units on the registered protocol. Until then ``top:kernel_a`` takes 10 cycles (9 before the slot request moved), and the register set ``v4``, ``v12``, ``v20``, ``v28`` of ``top:rf_ra1`` takes 13.
     - ``top:kernel_a``; ``top:rf_ra1`` (fails, known issues)
   * - RA-2
     - ``vadd.vv v8,v12,v16,v0.t`` and a masked ``vle32.v v4`` (mask undisturbed) both hold bank ``b`` for cycle ``W`` and the ``vadd`` parks. A chained ``vse32.v v8`` holding go reads in ``W + 1`` and finds only the new bytes in the buffer and only the old ones in the bank, so memory gets wrong data. A parked ``v0`` write leaves the ``v0`` shadow stale the same way.
     - data corruption
     - A parked entry keeps its byte enables, and a read of its EG, a read of the registered protocol a cycle later included, gets the stored word with the parked entry, then the cycle's first write and then its second laid over it. The ``v0`` shadow takes both writes of a bank in their write cycle, the one that parks included.
     - ``top:rf_ra2`` (masked writes of two units in one bank and one cycle, read at once by a chained store and by a masked instruction, and a ``v0`` write cut by ``vl`` against a load of ``v0``); ``unit:vrf`` (1,501 reads merged over a parked entry, against a model of the banks)
   * - RA-3
     - The ``vadd`` of RA-2 parks ``v8`` EG ``y``. A younger ``vle32.v v8`` with go on WAW (the ``vadd``'s announce counts as written) wins the bank for ``W + 2``, and the parked entry drains in ``W + 3`` over it, so ``v8`` ends stale.
     - data corruption
     - The buffer drains into the port ahead of any arriving write, which parks in its place, so a later write to a parked word waits behind it and the writes of one word land in program order. ``a_land_order`` in ``bv_vrf`` checks that every bank word's writes land in tag order.
     - ``top:rf_ra3`` (a ``vfmacc.vv`` reserves the port, a masked ``vadd.vv`` parks, and a ``vle32.v`` or ``vxor.vv`` writes the same EG next); ``unit:vrf``; ``a_land_order`` in every top-level test
   * - RA-4
     - A unit asking one step ahead loses the bank for EG ``k`` in cycle ``t``, has already sent ``k + 1`` for ``t + 1``, and either gets ``k + 1`` ahead of ``k`` in its operand queue or loses two cycles. A bank read made in ``t`` and a write-through serve made in ``t + 1`` land in the same cycle.
     - data corruption or rate loss
     - The register file keeps up to three refused requests per operand slot and offers only the oldest to the bank arbiter, so each slot is served in request order. Its room signal is registered and leaves space for the requests a unit sends before it sees room fall, so one lost bank costs a stream exactly one cycle. A write-through serve needs an empty queue, and bank data and write-through data that land in one cycle belong to consecutive requests, bank data first. The operand queues that take them in that order come with the units' move to the protocol.
     - ``unit:vrf`` (random bank conflicts, write-through serves and kills with five units on the protocol and one on the combinational grant: per-requester order and data against a model of the banks, and every stream of ``n`` requests served in ``n`` cycles plus one per lost grant, over 382,259 lost grants and 32,466 write-through serves); ``a_gnt_head``, ``a_wt_empty``, ``a_room`` and ``a_no_overflow`` in ``bv_vrf``
   * - RA-5
     - A stream of one-EG ``vrgather.vv`` runs at one EG per four cycles, because a gather commits only when complete and the next one may write only as the oldest uncommitted tag, which now takes registered hops. The plan claimed one EG per cycle for mask and permute streams.
     - plan claim wrong
     - The stream target covers mask logic instructions and slides, which commit at dispatch. Gathers keep their commit rule for the interrupt bound and have no rate target.
     - ``top:short_stream`` (1.000 EG per cycle for mask logic, slides, both interleaved, and mask logic with slides by a register offset)

Faults found at the ports
-------------------------

These faults were seen at the top-level ports of ``bv_vpu`` after the registered scoreboard
answer landed. Each row names the test written from the specification for it. No reviewer
worked these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-109
     - ``vsetvli`` e16, m1, ``vle16.v v8`` of the int16 values 0, 1, 2, 3, -1, then ``vfwcvt.f.x.v v16, v8``. The FMA lane converted each pair of int16 elements as one int32 to binary64, so {0, 1} gave 0x40F00000_00000000 instead of 0x00000000 and 0x3F800000, and ``vfncvt.xu.f.w`` of 255.5 at SEW 16 gave 0xFFFF twice instead of 256 with NX.
     - data corruption
     - ``bv_fp_cvt`` takes 16-bit integer sources and results, with int16 and uint16 saturation, and at SEW 16 the lane runs the six conversions two to a lane word.
     - ``top:fpconv16``, which fails on the RTL before the fix. ``top:fpconv16_trap`` (the forms that stay illegal at SEW 16) and ``top:fpconv_model`` (the reference model alone) pass on both; ``unit:fma`` (softfloat vectors at SEW 16)
   * - DR-110
     - ``vse32.v v8`` at e32, m8 with AWREADY and WREADY held low, and ``abort_req_i`` in the cycle after its commit response. ``quiesced_o`` rose with the AW not taken and all 16 beats in the unit, they left while both levels were high, and a reset of the unit alone, which the reset rule allowed at that point, lost a committed store. An interrupted ``vsseg3e16.v`` across a page reported a ``vstart`` above fields whose AW still waited for a write slot.
     - data loss
     - The memory interface tells the LSU from registers that its write side is empty (AW queue and write-data buffer empty, every AW sent has had its WLAST), and the LSU is idle only with that flag.
     - ``top:drain_aw_held``, ``top:drain_seg``; ``top:drain_reset``; ``unit:memif``; ``formal:memif_write``
   * - DR-111
     - ``vsuxei32.v`` with a page per element, then ``vsse32.v`` across pages, the TLB answering after 30 cycles. A request held back by the limit of four was offered after ``quiesced_o`` rose, because an abort only marked it dead.
     - protocol violation
     - A held request that is not being offered is dropped on an abort or a kill of its tag, and the LSU is idle only with its holding register empty.
     - ``top:drain_xlat``; ``unit:lsu``
   * - DR-112
     - ``vfmv.s.f v15`` at SEW 32 with ``rs1`` 0x00000000_40000000 wrote 0x40000000 instead of the canonical NaN, and so did the element inserted by ``vfslide1up.vf`` and ``vfslide1down.vf``, while the FPU forms applied the NaN-boxing rule.
     - wrong result
     - Decode forms the scalar of every OPFVF instruction at SEW 32, and the canonical NaN replaces a scalar that is not NaN-boxed. The FMA and FP divide lanes no longer check it themselves.
     - ``top:nanbox``; ``unit:ctrl``
   * - DR-113
     - Sixteen ``vse32.v v8`` of one EG, no back-pressure: 0.348 W beats per cycle (0.516 and 0.681 for two and four EGs), because the scoreboard entered a store's data group as its destination, so every younger reader of it, a store of ``v0`` included, met a RAW hazard.
     - requirement missed (one W beat per cycle)
     - A store's entry has no destination. Younger writers of its data group still wait for the store's read of each EG, or for its end for segment stores, which read their fields out of EG order.
     - ``top:drain_store_rate``; ``top:drain_store_read``; ``unit:sb``; ``formal:sb``
   * - DR-114
     - The SDC of ``make synth`` excluded every path from ``rst_ni`` and from the reset synchronizer, but the synchronized reset also gated ``issue_ready_o`` and the AXI and translation handshakes as data, and no ``make pnr`` piece holds the top's own logic, so those paths were never timed. Outputs had a minimum delay of 50 ps instead of -50 ps, so no output hold was checked.
     - timing not checked
     - Every unit gates its handshakes on a flag register set on the first edge after reset, so the reset reaches only asynchronous clear pins and the ports open a cycle later (interface specification, Reset). The SDC excludes only the asynchronous pins before placement and sets -50 ps on outputs.
     - ``top:reset_first`` and the other reset tests (release checked edge by edge); ``make synth`` on commit 23f2c73 (reset at every unit 146.4 ps after the edge, +603.6 ps against 750 ps; README, Timing at 400 MHz)
   * - DR-115
     - ``vse32.v v16`` and ``vse32.v v24`` at e32, m8 with WREADY held low, then ``vsm.v v0``, a masked ``vadd.vv v20,v8,v12`` and ``vmv.x.s`` of ``v20`` and ``v24``. The write-data buffer filled with the first LMUL 8 store's 16 beats, and the store sequencer, waiting for W room at the first beat of ``v24``, requested ``v24`` EG 0 (bank 3) in every cycle without taking the grant. The older tag won bank 3, so the committed add could not read ``v12`` EG 0, and ``vmv.x.s`` of ``v20`` and ``v24`` answered at cycles 673 and 675, after WREADY was released at cycle 657, instead of while it was low. An element-path store whose full write stage waited for room held a bank the same way through a kept answer.
     - requirement missed (answers while WREADY is low)
     - A store step that waits for AW or W room does not request its data, and the element path does not want its next store data EG while its full write stage waits for that room. Both rooms come from the counter registers of the memory interface (the AW queue count and the write-data buffer count), so the request gains no path from the AXI ports or from commit's abort.
     - ``top:drain_store_read``; ``unit:lsu`` (two ``vse32.v`` of 16 EGs and two ``vsseg3e16.v`` with WREADY held low, eight one-EG ``vse32.v`` with AWREADY held low)
   * - DR-116
     - Loads flushed by an abort with ARREADY held low. The memory interface's two-entry AR queue held the AR of a flushed load behind the one on the port, the LSU reported idle without looking at the queue, and after ``quiesced_o`` rose the queued AR was raised while ``abort_req_i`` and ``quiesced_o`` were both high, which the interface specification allows only for an AR already being offered.
     - protocol violation
     - The memory interface tells the LSU from its queue count that at most the AR on the port is left (``ar_settled``), and the LSU is idle only with that flag. The queued AR is still sent, before ``quiesced_o`` rises, because the load reorder buffer has already given it a read ID and slots.
     - ``top:drain_ar_held``; ``unit:memif`` (two reads of a killed tag behind ARREADY held low); ``a_quiet_no_new_read`` in ``bv_vpu`` in every top-level test

Late grants and the layout run
------------------------------

These faults were found by ``make synth`` and ``make pnr`` on commit 69ea01d, where the whole
design missed 400 MHz by 486.8 ps and the layout target had neither finished nor covered every
unit. Every change to the RTL keeps each register and each port of its unit, so it was proved
equal to the RTL before it (known issues, Changes for timing proved equal only outside CI)
besides the tests named.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-117
     - The sequencer fronts of the ALU, multiplier and FPU formed the next question after the bank read grant, which arrives at about 2,005 to 2,035 ps behind the scoreboard's answer, the LSU's read request and the arbiter. The grant fed the granted-operand mask, the choice of a partial question and the step advance, 500 to 590 ps before the question register (``bv_alu`` -81.7 ps, ``bv_mdu`` -155.5 ps, ``bv_fpu`` -37.8 ps).
     - timing
     - The front forms the four candidate questions (next step, same step again, first step of the next micro-op, finished) from registers, and a completed step picks one in the last multiplexer. Read progress, step state and the micro-op queue's pointer and count are formed for both values of the grant or the pop.
     - ``make synth`` on commit df127e6 (+349.4, +244.2 and +282.9 ps); ``unit:alu``, ``unit:mul``, ``unit:div``, ``unit:fma``, ``unit:fdiv``, ``unit:ctrl``, ``unit:vrf``; proof of equality of the three units
   * - DR-118
     - The cross-lane port's write-queue count took the late bank and write grants into its adders, at the end of commit's abort tag through the ALU and the register file (``bv_mask`` -61.0 ps, ``bv_perm`` -15.5 ps).
     - timing
     - Both queue counts and the entries' tag and live bits are formed for a granted and a refused cycle, and the grant picks one. The mask datapath finds the first set bit for ``vfirst`` by a tree of halves.
     - ``make synth`` on commit df127e6 (+157.7 and +18.7 ps); ``unit:mask``, ``unit:perm``, ``unit:perm_abort``; proof of equality of both units
   * - DR-119
     - The scoreboard's answer took 1,050 ps (23 cells) from a registered announce, because the announced write pointers were picked through a 12-deep chain and every reader compared against the picked pointer, and the age test used two subtractions and a compare.
     - timing
     - Each announce is matched on its own, readers compare their EGs against every announce, and which tag is older is decided from the side of the head each one is on. The answer is a flat AND-OR of the hazards (826 ps on the same path).
     - ``make synth`` on commit df127e6; ``unit:sb``, ``unit:vrf``, ``formal:sb``; proof of equality of ``bv_scoreboard`` and ``bv_vrf``
   * - DR-120
     - In the LSU the grant and the answer reached adders and compares: the store start chose the question's tag and EG, the queue pointers were clamped after the step, the writeback's next slot was ``wb_q + wb_fin``, the element path's end picked its queue slot, and the vd read request ANDed the answer into a 40-bit compare (``bv_lsu`` -486.8 ps, 4,455 failing endpoints).
     - timing
     - The store start, the writeback entry, the queue pointers' clamps, the completion queue's push and the element path's end are formed for both values of their late term, which picks last, and the question register runs its age arbiter for the running and the starting store. The vd read request is formed for both answers.
     - ``make synth`` on commit df127e6 (-10.6 ps at 7 endpoints inside the element address generator, known issues); ``unit:lsu``, ``unit:lsu_stream``, ``unit:lsu_wport``; proof of equality of ``bv_lsu``
   * - DR-121
     - Commit's abort tag register took the same input as the low bits of the window pointer, so synthesis merged them, and ABC put the units' copy at the end of an 18-buffer chain built for the pointer's fan-out inside commit (the abort tag reached the units at about 1,100 ps). After DR-117 to DR-120 it started the worst path of ``bv_lsu`` (-176.0 ps), ``bv_mask`` and ``bv_mdu``.
     - timing
     - The abort tag register loads only when its value changes, which holds the same value in every cycle and keeps it a register of its own.
     - ``make synth`` on commit df127e6; ``unit:ctrl``; proof of equality of ``bv_commit``
   * - DR-122
     - ``make pnr`` ran its pieces one after the other on two cores for over 11 hours without finishing, left out ``bv_vrf``, the own logic of ``bv_perm`` and the LSU's control between its datapaths, and two layouts beside other work ran the machine out of memory in detailed routing (10.0 and 11.3 GB). At the reduced size ``bv_vrf`` has 7,432 pins, more than the die's edge holds at the default spacing, and the reset synchronizer could not be placed in a die sized by utilization.
     - flow
     - Each piece has its own make step, so one that stops fails the report check and the others still run, one at a time on 4 cores, the largest first. ``bv_vrf`` and ``bv_perm`` are laid out whole at the reduced size and the LSU as its six parts (the logic in ``bv_lsu`` itself stays out, known issues). The register file places its pins one track apart, the reset synchronizer has a fixed die, and utilization is 40 percent.
     - ``make pnr`` steps of ``bv_fma_lane``, ``bv_fdiv_lane``, ``bv_lsu_query``, ``bv_issue``, ``bv_alu_lane``, ``bv_div_lane``, ``bv_ram_1r1w``, ``bv_rst_sync`` and ``bv_perm_slide`` (README, Layout piece by piece); the bench from X on each; ``top:smoke`` with the routed ``bv_issue``
   * - DR-123
     - ``bv_perm_slide``, whose paths run from its input ports to its output ports in the 1,000 ps the port budgets leave, met at the global route's estimate and routed with -3.7 ps at the slow corner after extraction.
     - timing
     - The flow repairs setup to 50 ps above zero before routing.
     - ``make pnr`` step of ``bv_perm_slide`` (+42.6 ps)
