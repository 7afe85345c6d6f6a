Verification plan
=================

The unit is checked at two levels. A class-based SystemVerilog testbench drives the top level
under Verilator and compares every result with one transaction-level reference model. Unit
testbenches exist only for the hardest blocks: the scoreboard, the register file's control, the
multiplier and divider, the FMA and FP divider, the memory interface, and the issue and commit
pair. The register file's testbench (``unit:vrf``) runs random reads of five units on the
registered read protocol and one on the combinational grant against a model of the banks, with
bank conflicts, write-through serves, parked writes and kills. It checks every read's data and
the ``v0`` shadow, per-bank arbitration, per-slot order, room, and that a stream of ``n``
requests is served in ``n`` cycles plus one per lost grant. Expected values come
from a model written from this specification or from an independent implementation, never from
the design. Assertions are on in every run, and every testbench has a cycle watchdog.

Top-level environment
---------------------

The testbench in ``dv/tb`` instantiates ``bv_vpu`` and surrounds it with three models.

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
   * - Core
     - Sends instructions from a directed list, a seeded random stream or a Spike replay file. Sends younger instructions before older responses, retires on responses, re-sends from the trapping instruction after an exception or interrupted response with ``vstart`` restored, ORs completion flags into its ``fflags``, keeps the ordering counts in both directions and raises ``abort_req_i`` at chosen or random times.
   * - TLB
     - Configurable latency, up to four requests outstanding, in-order responses, page and access faults on chosen pages.
   * - AXI memory
     - Sparse memory with configurable latency (a fixed 30 cycles for the performance tests), extra latency for a read burst that holds a chosen beat, reordering across read IDs, random back-pressure on every channel, SLVERR and DECERR injection, and checks of the AXI rules used by the unit.

The environment also checks the quiesce rule of the interface specification in every cycle of every
test. While ``abort_req_i`` and ``quiesced_o`` are both high, ``awvalid``, ``wvalid``,
``commit_valid_o`` and ``compl_valid_o`` must be low, and so must ``issue_ready_o`` from the second
cycle of the abort. ``arvalid`` and ``xlat_req_valid_o`` may be high only for a request that was
offered and not taken in the cycle before, with the same payload, so an offer made before
``quiesced_o`` rose may stay until it is taken and no new one may start. The core model drops
``abort_req_i`` in the cycle after it sees ``quiesced_o``, so this window is one cycle long unless
a test, or ``+QUIESCE_HOLD=<n>`` on the command line, keeps ``abort_req_i`` high for ``n`` more
cycles.

The reference model executes each issued instruction on an architectural copy of the vector
state and covers integer, fixed-point, mask, permute and memory semantics. FP expected values come
from Spike traces and from softfloat vectors. A scoreboard compares every commit response,
scalar result, completion report and CSR value, and the register file at the end of each test,
and prints every mismatch.

FP reduction vectors
--------------------

``make fred-vectors`` runs ``dv/tests/bv_gen_fred_vectors.py``, which writes
``dv/tests/cases/bv_fred_vectors.txt`` from a fixed seed. Each line holds one reduction: the
instruction, SEW, LMUL, ``vl``, ``vm``, ``frm``, ``vstart``, the kind of data, the expected
``vd[0]`` and ``fflags``, and the images of ``vs1``, ``v0`` and the ``vs2`` group. The expected
values come from SoftFloat. The unordered sums use the tree order of the architecture specification
(Permutes and reductions), computed by ``dv/spike/bv_fred_tree.py``, the ordered sums use element
order, and ``vfredmin`` and ``vfredmax`` follow the RISC-V ``fmin`` and ``fmax`` rules. The
top-level tests load the three registers with whole-register loads, run the reduction, and check
``vd`` and the completion report's ``fflags`` against the line. Elements past ``vl`` hold random
data, NaNs included.

With ``vl`` above 0 and no active element the result is ``vs1[0]`` unchanged with no flags, for
all six instructions. The vectors include that case with a quiet and a signaling NaN in
``vs1[0]``, where copying differs from adding the identity.

The reference model computes the six reductions itself (``dv/tb/bv_tb_fred.svh``), and
``top:fred_model`` runs the same vectors through the model alone, so the model and SoftFloat are
checked against each other without the unit. In the top-level tests a vector's value and flags
are the expected ones, and the model's own result is compared with them as well.

``top:intr_fred`` loads the operands of each LMUL 8 ``vfredosum`` or ``vfwredosum`` first, so
the reduction is the oldest uncommitted instruction, and raises ``abort_req_i`` within the
reduction's own run time (5 to 20 + 2 x active elements cycles after its issue). Every reduction
must be interrupted at least once. The resumed run must end equal to the unbroken run,
``fflags`` included, and the interrupted response must carry ``vstart`` 0 and no flags.

With the FP reductions built, ``top:fred`` runs about 7,200 cycles, ``top:dr9`` about 2,000,
``top:intr_fred`` about 2,600 and ``top:short_stream`` 348, each in a few seconds.

FP conversion and NaN-boxing vectors
------------------------------------

``make fpconv-vectors`` runs ``dv/tests/bv_gen_fpconv_vectors.py``, which writes
``dv/tests/cases/bv_fpconv_vectors.txt`` from a fixed seed. Each case holds one instruction word
with its ``rs1``, ``vtype``, ``vl``, ``vstart`` and ``frm``, whether it must take an
illegal-instruction exception, the expected ``fflags``, the image of every register it reads or
writes before it runs, and the image of its destination group after it. The results and flags
come from SoftFloat. A binary32 value is converted to int16 by rounding it to a 32-bit integer
and clipping that to 16 bits, and a clipped value or a NaN raises NV alone, as in Spike.
Masked-off, tail and prestart elements keep their old values, since the unit leaves agnostic
elements undisturbed.

Each test loads the registers with whole-register loads, runs the instruction and stores the
destination group. The response status, every element of the stored group and the completion
report's ``fflags`` are compared with the case, and a differing element is printed with its
source element. The reference model computes the SEW 16 conversions and the scalar moves and
slides itself, and ``top:fpconv_model`` runs every case through the model alone. Where the model
knows a result in the top-level tests, it is compared with the case as well.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What is checked
   * - ``top:fpconv16``
     - ``vfwcvt.f.x.v`` and ``vfwcvt.f.xu.v`` (int16 to binary32) and ``vfncvt.x.f.w``,
       ``vfncvt.xu.f.w``, ``vfncvt.rtz.x.f.w`` and ``vfncvt.rtz.xu.f.w`` (binary32 to int16) at
       SEW 16 and LMUL 1/4 to 4, masked and unmasked, with ``vl`` of whole and partial EGs, a
       nonzero ``vstart``, ``vstart`` at ``vl``, ``vl`` 0, and a destination that overlaps its
       source where RVV 1.0 allows it. Ties, quarters, range ends, NaNs, infinities and
       subnormals are converted under all five rounding modes. The first cases are int16 0, 1, 2,
       3 and -1 at ``vl`` 16 (0x00000000, 0x3F800000, 0x40000000, 0x40400000, 0xBF800000), and
       255.5 to 256 with NX under RNE
   * - ``top:fpconv32``
     - The same six instructions at SEW 32 (int32 and binary64)
   * - ``top:fpconv16_trap``
     - The forms that need Zvfh at SEW 16 (the other eight ``vfwcvt`` and ``vfncvt`` forms and
       the six ``vfcvt`` forms, ``vfadd.vv``, ``vfwadd.vv``, ``vfmv.s.f``), the eight conversions
       with an integer side at SEW 8 together with ``vfwcvt.f.f.v``, ``vfncvt.f.f.w`` and
       ``vfcvt.f.x.v``, the six SEW 16 conversions with ``frm`` 5 to 7, and widening and
       narrowing at LMUL 8. Each must take an illegal-instruction exception and leave its
       destination as it was
   * - ``top:nanbox``
     - ``vfmv.s.f``, ``vfslide1up.vf``, ``vfslide1down.vf``, ``vfmv.v.f``, ``vfmerge.vfm``,
       ``vfadd.vf`` and ``vfwadd.vf`` at SEW 32 with ``rs1`` 0x00000000_40000000,
       0xFFFFFFFE_40000000 and 0xFFFFFFFF_40000000, and masked slides and ``vfadd.vf`` at LMUL 2
       with 0x7FFFFFFF_40000000. A scalar whose upper 32 bits are not all ones must read as the
       canonical NaN 0x7FC00000. At SEW 64 ``vfmv.s.f``, ``vfslide1down.vf`` and ``vfmv.v.f``
       take 0x00000000_40000000 as it is

Spike replay
------------

Compiled kernels are generated from seeds by ``dv/spike``, built with ``riscv64-unknown-elf-gcc``
and run in Spike as RV64GCV with VLEN 512 and ELEN 64 with ``--log-commits``. The commit log is
converted into a replay file that holds the initial memory, every vector instruction with its
scalar operands, the scalar stores between them and the expected results. Each program has 16
blocks, and each block draws one operation from a class: ``alu``, ``mul``, ``div``, ``fixp``,
``mask``, ``perm``, ``red``, ``mem`` (unit-stride), ``smem`` (strided), ``imem`` (indexed),
``seg``, ``ff`` (fault-only-first), ``fp``, ``fred`` (FP reductions) and ``csr``. The ``fp``
class runs at SEW 32 and 64, except for the six conversions between int16 and binary32, which
run at SEW 16. A seed list holds a seed or a range per line, optionally followed by the classes
that line's programs draw from.

The core model replays a file as its issue stream, and the checks fall in three places.

* The reference model executes every instruction and is compared with every vector register,
  ``vl``, ``vtype``, ``vstart``, ``vxrm`` and ``vxsat`` write in the file. Where the model does
  not compute an FP result from known operands, it takes the file's bytes for it, so that result
  is known from there on.
* Every scalar result in the file (``vsetvl``, ``vmv.x.s``, ``vcpop``, ``vfirst``, ``vfmv.f.s``
  and CSR reads) is compared with the unit's commit response. The ``fflags`` writes in the file
  are accrued values, so the core's accrued ``fflags`` is compared with each of them as the
  completion reports arrive in order.
* The unit's registers and memory are compared with the model at the end, and the values stored
  at every address are checked in program order, which covers the results that later blocks
  overwrite.

Register contents are undefined after reset (interface specification, Reset), but Spike starts
with a cleared register file, so the file holds zeros for the bytes that no instruction wrote.
Compiled code does move such bytes. In seed 1136 a ``vle64.v`` with ``vl`` 1 writes one element
of the group ``v8`` to ``v15``, and the compiler spills the whole group with ``vs8r.v`` and loads
it back with ``vl8re64.v``. The model therefore keeps an undefined byte unknown and never takes
the file's value for it. A store of unknown bytes makes those memory bytes unknown, and a load of
them makes the register bytes unknown again. Loads, stores and whole-register moves follow each
byte on its own, and any other result computed from an unknown byte is unknown. Every comparison
skips the unknown bytes and checks every known one, and a scalar result in the file that the
model reads from unknown bytes is not compared. Each replay prints how many register bytes of
the file it kept unknown for this reason (``measured:`` line), and the final memory comparison
prints how many of the bytes it skipped are not zero in the unit's memory.

Every replay starts from random state. ``dv/bv_run_tests.py`` runs each trace with
``+verilator+rand+reset+2`` and the trace's seed as ``+verilator+seed``, which fills the storage
that reset does not clear, the register file included, with random values. The testbench does
not write the register file.

Seed 1136 was run with the testbench binary of this reference and with one built from the
testbench before it, on the same RTL, in a copy that was not kept. From random state the old
reference reported 11 mismatches, in the final images of ``v0``, ``v1`` and ``v18`` to ``v24`` and
in two pages of ``dst``, each expecting Spike's zeros where the unit held its reset values. From
zeroed state it matched. The new reference matches from random state. It skipped 2,561 bytes of
unknown value in the final memory image, and all 2,561 were not zero in the unit's memory, so
the register file did hold random values.

CI replays the 35 seeds of ``dv/tests/cases/spike_seeds_ci.txt``: ten that mix the integer, mask,
permute and unit-stride classes, three each of ``div``, ``fp``, ``ff``, ``csr``, ``smem``,
``imem``, ``seg`` and ``fred`` alone, and seed 1136 over all 15 classes, whose program spills the
registers that no instruction wrote. Building their traces from scratch takes about 70 s with
2 jobs on a loaded machine, and a replay takes about 1.5 s. ``make regress`` runs the 2,000 seeds of ``dv/tests/cases/spike_seeds_regress.txt`` over all
15 classes and reports the match rate against the 99% target, with one line per failing seed that
gives the instruction and the first mismatch with its expected and seen values. A trace records a
digest of the generator, the converter and the compiler and Spike options, and it is rebuilt only
when that digest changes, so a second run replays only.

An earlier run of ``make regress`` shared the 8 cores with other jobs that kept the load near 20.
With 4 jobs, building the 2,000 traces took 46 min of wall time (about 1.15 CPU seconds per seed),
and replaying them took 24 min (1,480 CPU seconds). A run from scratch therefore needs about 63 CPU
minutes, which is about 16 min on 4 free cores. That figure is derived from the CPU times and was
not measured on an idle machine.

The last run of ``make regress`` built the 2,000 traces with 2 jobs in 31 min (1,863 s, beside other
top-level builds) and replayed them from random state on 3 jobs in 5 min 32 s with the testbench
binary of commit eb9bb7e, on the RTL of commit c4e5af5: all 2,000 match (100.00%). It has not been
repeated on this release's RTL. In 1,993 of the traces the final memory comparison skipped bytes of
unknown value, 1,882,069 in all, and 1,873,372 of those were not zero in the unit's memory. The same
traces from the same random state on the binary of the old reference (the uncommitted copy above)
matched in 33 seeds only. In 1,947 of the 1,967 failures the first mismatch was a register of the
final image holding the unit's reset value where the trace had Spike's zero, and in the other 20 it
was a ``vmv.x.s`` or ``vfmv.f.s`` result read from such a register.

The store-order check compares, per address, the distinct values the unit wrote with the ones
the model wrote in program order. When one of the model's writes has an unknown value, the unit's
value for it can equal its neighbours and merge with them, so the address is checked only from
its last unknown write on: the unit's writes must end with the known ones after it.

``make replay-plants`` checks that the replay reports a wrong trace. It plants each of the
following deliberate test bugs in a copy of a CI trace, runs the copy, and fails unless the
replay prints the named mismatch. The unchanged traces must match. It runs outside CI and takes
about 16 s once the testbench and the CI traces are built. The ``fflags`` row relies on the check
at each completion report. Without it the model only takes each write's value and the end of the
test compares the last one, so a wrong write followed by a later one goes unreported.

.. list-table:: Deliberate test bugs of ``make replay-plants``
   :header-rows: 1
   :widths: 20 45 35

   * - Test bug
     - Change to the copy
     - Report required
   * - Register element
     - Byte 0 of the first result register of an integer ``OPIVV``, ``OPIVX`` or ``OPIVI``
       instruction with ``vl`` above 0 is inverted
     - The model differs from the trace on that register after that instruction
   * - Scalar result
     - Bit 0 of the first ``vmv.x.s``, ``vcpop.m`` or ``vfirst.m`` result is inverted
     - Scalar result expected (trace) differs from the response
   * - ``vxsat`` write
     - The first ``vxsat`` write of a fixed-point instruction is inverted
     - The model's ``vxsat`` differs from the trace after that instruction
   * - ``fflags`` write
     - The lowest clear flag is set in the first ``fflags`` write of an FP instruction
     - The accrued ``fflags`` at that completion report differs from the trace

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - What is checked
   * - Integer and fixed point
     - Every ALU and multiply operation at every SEW and LMUL, masked and unmasked; ``vsmul``, ``vssra``, ``vssrl`` and ``vnclip`` under all four ``vxrm`` modes with ``vxsat`` exact; divide by 9 through ``vmulh`` against integer division on random SEW 32 data
   * - Floating point
     - Every FMA operation, compares, sign ops, classify, conversions (int16 to and from binary32 at SEW 16 included), divide and square root in all five rounding modes with special values and exact flags (unit testbenches against softfloat)
   * - Mask and permute
     - Mask logic, ``vcpop``, ``vfirst``, ``vmsbf``, ``vmsif``, ``vmsof``, ``viota``, ``vid``, scalar moves, slides with ``vstart`` mid-register, whole-register moves
   * - FP conversions and NaN-boxing
     - The six conversions between int16 and binary32 at SEW 16 and the same six at SEW 32, in all five rounding modes with ties, range ends and special values, exact ``fflags``, masks, tails, ``vstart`` and LMUL 1/4 to 4; the forms that need Zvfh at SEW 16 and 8 trap; ``.vf`` scalars and ``vfmv.s.f`` at SEW 32 that are not NaN-boxed read as the canonical NaN (``top:fpconv16``, ``top:fpconv32``, ``top:fpconv16_trap``, ``top:nanbox``, FP conversion and NaN-boxing vectors, above)
   * - FP reductions
     - All six FP reductions at binary32 and binary64 (``vfwredusum`` and ``vfwredosum`` from binary32), masked and unmasked, every LMUL, all five rounding modes, with NaNs, infinities, signed zeros, subnormals, overflow and cancellation, against SoftFloat in the tree order or element order with exact ``fflags``; ``vl`` 0 writes nothing and a nonzero ``vstart`` raises cause 2 (``top:fred``); the DR-9 case and the random ``vfredusum`` and ``vfwredusum`` vectors (``top:dr9``)
   * - Memory
     - Unit-stride at every EEW with misaligned bases, page crossing, faults on element 0 and later elements, masked-off faulting pages, back-pressure, reordering, error responses
   * - Chaining
     - A consumer reads an EG in its producer's write cycle; a ``vsetvli`` that changes SEW between chained instructions; ``v0`` hazards; a ``vadd.vv`` and a store queued right behind a unit-stride load (``top:chain_lsu``), a mask instruction (``top:chain_mask``) and a permute instruction (``top:chain_perm``), below
   * - Forwarded chained reads
     - Interrupts swept over the announce cycles of forwarded multiplier and ALU writes with resumed runs (``top:karev_abort``); a fault on an older load that flushes a forwarding chain (``top:karev_fault``); masked, tail-undisturbed, prestart, narrowing, compare, widening and extension results read by chained ALU and multiplier consumers (``top:karev_partial``); ALU, multiplier, FPU and LSU writes on one bank pair under interrupts (``top:karev_bank``); a multiplier and an ALU write of one EG back to back, read by the multiplier, the FPU and a store (``top:karev_waw``); a load that meets a stream of ALU and multiplier writes on its banks and is then overwritten by a younger ALU write, under interrupts (``top:karev_starve``); a load overwritten by a younger ALU or multiplier write while multiplier writes hold its banks (``top:karev_load_waw``); ``v0`` written in full by the ALU ahead of masked readers (``top:karev_v0``). Each runs 440 to 3,900 cycles, about a second
   * - Traps and interrupts
     - Precise faults with younger work in flight, abort at random points with ``quiesced_o`` within 96 cycles, resumed runs equal to unbroken runs; LMUL 8 ``vfredosum`` and ``vfwredosum`` aborted in flight, restarted from element 0 with no flags reported below ``vstart`` (``top:intr_fred``); an LMUL 8 ``vle32.v`` at a 30-cycle memory with nine dependent one-EG mask and permute instructions behind it, aborted 0 to 47 cycles after the last issue, with ``quiesced_o`` within 96 cycles (``top:intr_mask_chain``); sixteen one-EG stores, with an LMUL 8 store across a page in front of them in odd rounds and behind them in every fourth round, held by the eight write slots while B answers 30 cycles after WLAST, aborted 0 to 78 cycles after the last store (``top:intr_store_run``)
   * - Corner cases
     - ``vl`` 0 and ``vstart`` at or past ``vl``; tail and mask agnostic against undisturbed; fault-only-first on element 0 against a later element; a segment load split across a page; ``vrgather`` with out-of-range indices
   * - Quiesce with writes and reads on their way
     - An LMUL 8 ``vse32.v`` whose AW and W (or W only) the interconnect holds from before the AW, with ``abort_req_i`` 1, 4 or 12 cycles after its commit response. ``quiesced_o`` must stay low until the AW and all 16 beats have left, and ``abort_req_i`` is held 40 cycles past ``quiesced_o`` (``top:drain_aw_held``). The same with ``abort_req_i`` held 400 cycles and a reset of the unit alone once ``quiesced_o`` is high and nothing is outstanding or offered, after which scalar loads and a vector load must find the stored data (``top:drain_reset``). A ``vsseg3e16.v`` of ``vl`` 40 from 32 bytes below a page with B 30 cycles after WLAST, aborted 1 to 36 cycles after its 16th AW, where every field of the segments below the reported ``vstart`` must be in memory when ``quiesced_o`` rises (``top:drain_seg``). A ``vsuxei32.v`` on 32 pages and a ``vsse32.v`` by 300 bytes behind it against a TLB answering in 30 cycles, aborted 1 to 591 cycles after the first translation request (``top:drain_xlat``). These three hold ``abort_req_i`` for 40 cycles past ``quiesced_o`` so that a B or translation response arrives while both are high, and the environment's quiesce rule applies. The sweeps must hit a store interrupted with eight writes or four translations outstanding, and resumed runs must equal the unbroken run. An LMUL 8 ``vdivu.vx`` with a masked ``vluxei32.v`` and two masked ``vle32.v`` behind it, the indexed load first or last (or a single load of one element, so that one AR is left to send), with ARREADY held low from before the first AR until 120 cycles after ``abort_req_i``, which comes 1 to 40 cycles after the first AR, and ``abort_req_i`` held 400 cycles past ``quiesced_o``. While ``abort_req_i`` and ``quiesced_o`` are both high, no AW or W may be offered, and an AR or translation request only if it was offered when ``quiesced_o`` rose, unchanged until its handshake. Every AR must keep its payload until taken. Once the R data of that AR has returned, the loads' bytes are rewritten before the resume, so stale data in a register or in a resumed load shows in the comparison. The last of the six cases of each round resets the unit alone once nothing is outstanding or offered, and an indexed load, a unit-stride load and two stores must then run correctly (``top:drain_ar_held``, seeds 1 and 2). The sweep must reach an abort with an AR waiting and ``quiesced_o`` with an AR offered.
   * - Reset
     - Reset alone, reset in mid-traffic with the models reset too, and the first instruction after each reset, by the release rule of the interface specification (Reset). Every valid and ready output must be low from the assertion of ``rst_ni``, before the next clock edge, until the edge after which ``issue_ready_o`` may rise. ``issue_ready_o`` must be high in the cycle after that edge, and the first instruction must be taken in that cycle. The testbench samples the ports after every rising edge and after the core's stimulus at every falling edge, and it also checks the cycle of the core's first offer. ``top:reset_first`` releases an idle reset with the instruction offered from the release cycle, then a second one with the instruction offered exactly in the first cycle ``issue_ready_o`` may be high. ``top:reset_mid_first`` offers in that cycle after a reset in mid-traffic, and ``top:reset_alone_first`` and ``top:reset_quiesced`` after a reset of the unit alone, while the TLB and AXI models keep running with their checks (after traffic, and while ``abort_req_i`` and ``quiesced_o`` are high over an aborted LMUL 8 ``vdivu.vv``, with ``vxrm`` and ``vxsat`` set before). ``top:reset_mid`` and ``top:reset_alone`` (the quiet unit and its models after traffic) offer from the cycle after the first edge, so the instruction is held until taken. Each reads the reset state in the CSRs first. ``top:lrev_reset_err`` and ``top:qrev_reset`` check their resets the same way, with both kinds of offer. The power-on reset of the other tests is not checked this way
   * - Performance
     - Kernel A within 12 cycles of the load's last R beat; Kernel B at 0.9 FMA EGs per cycle; back-to-back one-EG mask logic instructions, slides, the two interleaved, and mask logic interleaved with ``vslideup.vx`` and ``vslidedown.vx``, on independent registers, at one EG per cycle between the first and last completion reports (``top:short_stream``); streams of sixteen unit-stride stores of 1, 2 and 4 EGs with AW, W and B never stalled at one W beat per cycle, so that stores of n beats start n cycles apart (``top:store_rate``), also when all sixteen store ``v8`` at LMUL 8 (``top:drain_store_rate``); masked ``vcpop.m`` and ``vfirst.m``, ``vcpop.m`` of ``v0``, ``vmv.x.s`` of a masked ``vadd.vv`` result and of the data of an unfinished LMUL 8 store, all behind a ``vse32.v v0`` or ``vsm.v v0`` that two LMUL 8 stores keep from finishing while WREADY is low, must respond within the 200 cycles that WREADY stays low, and a younger writer of ``v0`` must leave the stored bytes unchanged. The same test puts a ``vsse32.v``, ``vsuxei32.v`` or ``vsseg3e32.v`` of ``v8`` with six single-beat pieces behind a ``vse32.v`` of 1 to 16 beats while WREADY is low. When that store commits while WREADY is low, a ``vadd.vv`` of ``v8`` and ``v13`` (whose EGs share the banks of ``v8``), a ``vslide1down.vx`` of a data register and ``vmv.x.s`` of the data registers, ``v13`` and both results must respond before WREADY returns, and a younger writer of ``v8`` must leave the stored bytes unchanged. Each of the three sweeps must also reach rounds in which the write path fills before the store's last piece. The store then responds only after WREADY returns, and younger instructions cannot respond before it, so there the test prints their answer times only (``top:drain_store_read``); the idle AR or AW cycles between two element-path accesses in a row (``top:mem_elem_gap``, below)
   * - Read errors on loads
     - SLVERR on each of the 16 beats of an LMUL 8 ``vle32.v``, with nothing, an LMUL 8 ``vdivu.vv`` of ``vl`` 1 to 64 or an older ``vlse32.v`` that page-faults after 13 reads in front, so that the error arrives before, at and after the load commits. Each load gets exactly one response of its own. Either it is a load access fault at the first element of the failing beat with ``tval`` at that beat, no syndrome latched and no register element at or past ``vstart`` written (the core stores the register group after the trap, before it restores ``vstart``), or it is committed with ``bus_err_irq_o`` raised, ``vbuserr`` holding the beat's physical address and the data written as returned. A load still without its commit response 64 cycles after its failing beat must take the precise fault, and an error on a copy flushed by the older trap must be dropped (``top:dr16_rd_err``). Two beats of one LMUL 8 ``vle32.v`` that crosses a page fail, one on each page, and the memory model holds the lower one (SLVERR) back by 24, 80 or 200 cycles, so it arrives after the higher one (DECERR). An LMUL 8 ``vdivu.vv`` of large quotients in front keeps the load uncommitted. The load must take exactly one load access fault, at the first element with a byte in the lower beat and with ``tval`` at that element's first byte in the beat, and raise no bus-error interrupt. The base is 32-byte aligned or 2 bytes past, so that an element can straddle the beats. A case fails unless the lower beat's error came after the higher one's and the divide committed more than four cycles after the higher one, because otherwise either answer is allowed (``top:dr73_rd_err_order``)
   * - Flush by age
     - A load that page-faults (on element 0 or 3, TLB answering in 1 to 12 cycles), an illegal instruction behind 0 to 5 others (with and without issue gaps) and an abort 0 to 19 cycles after the last issue over an uncommitted ``vdivu.vv``, each followed by seven in-place ALU, multiplier, mask and permute instructions and a store of their result, so that a younger instruction is dispatched in the cycle of the flush. A flushed instruction that wrote, answered or ran twice changes the registers, the stored bytes or the response order; the resumed run must equal the unbroken run (``top:dr18_flush``). An abort while every tag is committed, with a committed load at the head and 11 to 16 ``vsetvli`` behind it, so that the window is full in some rounds (``top:tmrev_full_abort``)
   * - Register-file banks
     - A load of ``v17`` landing at 24 to 39 cycles of memory latency into back-to-back multiplier writes of ``v5`` and ALU writes of ``v10``, in phase and one cycle apart, so that a load write, a reserved multiplier write and an ALU write meet on one bank in one cycle, with chained readers of ``v17`` in the ALU, the multiplier and a store (``top:tmrev_bank``)
   * - Write-through hops
     - A chained read behind every whole-EG writer (LSU load, FMA, multiplier, mask unit, one-EG slides) timed from the load's last R handshake to the store's WLAST, Kernel A with the load's last EGs meeting the multiplier's writes in one bank, masked writes of two units meeting in one bank with chained readers, and two writers of one EG behind a reserved write (``top:rf_hop_lsu``, ``top:rf_hop_fma``, ``top:rf_hop_mask``, ``top:rf_hop_perm``, ``top:rf_ra1``, ``top:rf_ra2``, ``top:rf_ra3``, Chained reads from the write-through, below)
   * - Read errors with write permission
     - SLVERR on each beat of an LMUL 8 ``vle32.v`` that is the oldest uncommitted instruction behind a committed LMUL 8 ``vfredusum.vs``, whose charge of 70 keeps the load from committing while its EGs are written as the beats come, at 8 and 16 cycles of memory and from a base 4 bytes into a beat. Every case must take the precise load access fault, with nothing at or past ``vstart`` written, no syndrome and no interrupt (``top:lrev_wperm_err``). The same for a ``vle8.v v0`` whose fault lies inside an EG, with a masked store under ``v0`` after the trap (``top:lrev_v0_err``). A ``vle32ff.v`` with SLVERR on beats 0 to 15 behind that reduction or an LMUL 8 ``vdivu.vv`` must trap on beat 0 and otherwise commit with ``vl`` trimmed to the first element of the beat, which ``csrr vl`` and a younger ``vadd.vv`` show (``top:lrev_fof_err``). Two failing beats of one page-crossing load, the higher one returned first because memory serves the second burst ahead of the first, must fault at the lower one (``top:lrev_two_err``). Aborts 0 to 44 cycles after such a load (``top:lrev_wperm_abort``), and resets 1 to 7 cycles after a failing beat followed by loads and a store offered in the first cycle ``issue_ready_o`` may be high (``top:lrev_reset_err``)
   * - Element-path look-ahead
     - Two element-path loads in a row at a 20 or 40-cycle TLB, the older touching two pages and page-faulting on the second, the younger (strided or indexed) with a page per element, so that the younger is flushed with translations outstanding and the re-sent loads translate before those are answered; aborts 0 to 150 cycles into the same pair at a 120-cycle TLB; two strided stores whose older one faults during the younger's probe pass. At most four translations may be outstanding, flushed ones included, and the results must equal the unbroken run. The TLB model answers every request outstanding when an exception response is first offered or ``abort_req_i`` has risen, and every request taken from then until the next issue, with a page that nothing maps and no fault, so a response taken for the wrong request sends an access there, which fails the test. Both kinds of flush must have had such responses to discard (``top:lrev_xlat_flush``). A scalar store between two element-path loads to a byte that the younger one reads, drained 3, 15 or 40 cycles after it retires (``top:lrev_lookahead_order``). A read error on the younger load of such a pair whose older load page-faults, kept only for the flushed copy's reads, which must not fault the copy sent again (``top:lrev_lookahead_err``)
   * - Cross-lane port under abort
     - Aborts 0 to 45 cycles after a committed LMUL 8 load and a ``vcompress.vm`` that reads it (charges 48 and 22 of 72) at SEW 8 and 32, with one-EG mask and slide instructions behind them, within 96 cycles and with resumed runs equal to the unbroken run (``top:lrev_compress_intr``). Aborts right behind a committed LMUL 8 ``vfredusum.vs`` at SEW 32 (charged 70), and one at SEW 64 with a one-EG ``vmand.mm`` or masked ``vmsbf.m`` that reads its result (72 together), within 96 cycles (``top:lrev_fred_budget``)
   * - Hangs
     - Every test has a cycle watchdog (no issue, response or retired item for 20,000 cycles, or the test's cycle limit). When it fires, the testbench prints the oldest instruction without a completion report and every instruction without a commit response, oldest first, with the program item, the instruction bits and their disassembly and the cycle of the issue handshake (the ports carry no tag), then the abort, quiesce, AXI and translation state at the ports

Chained reads of variable-latency writers
-----------------------------------------

Each case of these tests starts from a quiet unit and queues a producer, a ``vadd.vv v24`` that
reads its destination, and a store of ``v24``, with nothing between them. The register file and
the stored bytes are compared with the reference model after every case. By the chained hop
timing of the architecture, a consumer of an LSU, mask or permute result is granted a cycle after
the producer's announce, because those writers are granted in the announce cycle, so an ALU
consumer writes three cycles after its producer. The ``vadd.vv`` completion report must therefore
follow the producer's within 5 cycles (the hop and 2 cycles for the reporting paths of two units,
which the specification does not fix). Behind a producer that publishes its destination when it
finishes, the ``vadd.vv`` then reads one EG per cycle, and each EG after the first adds a cycle to
that limit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What is checked
   * - ``top:chain_lsu``
     - ``vle8`` to ``vle64`` at LMUL 1 to 8 (2 to 16 EGs, one with a partial last EG) against a fixed 30-cycle memory, whose beats stream, and against 2 to 12-cycle memories that present an R beat in only 20% or 35% of the cycles, so that the consumer waits for every EG
   * - ``top:chain_mask``
     - ``vid.v`` and ``viota.m`` at SEW 8, 32 and 64 and LMUL 1 to 8, and ``vmand.mm``, ``vmxor.mm`` and ``vmsbf.m`` on 400 or 512 mask bits, read as SEW 8 data after a ``vsetvli``. Each runs once with the store alone behind it and once with the ``vadd.vv`` between
   * - ``top:chain_perm``
     - The same pairs for ``vcompress.vm`` keeping every element (each EG is written as it fills) at LMUL 1 to 8, and for ``vcompress.vm`` with a random mask, ``vslidedown.vi``, ``vslideup.vx`` and ``vmv.s.x``, whose destination or tail is published when they finish

The tests also print the cycles from a load's last R handshake to the store's last WLAST, and the
cycles a ``vadd.vv`` adds to the store's last WLAST against the same case without it. These are
not checked, because the store shares the LSU's one query slot with the load's write-back and its
reads meet the ALU's on the banks, and the specification bounds neither.

The cover points ``c_chained_read_lsu``, ``c_chained_read_mask`` and ``c_chained_read_perm`` count
a read granted in the cycle the producer's write is announced. These tests place a consumer at the
earliest cycle the specification allows, so they aim at those points, one test each, and
``make coverage`` sees all three hit.

Chained reads from the write-through
------------------------------------

Every writer of whole EGs (ALU, multiplier, FMA, LSU loads, mask and permute results) serves a
chained read from the register file's write-through, so a consumer reads an EG in the cycle its
producer writes it, and the hop from the producer's write to the consumer's write of the
dependent EG is the consumer's own read-to-write latency (the commit charges of the
architecture: ALU 2, multiplier 4, FMA 6, mask and permute 4). The testbench sees no write port
inside the unit, so these tests time each hop at the ports. Each case starts from a quiet unit
with a load from a fixed 30-cycle memory, whose beats stream, and ends with a store, and the
figure is the number of cycles from the load's last R handshake to the store's WLAST handshake.
The load writes an EG three cycles after its beat's R handshake and the store sends a beat two
cycles after it read the EG, so the limit is 5 plus the hops of the chain. A hop served through
the bank arbiter instead costs one cycle more. Each chain with a producer under test also has a
reference chain in the same test, the load followed by the same ``vadd.vv`` and store, and the
producer may add at most its own hop to it, which takes the load's and the store's own cycles
out of the comparison. A store that follows a load in the LSU starts reading only when the load's
write-back is over, which the specification does not bound, so these chains stay within two EGs,
where the store keeps up, and Kernel A covers longer ones. The stored bytes and the registers are
compared with the reference model after every case.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What is checked
   * - ``top:rf_hop_lsu``
     - ``vle8`` to ``vle64`` of one and two EGs with ``vadd.vv`` or ``vadd.vx`` and a store of its result behind them, at most 7 cycles
   * - ``top:rf_hop_fma``
     - ``vfmul.vf``, ``vfmul.vv``, ``vfmacc.vv`` and ``vmul.vv`` between the load and the ``vadd.vv`` on one and two EGs, on small whole numbers so that the FP results are exact. No two writes of a chain meet in a bank. ``vfmacc.vv`` also reads its accumulator from the bank that the load writes, which costs nothing only when its chained read takes the write-through. At most 13 cycles (11 for ``vmul.vv``), and at most 6 (4) added to the reference
   * - ``top:rf_hop_mask``
     - ``vmand.mm``, ``vmxor.mm`` and ``vmsbf.m`` on 256 and 512 bits of a ``vle8.v`` result, read by the ``vadd.vv`` as SEW 8 data. At most 11 cycles and 4 added to the reference
   * - ``top:rf_hop_perm``
     - ``vslidedown.vi``, ``vslidedown.vx``, ``vslide1down.vx``, ``vslide1up.vx`` and ``vslideup.vx`` by 0 on one EG at SEW 8 and 32. A slide publishes its destination when it finishes, so only a one-EG slide has its write chained at once. At most 11 cycles and 4 added to the reference
   * - ``top:rf_ra1``
     - Kernel A with eight sets of groups. In four of them the load's EG j + 4 and the product's EG j share a bank for every j, as in the plain kernel, in two EG j + 6, and in two the load's last EGs meet the product three or five EGs back, so that the load's last writes meet the multiplier's reserved writes whatever the hop. At most 12 cycles each
   * - ``top:rf_ra2``
     - A masked, mask-undisturbed ``vadd.vv v8`` or ``vmul.vv v8`` chained on one load, and a masked ``vle32.v v22`` (same banks as ``v8``) whose burst is moved from three cycles ahead to six behind, so that the two write one bank in one cycle in some rounds. ``v8`` and ``v22`` are read at once by chained stores and by masked ``vor.vv`` and ``vxor.vv``. Then the same with an unmasked ``vadd.vv v8`` cut by ``vl`` and a ``vle8.v v0`` cut by ``vl``, followed by a store of ``v0`` and by masked instructions that use both the new and the kept bits of ``v0``
   * - ``top:rf_ra3``
     - ``vfmacc.vv v20`` at LMUL 4 chained on one load, a masked ``vadd.vv v8`` chained on a second load that is moved from four cycles ahead to four behind, so that each EG of ``v20`` meets the ``vadd.vv`` write in turn, and then ``vle32.v v8`` or an unmasked ``vxor.vv v8``, which writes the same EG as soon as the ``vadd.vv`` announce allows. ``v8`` must end with the second writer's data, and a chained ``vadd.vv`` and a store read it

``top:rf_ra2`` and ``top:rf_ra3`` move the memory bursts against each other because the ports do
not show which cycle a bank write takes. They cover every phase of the meeting from the plan's
timing, with room on both sides for a hop that differs by a cycle or two.

Memory corner tests
-------------------

These top-level tests take their expected values from the reference model. In the model a
strided, indexed or segment load also faults on a beat that the AXI memory model will answer with
SLVERR or DECERR, as a load access fault at the first active element touching that beat. On the
current design they run for about 12,400 (``top:mem_seg_page``), 5,000 (``top:mem_fof``), 2,300
(``top:mem_idx_resume``), 1,400 (``top:mem_axi_err``) and 1,100 (``top:mem_probe``) cycles.

The rate tests measure the element path at the AXI and translation ports. Each places its loads
on pages that nothing else in the test touches and counts the handshakes on those pages, so the
register setup and the result stores do not enter the figures. Every field in them lies inside
one beat, so each takes exactly one read. They run for 320 to 570 cycles each.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What is checked
   * - ``top:mem_seg_page``
     - Segment loads and stores with 2 to 8 fields at every EEW, unit-stride, strided (positive and negative stride) and indexed, with one segment split across a 4 KiB page inside a field, at a field boundary and at a segment boundary; then a page fault and an access fault on the second page, which trap at the split segment and resume
   * - ``top:mem_fof``
     - Fault-only-first loads at every EEW: a fault on element 0 traps and resumes, a fault on a later element (also one that straddles into the page) trims ``vl``; segment forms with the fault in a later field of segment 0 (trap) and in segment ``k`` (trim to ``k``); element 0 masked off with a fault on element 1, which trims instead of trapping. ``vl`` is read after each
   * - ``top:mem_probe``
     - Strided, indexed and segment stores with one page per element whose last element faults (also a negative stride, a masked store and a last element that straddles into the faulting page). At the ports no W beat may leave before the faulting translation has answered, no element-path burst may be longer than one beat, and the faulting element must still hold its old bytes when the exception response is taken. The resumed run must equal the unbroken run
   * - ``top:mem_idx_resume``
     - Indexed loads, ordered and unordered, with index EEW 16 to 64, one page per element in shuffled order, some elements straddling two pages, segments of two fields, page and access faults on three random element pages and aborts at a 30-cycle memory latency; the resumed run must equal the unbroken run
   * - ``top:mem_rate_stride``
     - A strided load at SEW 16 and LMUL 8 (``vl`` 256, stride 12 bytes, one page) against a 4-cycle memory must send its 256 reads on 256 consecutive cycles, one element per cycle
   * - ``top:mem_rate_index``
     - The same for an unordered indexed load at SEW 16 and LMUL 4 (``vl`` 128, 16-bit offsets inside one page)
   * - ``top:mem_rate_seg``
     - The same for a unit-stride segment load of three fields at SEW 16 and LMUL 2 (``vl`` 64, 192 field reads)
   * - ``top:mem_reads_out``
     - A strided load at SEW 64 and LMUL 8 against a 30-cycle memory must have 16 reads outstanding at its peak
   * - ``top:mem_xlat_out``
     - An indexed load of 16 elements on 16 pages in shuffled order against a 10-cycle TLB must have four translation requests outstanding at its peak
   * - ``top:mem_elem_overlap``
     - Two strided loads in a row against a 30-cycle memory: the second must send its first AR before the last R beat of the first
   * - ``top:mem_elem_gap``
     - The same pair, then pairs of strided, indexed and segment loads and of the same stores (64 single-beat accesses each, TLB answering in 2 cycles) at 8 and 30 cycles of memory latency. Between two loads at most two AR cycles may idle, counted from the older's last AR to the younger's first, besides the cycles that start with all 16 read IDs in use. Between two stores at most two AW cycles may idle, counted from the older's last AW to the younger's first
   * - ``top:mem_axi_err``
     - SLVERR and DECERR on a beat of a strided, indexed and segment load (also on the second half of a split element, and on a beat shared by two elements) give a precise load access fault at that element with ``tval`` at the element's first byte in the failing beat, a segment fault-only-first load trims ``vl`` on such an error past segment 0 and traps on one in segment 0, a failing beat touched only by a masked-off element is never read, and none of these sets ``vbuserr``. A read error on a unit-stride load, which is committed before its data returns, raises ``bus_err_irq_o`` and latches the failing beat's physical address, and a write of ``vbuserr`` clears it

The LSU testbench also runs stores that send nothing (``vl`` 0, ``vstart`` at ``vl``, every
element masked off, empty mask stores) between plain stores and loads, and a store that must send
its W beats before the data of an older load of other bytes returns from a 200-cycle memory. It
checks that streams of 48 unit-stride stores of 1, 2 and 4 EGs, with B responses after 2 cycles,
move one W beat per cycle, and ``unit:lsu_stream`` runs only its streaming phases. It also
draws strided, indexed and segment accesses and checks them against its element-path reference
(addresses and register layout, faults per segment, precise read errors on beats that always
fail), which is on through ``ElemPath`` in its file list. Its commit model aborts the oldest
uncommitted instruction at random. When that instruction finishes before its boundary, the model
commits it and flushes every younger one, as after an interrupted report, because the
specification flushes them in both cases. A register mismatch at an interrupt prints the
instruction, the abort cycle and every differing element with its reference and old bytes, and
``+trace_axi`` prints the translation and AXI read traffic. Its element-path store streams (four
``vsse32.v``, four ``vsoxei32.v`` and four ``vsseg3e16.v`` in a row) hand on write permission two
cycles after a store's completion report, as ``bv_commit`` does, and fail when the second store of a stream
finds more than two idle AW cycles or when no store sends its first W beat in the cycle it is
started. With WREADY held low for 500 cycles behind two ``vse32.v`` of 16 EGs and behind two
``vsseg3e16.v``, and AWREADY held low behind eight one-EG ``vse32.v``, it fails when a store data
read request stays up for two cycles while the memory interface has no AW or W room. The memory interface
testbench resets the unit with the LROB full, then checks that the LROB accepts reads up to its
64 slots while the LSU takes no beat and delivers every accepted beat, and it stops kills while
draining so that every live beat must come out.

Seed sweeps
-----------

CI runs each random top-level test on its own seed and on the extra seeds listed in
``dv/tests/ci.list``. Wider sweeps run outside CI on one ``tb_top`` binary, with the arguments of
the test's row and ``+SEED=<n> +verilator+seed+<n>``, three runs at a time. A run passes when the
testbench's closing line counts no failed check, and a crash or a wall-clock time-out counts as a
failure.

The last sweep used the ``tb_top`` binary of the top-level tests of commit d7b4f06, built from the
RTL of that commit, and has not been repeated on this release's RTL. An earlier sweep of the same
seeds on the RTL of commit ef1a6f5, with the binary of commit 836f2fe, passed every run as well.

.. list-table:: Seeds 1 to 100 on the RTL of commit d7b4f06
   :header-rows: 1
   :widths: 30 20 20 30

   * - Test
     - Seeds run
     - Passed
     - Mean wall time per run
   * - ``top:intr_latency``
     - 100
     - 100
     - 12.1 s
   * - ``top:mem_idx_resume``
     - 100
     - 100
     - 0.6 s
   * - ``top:fault_resume``
     - 100
     - 100
     - 2.3 s
   * - ``top:qrev_units``
     - 100
     - 100
     - 1.1 s
   * - ``top:random``
     - 100
     - 100
     - 2.4 s
   * - ``top:axi_stress``
     - 100
     - 100
     - 7.6 s

No seed failed in either sweep, so neither added a row to ``dv/tests/ci.list``. Each took 14 to
17 minutes for its 600 runs on a machine shared with other builds.

Because no seed failed, the watchdog's dump was checked on runs cut short with
``+MAX_CYCLES=<n>``, on the binary of commit 0877fdc. ``top:intr_latency`` with seed 4, stopped at
cycle 20,000, listed all 22 instructions without a commit response, oldest first, each with its
program item, bits, disassembly and issue cycle, and then the port state. ``top:random`` with
seed 3, stopped at cycle 3,000, also named the oldest committed instruction without a completion
report.

Cover points
------------

The cover points are SVA ``cover property`` statements in ``dv/coverage/bv_cov_points.sv``,
which ``tb_top`` instantiates. The module watches the unit's ports and keeps its own small
state: the instructions sent and not yet answered, the committed ones not yet reported, the
``vtype`` and ``vxrm`` left by committed instructions, and the translation requests and AXI
bursts in flight. It never looks inside the RTL. The chained read is the exception, because it
shows only inside the register-file arbiter, so its statements sit in the assertion section at
the end of ``bv_vrf``. Each bin is one named statement, because Verilator folds the statements
of a generate loop into one count.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Cover point
     - Bins
     - Cover properties
   * - Instruction class issued
     - ALU, multiply, divide, FP, mask, permute, unit-stride, whole-register, strided, indexed, segment, CSR, ``vsetvl``, each at an issue transfer
     - ``c_class_*``
   * - SEW x LMUL
     - 8, 16, 32, 64 crossed with 1/8 to 8 where legal (22 bins), at the committed response of a vector instruction under that ``vtype``
     - ``c_sew*``
   * - Policy
     - ``vta`` x ``vma`` x masked, at the committed response of a vector instruction
     - ``c_tu_*``, ``c_ta_*``
   * - Commit response status
     - committed, exception with cause 2, 5, 7, 13 and 15, interrupted
     - ``c_rsp_*``
   * - Chained read
     - a read granted to a younger tag in the cycle its producer announces a write of that EG (a fixed-latency write, or a granted variable write), for each producing unit
     - ``c_chained_read_*`` (in ``bv_vrf``)
   * - Abort timing
     - ``abort_req_i`` rising with no instruction unanswered, the interrupted instruction in each of the six units, ``abort_req_i`` rising with a translation request outstanding
     - ``c_abort_*``
   * - AXI
     - read beats out of ID order, AW, W and AR stalled, SLVERR, DECERR, 8 writes outstanding, 16 reads outstanding
     - ``c_axi_*``
   * - ``vxrm``
     - each mode with and without saturation, at the completion report of a fixed-point instruction
     - ``c_vxrm_*``

Code coverage
-------------

``make coverage`` runs the tests of ``make test`` with every testbench built with Verilator's
``--coverage-line`` and ``--coverage-user``, and gives each run its own data file in
``build/coverage/tests``. The counters sit in the RTL only, because ``dv/coverage/bv_cov.vlt``
turns them off in the testbench files, whose classes would otherwise carry most of them. The
instrumented model is compiled at ``-O1`` (``-O0`` for the code that runs once) with its
functions split at 2,000 statements. At the default ``-Os`` with the testbench instrumented too,
the top-level build had not finished after 68 minutes.

``dv/coverage/bv_coverage.py`` then merges the files with ``verilator_coverage --write``, keeps
the points in ``rtl/``, adds up the instances of a module into one count per source point, drops
the excluded points and takes the figures from the summary of ``verilator_coverage
--annotate``. A line point is a statement block or a case item, and a branch point is one arm of
an ``if`` or of a ``?:``. The cover properties are those of ``dv/coverage/bv_cov_points.sv`` and
those in the assertion sections of the RTL. The annotated sources and a per-file list, lowest
first, are written to ``build/coverage``. A failing test does not stop the figures. They are taken
from the data files that the runs wrote, and the target fails after them.

The target fails below 90% of line points, below 90% of branch points, when a cover property
was never hit, and when a row of the cover-point table has no cover property, unless the
shortfall is named in the Coverage shortfalls table of the known issues. It also fails when an
exclusion matches no point, so the list cannot go stale.

Exclusions live in ``dv/coverage/bv_cov_exclusions.tsv``, one per line with the file, a pattern
of the source line and the reason. Only code that no correct run can reach is excluded:
assertion actions and assertion-only state, the defaults of full cases, and the like. Code is
never excluded because no test reaches it.

The figures of the last ``make coverage`` run are in the README (Measured results). The cost of
the instrumented build was measured on commit 412d024, in a run that shared the 8 cores with
other top-level builds and tests (load average 16 to 22) and took 20 min 45 s with the Spike
traces already built. The instrumented top-level build took 1,054 s (13 s elaboration, 341 s
conversion, 651 s C++ compile on 3 jobs, beside the unit builds). Verilator itself peaked at
1.06 GB, and with its three compiler processes the build peaked at 4.4 GB (sampled every 5 s).
No single process of the run passed 1.4 GB.

Verilator 5.052 never counts a case item that leaves a function with ``return``. We checked
this on a small module, in which a function called from an ``assign`` and from an
``always_comb`` with every selector value showed zero on each of its three items. The rounding
functions ``round_up`` of the FP units and the operand and latency selects of ``bv_fma_lane``,
``bv_perm_gather``, ``bv_perm_fred`` and ``bv_vrf`` give 42 such line points. The tests reach
them, but they are not excluded, because they are reachable code.

R and B have no cover point for a stall, because they are never stalled. A read is accepted
only with its read ID and LROB slots free, and a B response only moves a count, so ``bv_mem_if``
holds ``r_ready`` and ``b_ready`` high once its ports are open after reset (interface
specification, AXI4 usage). The assertion ``a_r_b_ready`` at the end of ``bv_mem_if`` checks this
in every such cycle, in every test that builds the memory interface, and the formal harness of
the memory interface checks it too. The memory models still stall AR, AW and W
(``c_axi_ar_stall``, ``c_axi_aw_stall``, ``c_axi_w_stall``).

The LSU testbench feeds the LSU from copies of its checker's instruction window and of ``v0``
taken at the falling edge. The checker updates both with blocking assignments at the rising edge,
so a direct connection would let the order in which Verilator runs those processes decide what
the LSU sees, and the coverage counters change that order.

Protocol models
---------------

Two Murphi models check the commit, abort, flush and translation rules at the smallest sizes at
which requests collide. ``model/bv_protocol.m`` holds the messages between the core and the unit
(four instructions, a two-tag window, two translation requests). ``model/bv_commit_pipe.m`` steps
the commit window cycle by cycle (four instructions, three tags, two elements per register). Each
file states at its head what it leaves out. ``make model`` runs both with rumur; the last run
explored 5,885,114 and 3,234,539 states with no error. Every ``cover`` statement in them was hit.

Each counterexample found while the rules were settled is covered by a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 8 52 20

   * - Case
     - Counterexample without the rule
     - Test
   * - P1
     - A slow scalar load, then a vector store to the same word sent before the load had its data: the store wins
     - core model rule, ``top:dr7``
   * - P2
     - A load counted done at its last R beat, then aborted before commit: a younger scalar store drains early
     - ``top:rev2``
   * - P3
     - ``st_cnt`` counting only drained stores: a load reads before an older scalar store drains
     - ``top:rev3``
   * - P4
     - No rollback of the core's sent counts after an abort: the re-sent store and load wait on each other
     - ``top:rev2``
   * - P5
     - No discard of translation responses after an abort: a stale response is matched to a new request
     - ``top:dr12``
   * - P6
     - An issue accepted while an exception response waits: a response for a flushed instruction
     - ``top:dr2``
   * - P7
     - Translation requests out of program order: a response matched to the wrong request
     - ``top:dr12``, ``unit:lsu``
   * - C1
     - Committed ``vl`` not updated by a fault-only-first commit
     - ``top:rev1``, ``unit:ctrl``
   * - C2
     - Committed ``vstart`` not cleared by later commits
     - ``top:fault_resume``, ``unit:ctrl``
   * - C3
     - No reload of decode state on a flush
     - ``top:dr1``
   * - C4
     - An abort that finds only committed tags and a non-empty queue: no response and no ``quiesced_o``
     - ``top:rev5``, ``unit:ctrl``

Formal proofs
-------------

``make formal`` checks the three invariants of the requirements with SymbiYosys, each on the
unit that owns it, at the reduced configuration (``BvReducedCfg``: VLEN 128, two lanes, a
128-bit AXI port, 16 tags). The read path of the memory interface is proved at a smaller setting
of the same configuration fields, where requests collide within a few cycles: 8 LROB slots
(``LrobDepth``), 4 read IDs (``MaxReads``) and 4 tags (``Window``), with the LSU asking for
bursts of 1 to 4 beats. The RTL is the same, and only the parameters change. A harness in
``formal/`` instantiates the unit, drives every input
freely, and masks the inputs with the protocol of the neighbouring units as the interface
specification and the architecture document give it, so the same harness also runs under random
stimulus. Yosys reads
the unit and the harness with ``read_slang``. Each invariant is a clocked assertion of one
expression under ``FORMAL`` and a concurrent assertion otherwise, and the unit's own assertions
are compiled out of the proofs.

The harnesses watch one arbitrary object rather than all of them. The watched tag and EG, and
the unit whose answers the ``sb`` job checks, are inputs that the prover may choose but must hold
for the whole trace, and the watched read beat is picked by free inputs (a pick and an offset into
the burst) at any accepted request while no other is pending, so a proof holds for every one.

.. list-table::
   :header-rows: 1
   :widths: 10 14 40 36

   * - Job
     - Unit
     - Property
     - Protocol the harness keeps
   * - ``sb``
     - ``bv_scoreboard``
     - A shadow bit tracks whether the watched EG of the watched tag is still to be written. It is
       set at dispatch for EGs of the destination at or past the EG that holds element
       ``vstart``, cleared by the owning unit's announce of that EG (ordered writers only), by fin
       and by kill. No query of a younger tag that reads the EG (``vs1``, ``vs2``, old ``vd``, or
       ``v0`` for EGs of ``v0``) is answered ok while the bit is set, counting this cycle's
       announces as written, and no such query of the cycle before gets a registered go while
       the bit is set. A registered go answer (``ans_o``, ``wr_ans_o``) of one arbitrary unit has
       no RAW, WAR or WAW hazard against the watched entry's pointers of the cycle it arrives in,
       if that entry was older when the question was asked and has not been dispatched again,
       and a source it flags ``wt`` is read and was announced whole in the cycle before by an
       older tag. The Verilator run checks every unit against every entry. A second shadow bit
       tracks whether a watched store still has to read the watched EG of its data group. It is
       set at dispatch for EGs of the group and cleared by read progress of the old ``vd``
       operand past the EG, by fin and by kill. No question of a younger tag that writes the EG
       (``ok_o``, ``wr_ok_o``) is answered ok while the bit is set, and none of the cycle before
       gets a registered go. A question that only reads, and whose only older live entry is the
       watched store, is answered ok and go, except in the store's dispatch cycle and the cycle
       after it.
     - Register ranges inside the file with at most 16 EGs, and a store's data group as its old
       ``vd`` operand. Only registered announces, of EGs inside the file. Only the owning unit announces the watched tag, one announce per unit
       and cycle, and an ordered writer never announces past the watched EG while it is
       unwritten. Head tag, kills, fins, queries and write permission are free.
   * - ``commit``
     - ``bv_commit``
     - Once the watched tag has reported an exception or an interrupt stop, or has got a
       precise answer to a load error report, no tag dispatched
       after it has write permission until it is killed. The exception or interrupted response
       of the watched tag carries the ``vstart`` it reported, or the element of its load error,
       the status that matches, and for an exception its cause (5 for the load error). An abstract writer of the watched tag's own elements may write
       any element while the tag has permission and is not being killed, and after the stop at
       ``vstart`` v it writes only elements below v until the kill. No element at or past v is
       written after the stop, which holds only if the tag gets no permission from its kill
       until it is dispatched again.
     - Dispatch on the next free tag, never during the abort sequence. Decode-only instructions
       go to no unit, and a memory instruction is safe-gated, long or fault-only-first. One done
       per live tag from its own unit. Only the LSU raises an exception (before it names the
       tag safe) or trims ``vl`` (fault-only-first only), an interrupt stop names the tag being
       aborted, and only the mask and permute units return scalars. A load error is reported
       only on a load of the LSU that has not reported done, or on a killed tag, never in the
       cycle of that load's done report, and a further report on the watched tag names a lower
       element. The writer's restraint between its stop and the kill is the LSU's own rule and
       is assumed here.
   * - ``memif_write``
     - ``bv_mem_if``
     - W beats and AW bursts leave in the order they were pushed, and a beat never leads its AW.
       B is always taken and every B is passed on once. Progress: a pushed W beat whose
       AW has gone leaves in the first cycle W is ready, and a pushed AW leaves in the first
       cycle AW is ready while fewer than 8 writes are outstanding. The write side reports
       itself empty (``w_idle``) exactly when every pushed beat and AW has left and every AW
       sent has had its WLAST, and then it sends nothing.
     - No reads. B only for a burst whose AW and last W have gone. W beats pushed only with
       ``w_ready``. Every W beat and AW carries its sequence number.
   * - ``memif_read``
     - ``bv_mem_if`` (8 LROB slots, 4 read IDs, 4 tags)
     - Every read request leaves on AR in request order with its address and length, on an ID
       whose burst is not open. ``r_ready`` and ``b_ready`` are high. Every beat delivered to
       the LSU was requested and comes after the last one delivered, so no beat is delivered
       twice or out of order. The watched beat is delivered only after it has arrived and while
       its tag is not killed, with its tag and its R response, and no later beat is delivered
       before it unless it was killed. Progress: the watched beat, once it has arrived, is live
       and every beat before it has been delivered, reaches the LSU within 2 of the cycles in
       which the LSU takes beats and no R beat arrives. Kills of any tag may come at any cycle.
     - Bursts of 1 to 4 beats, R beats only for open bursts, with ``last`` on the last beat, in
       any ID order, with any response. Beats are numbered in request order (modulo 16), each
       request carries its first beat's number and its length in its address, and every R beat
       its number in its low data bits. Requests wait while 12 or more beats are requested and
       not delivered, which only kills can reach (below).

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 12 30 58

   * - Job
     - Engine and depth
     - Result
   * - ``sb``
     - ``smtbmc bitwuzla``, k-induction, depth 2
     - Proved, unbounded. The harness adds four strengthening assertions: the watched entry of
       the scoreboard is valid and holds the watched EG at or past its write pointer while the
       shadow bit is set, the LSU's delayed ``v0`` flag of every entry covers the current
       one, a valid entry of a watched store has its write pointer at or past the end of its
       empty destination and, from the second cycle after dispatch, no delayed ``v0`` flag, and
       the watched store's entry holds the watched EG at or past its ``vd`` read pointer while
       the store's shadow bit is set. Without the second, the induction step failed at depth 2
       on a state where only the delayed flag was clear, and without the third it failed on a
       state where the store's delayed flag was left from the tag dispatched before it.
   * - ``commit``
     - ``smtbmc bitwuzla``, k-induction, depth 2
     - Proved, unbounded, so every wrap of the 16-tag window is covered. The harness asserts
       the invariants that the induction needs: the window holds exactly the tags from head to
       tail, committed tags end at the commit pointer, tags after the watched one sit after it,
       a stopped tag stays uncommitted with its stop recorded, a fresh stop response belongs to
       the tag its kill took, and a killed stopped tag has left the window. Three more tie the
       registered outputs to the window they were formed from: the abort names the tag at the
       commit pointer, is raised only in the abort unit's waiting state and only while that tag
       is valid and not done, and the write permission is exactly the valid committed tags and
       the oldest uncommitted one. Without those three, the induction step failed at depth 2
       on states where a registered abort named a committed tag. Depth 1 does not decide it.
       The LSU's load error report is driven freely (``a_ld_err``): a report names a load of the
       LSU that has not reported done, or a tag already killed, the load is not reported done
       in the cycle of its report, and a further report on the watched tag names a lower
       element. A precise answer to a report on the watched tag stops it at the reported
       element with a load access fault, unless its done report then stops it on its own or
       trims ``vl``, and the abstract writer keeps below that element from then on. The
       harness ties the answer and the record to the report of the cycle before, and the
       window's error flags to the loads that reported and to the watched tag's recorded error.
   * - ``memif_write``
     - ``smtbmc bitwuzla``, k-induction, depth 2
     - Proved, unbounded. The harness ties the write buffer and the AW queue to its counters:
       the buffer holds exactly the beats pushed and not sent, each with its sequence number at
       its place from the read pointer, the AW queue holds the bursts pushed and not sent with
       their numbers, both write pointers sit at read pointer plus count, and the burst table's
       AW, WLAST and B counts are the low bits of the harness counts, with at most 8 writes
       outstanding.
   * - ``memif_read``
     - ``smtbmc bitwuzla``, k-induction, depth 2
     - Proved, unbounded, at 8 LROB slots, 4 read IDs and 4 tags, so every wrap of the LROB,
       of the read IDs and of the beat numbers is covered. The harness ties the LROB to its beat
       numbers (``a_read_state``): the AR queue holds the requests taken and not sent, with the
       IDs and lengths of their runs, and the runs follow the requests back to back from the
       launch point to the newest request, each run's base, length, tag and kill matching its
       request and a sent run's beat count matching its open burst. Every slot between the launch
       point and the newest request is present exactly when its beat has arrived, and then its
       bank word, or the staging register that holds the slot, carries the slot's number unless
       the run was killed. Free slots are empty. The launch stage holds the beat launched last,
       with its number in the bank's read register or the bypass register, and the output queue
       holds beats between the oldest undelivered one and the launch point, in order. The
       watched beat is where its number says, with its tag, kill, arrival and response, and a
       launched watched beat that is not held was killed. Once it is due and waits at the
       launch point, a counted cycle leaves no staging register on its bank. The proof covers
       no burst longer than 4 beats, so the 16-beat bursts and the 64-slot LROB of the reduced
       configuration are covered only by the Verilator run below and by the unit and top-level
       tests.

The jobs run side by side, one solver each. The job times of the last run are in the README
(Measured results). On an earlier release, before this release's store and write-side properties,
one ``make formal`` on the shared machine, under a load near 15, took 5 min 4 s of wall time with
the Verilator build and run included, and passed every job: ``sb`` 37 s, ``commit`` 223 s,
``memif_write`` 26 s and ``memif_read`` 65 s (each job's wall time as ``sby`` gives it). Run alone
under a load near 18, ``memif_read`` took 138 s and ``commit`` 195 s. The read job maps the LROB
banks to flops and splits off the data bits that no property reads before the proof
(``memory_map``, ``splitcells``). An earlier version of this harness with beat numbers modulo 32
and 16 tags did not finish its induction step in 5 minutes, and neither did a form that kept the
tag, kill and arrival of every beat number, which as a bounded run took over 11 minutes to reach
step 9 under a load near 20. That form became the Verilator checker described below. The progress
bound of 2 was found on the earlier bounded harness, where a bound of 0 failed at step 6 and a
bound of 1 failed in a 400,000-cycle Verilator run. It was not tried lower on the current harness.
The element-write property of ``commit`` covers what commit controls, which is the permission of
the stopped tag from its kill on. That the LSU writes no element at or past the fault before the
kill is assumed here and checked at the top level by ``top:mem_probe``.

Without the strengthening assertion ``abc pdr`` did not converge on ``sb`` in nine minutes, and
with it k-induction under ``smtbmc yices`` did not finish in five.

Each job was also run once by hand on a copy of its unit with one of the deliberate test bugs
below, to show that the properties depend on the logic they guard, and the rows for the progress
and element-write properties also with the Verilator harness built on that copy. These runs are
not part of ``make formal``. The steps given are those of the earlier bounded ``commit`` and
``memif`` jobs, except for ``memif_read``, whose three rows were run on the current harness as a
bounded run to depth 12 with ``a_read_state`` left out, so that the failure shows on the
property itself. Of the proof jobs, ``memif_write`` with the write pointer bug and ``commit``
with permission for every valid tag were run again: neither passes, because the induction step
fails (on ``a_write_exact`` and on ``a_regs``), while their base case of depth 2 is too short for
a trace from reset.

.. list-table:: Deliberate test bugs, each in a copy of the unit
   :header-rows: 1
   :widths: 12 52 36

   * - Job
     - Change to the copy
     - Result
   * - ``sb``
     - ``rd_eg[s] >= seen_ptr`` becomes ``rd_eg[s] > seen_ptr`` in the read hazard check
     - k-induction fails, and a bounded run fails ``a_no_early_read`` at step 3
   * - ``sb``
     - ``ans_o`` and ``wr_ans_o`` formed combinationally from the question of the same cycle
     - k-induction fails, a bounded run fails ``a_wt_written`` at step 3, and the Verilator run
       fails ``a_go_no_hazard``
   * - ``sb``
     - A store's data group entered as its destination, as for a writer
     - A bounded run to depth 6 fails ``a_watch_store`` at step 3, and without that assertion
       ``a_store_passes_reader`` at step 4
   * - ``commit``
     - Write permission for every valid tag
     - Fails ``a_no_write_after_stop``
   * - ``commit``
     - The stop response takes the dispatched ``vstart`` instead of the reported one
     - Fails ``a_stop_vstart`` and the strengthening assertion on fresh stop responses
   * - ``memif_read``
     - The LROB ends a run after every beat it launches (``launch_last`` held high)
     - Fails ``a_read_exact`` at step 6
   * - ``memif_write``
     - The write buffer presents the entry at its write pointer
     - Fails ``a_write_exact``
   * - ``memif_write``
     - AXI W waits for two open write bursts instead of one (``wr_open > 1``)
     - Fails ``a_write_progress`` at step 4, and in the Verilator run
   * - ``memif_read``
     - The LROB never reads a stored beat from its banks (``launch_ram`` held low)
     - Fails ``a_read_progress`` at step 11, and ``a_read_progress`` of the numbered-beat
       checker in the Verilator run
   * - ``memif_read``
     - The LROB forgets a beat it stores (``slot_vld_q`` not set)
     - Fails ``a_read_progress`` at step 11, and ``a_read_state`` of the numbered-beat checker
       in the Verilator run
   * - ``commit``
     - Write permission for the oldest uncommitted slot whether or not it holds a live tag
     - Fails ``a_no_elem_write_past_stop`` at step 4, and in the Verilator run

``formal/bv_fv_tb.sv`` runs the harnesses for 20,000 cycles under Verilator with random
stimulus and a two-cycle reset every 2,500 cycles, with the same properties as concurrent
assertions. The read harness runs twice, at the proof size and at the reduced configuration
with 16-beat bursts and 64 LROB slots. Beside it, ``formal/bv_fv_memif_read_bound.sv`` checks
every beat rather than a watched one, at both sizes, and is not a proof job. It keeps the tag,
kill, arrival and response of every requested beat, checks that each delivered beat is the
oldest live one with its tag and response, and bounds the wait of the oldest live beat, once it
and every beat before it have arrived, by 2 counted cycles plus one per killed beat before it. A
killed beat is dropped at launch at one per cycle. The run prints how often each property was
reached (reads of a pending watched EG, registered go answers to reads of the watched EG and
answers with write-through sources, reads whose only older entry is the watched store, writes
asked of data the watched store has not read, stop responses of the watched tag, precise load
errors of the watched tag, element writes tried by a killed stopped tag, cycles with a W beat
due, AWs and beats handed to an empty write side, and for each read size the beats delivered,
those delivered past killed beats, LROB wraps, cycles with the oldest live beat waiting, watched
beats delivered and cycles with one due) and fails if
one of them was never reached, except beats past killed beats at the reduced size, where 16-beat
runs make them rare. Kills of the memory interface are left out of every other reset period.
The units' own assertions are compiled out there (``SYNTHESIS``), because the harness
stimulus is wider than what the neighbouring units send (for example announces of tags that are
not live). The chaining invariant also runs in every top-level test as ``a_no_early_read`` of
``bv_sb_check``. Beside it, ``a_no_store_data_overwrite`` checks that no store reads an EG of its
data group after a younger tag has announced a write of that EG.

Layout checks
-------------

``make pnr`` checks each laid-out piece from the flow's own reports with
``pnr/bv_pnr_check.py``. It prints one row per piece with its cell count (without fill cells),
area, worst setup and hold slack at the slow (WC) and fast (BC) corners after extraction, and
router DRC count. The per-corner slack comes from ``pnr/bv_corner_slack.tcl``, which the flow
runs after its final report, where the extracted SPEF is read for both corners. The piece
fails when a slack is negative or a DRC violation remains, and also when a report is missing, a
line of the slack report or of the router's DRC report does not parse, a corner has no timed
path, or the final report timed on estimates because no SPEF was extracted. The route step of
the flow ends in an error on any unrouted net, so its report stands for every net routed. The
target clears a piece's earlier flow output before its run, so a stopped run leaves no old
report to read. The script was run on the reports of the ``bv_issue`` and ``bv_commit`` layouts
of the release before, which it reads as passed, and on copies of the ``bv_issue`` reports with one
fault each (the slack report missing, ``INF`` or an extra line in it, a negative hold slack, a
DRC violation in the router's format, an unknown line in the DRC report, the SPEF missing, the
DRC metric missing, and a piece with no reports), each of which fails the piece. On this
release it read the first layout of ``bv_perm_slide`` (-3.7 ps setup at the slow corner) as
failed and the pieces of the README's table as passed.

Every routed netlist is then started from X in Icarus by ``pnr/bv_gl_tb.v``, with the row of its
piece in ``pnr/bv_gl_pieces.tsv`` (README, Layout piece by piece). A control output bit that is
X or Z at a falling clock edge, in the 4 cycles of reset or the 16 after it, fails the piece and
is printed with its cycle. The rows were written from each piece's RTL port list. Inputs held at
0 or 1 are the ones a neighbour drives from reset state. Control outputs are the valid, ready,
busy, idle and kill outputs, and the state a neighbour acts on without a valid. Tags, element
groups and payload that travel with a valid are left out. The bench was run on these netlists:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Netlist
     - Result
   * - ``bv_fma_lane``, ``bv_fdiv_lane``, ``bv_alu_lane``, ``bv_div_lane``, ``bv_lsu_query``, ``bv_issue`` and ``bv_rst_sync`` routed by the steps of ``make pnr`` on this release
     - control outputs known through and after reset
   * - ``bv_ram_1r1w`` and ``bv_perm_slide`` routed on this release
     - simulated, no control output to check
   * - ``bv_commit`` routed on the release before
     - control outputs known through and after reset
   * - the routed ``bv_issue`` with the reset net of its 43 reset flops tied high
     - fails, ``disp_valid_o`` unknown from cycle 0 and ``issue_ready_o`` after reset
   * - the 26 pieces of the release before, Yosys ``synth -flatten -noabc`` to generic cells
     - control outputs known through and after reset in every piece with a control output
   * - ``bv_mem_if`` to generic cells with ``BV_ASAP7_MACROS``, the LROB on two macros and the bench's model
     - control outputs known through and after reset
   * - ``bv_commit`` to generic cells, from a copy of the RTL without the reset of ``rsp_valid_q``
     - fails, ``commit_valid_o`` unknown through reset until the first clock edge after it
   * - ``bv_commit`` to generic cells, from a copy of the RTL whose abort state keeps its value in reset
     - fails, ``cm2iss_o`` unknown from cycle 2 to the end

CI run
------

``make ci`` starts lint, coverage, elab and formal side by side (``make -j4
--output-sync=target``), and each stage prints its output whole when it ends. The tests run only
once, on the builds with coverage counters, which go to ``build/cov`` so that a plain ``make
test`` keeps its own builds. The runner's list of passes, failures and known failures comes
first, then the coverage figures and the cover points. A test that fails fails the command after
the figures, and so does a shortfall that the known issues do not name. The mutants follow
alone, because their builds beside those of the tests would pass the 23 GB of the build machine.
The length of the last ``.ci/run`` is in the README (Measured results). The longest single step
is the top-level testbench build (8 to 11 minutes in the measured runs), so the runner submits it
first, with two build jobs fewer than the machine has cores, and builds the unit testbenches
beside it with two jobs each. The top-level tests start as soon as their binary exists and do not
wait for the unit testbenches.

The number of build jobs matters more than it seems, because Verilator concatenates the fast C++
of a model into one file per build job (``--output-groups`` follows ``--build-jobs``). With two
jobs the top-level model was two very large files, so its compile could never use more than two
cores.

Every Verilator build compiles through ccache, kept in ``build/ccache`` unless ``CCACHE_DIR``
names another folder, and the mutant copies use the cache of the tree they were copied from. CI
starts from a clean checkout, so the cache only helps within one run, and there it saves the
Verilator runtime library of every build after the first. A mutated model misses the cache in
full. Verilator numbers its DFG temporaries across the whole design, so a one-line change renames
members in the headers of untouched modules and with them the precompiled header (for M12 on
``bv_fdiv_unit``, 12 of the 26 generated files changed, the ``bv_fp_lzc`` headers among them).

``make mutants`` runs the rows on unit testbenches first. The rows on the top-level testbench
(M11 and M13) come last, and a lock file in the cache folder lets only one top-level build run at
a time across the tree and its mutant copies, to keep the peak memory of the run within the
23 GB of the CI machine. The peak was estimated from the sizes of single compiler processes
(up to 1.4 GB for a top-level file) and not measured.

The last ``.ci/run`` on an otherwise idle machine (commit d54bc18) took 35 min 5 s in a fresh
clone with an empty HOME, the apt and venv installs included, against 28 min 16 s on the
release before. The peak memory of
a run has not been recorded.

The C++ optimization level of the model (``OPT_FAST``, ``OPT_SLOW``, ``OPT_GLOBAL``) and more
output groups than build jobs were not measured against the test run time, so both stay at
their defaults.

Known failures and targets not yet met are listed in the known issues.
