# Brayton-VPU

Brayton-VPU is a RISC-V V 1.0 vector unit for one RV64 application core, written in
SystemVerilog. It has VLEN 512, four 64-bit lanes (DLEN 256), integer SEW 8 to 64 and IEEE 754
binary32 and binary64 arithmetic. Six functional units chain on element groups, and traps are
precise with `vstart` restart. The unit has an issue port to the core, a translation port to the
core's TLB, an ordering sideband and one AXI4 manager with 256-bit data.

```
            issue port                      commit response / completion report
                |                                        ^
                v                                        |
        +---------------+   micro-ops, tags     +-----------------+
        |   bv_issue    |---------------------->|    bv_commit    |<-- abort_req / quiesced
        | queue, decode |                       | window, traps   |
        +-------+-------+                       +--------+--------+
                | dispatch                               ^ done reports
   +------------+-------------+-------------+------------+--------------+
   v            v             v             v            v              v
+------+    +------+      +------+      +-------+    +-------+     +---------+   translation
|bv_alu|    |bv_mdu|      |bv_fpu|      |bv_mask|    |bv_perm|     | bv_lsu  |<-> port
+--+---+    +--+---+      +--+---+      +---+---+    +---+---+     +----+----+
   |  sequencers drive the lanes           |            |              |
   v           v             v              |            |         +----+-----+
+-----------------------------------+       |            |         | bv_mem_if|<-> AXI4
| bv_lane x 4: VRF banks, ALU, MUL, |<------+------------+---------+  LROB,   |
| DIV, FMA, FDIV datapaths          |   bv_vrf read arbiter,       |  W buffer|
+-----------------------------------+   write ports, v0 shadow     +----------+
          bv_scoreboard: per-EG RAW / WAR / WAW checks for every unit
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/bv_vpu.f` lists the sources of both builds |
| `include/bv_csr.h` | CSR numbers and fields seen by software |
| `doc/` | Specification (`interface.rst`, `architecture.rst`), test plan, design review, known issues |
| `dv/` | Top-level testbench, unit testbenches, Spike trace flow, mutation table; the test inputs the project writes itself (seed lists, FP reduction vectors) in `dv/tests/cases/`. No test input is taken from elsewhere, so there is no `dv/tests/fixtures/` |
| `model/` | Murphi models of the commit, abort and translation protocol |
| `syn/` | Elaboration checks run by `make elab`, Yosys and OpenSTA scripts and the SDC of `make synth` |
| `pnr/` | Config and SDC of `make pnr` for the stock OpenROAD flow, its report check, and the Icarus bench of the routed pieces with its table |

The shipped builds are `bv_vpu` (default configuration) and `bv_vpu_reduced` (VLEN 128, two
lanes, 128-bit AXI), which is the size used for proofs and the reduced smoke test.

## Running

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on both builds), `make coverage` (unit
testbenches, top-level tests and a CI subset of Spike replays under Verilator with assertions
on, built once with Verilator's line, branch and cover-point counters, then line and branch
coverage of `rtl/` against 90% and every cover point of the test plan, `doc/verification.rst`,
Code coverage), `make elab` (Yosys elaboration of both builds with no latch, loop, undriven or
multiply driven net), `make formal` (SymbiYosys proofs of the three invariants at the reduced
size, with the same properties run under Verilator) and `make mutants` (the one-line faults of
`dv/mutants/mutants.tsv`, each run against its test). Lint, coverage, elab and formal run side by
side, and the mutants follow. The tests run only once, on the instrumented builds, and give both
the pass and fail list and the coverage figures. Tests listed in `doc/known_issues.rst` are run
and reported as known failures without failing the command. `make test` runs the same tests
without counters, which builds faster for work on one change. `.ci/run` installs the packages
these use and then runs the same command. `make model` runs the Murphi models with rumur, `make
regress` runs the full Spike replay, `make replay-plants` checks that the replay reports
deliberately wrong traces, and `make synth` synthesizes the default build to
ASAP7 with Yosys and times it with OpenSTA at the slow corner against 2,500 ps (`SYN_TOP=<unit>`
times one unit alone); none of them is part of CI. `make synth` elaborates the design once,
synthesizes every unit from that checkpoint in its own Yosys run (`SYN_JOBS`, 4 by default) and
the top's glue with the units as black boxes, and then links all netlists in OpenSTA and times
them as one design, so paths between units are timed whole. The units of `SYN_SPLIT` (`bv_perm`
and `bv_lane`) are synthesized as their datapath submodules and their own logic, because ABC does
not finish `bv_perm` whole, and a unit left without a netlist fails the timing step. Reports go
to `build/syn`. `make pnr` lays out the design piece by piece with the stock OpenROAD flow and
checks the netlists (see the layout section below), with reports in `build/pnr`.

Tools: Verilator 5.052, ccache, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, Verible, Python 3, and for `make synth` and `make pnr` OpenROAD-flow-scripts with its ASAP7 platform (`FLOW_HOME`) and Icarus Verilog. The Spike flow uses
the Debian packages `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf` and `device-tree-compiler` (Spike runs `dtc`) and the PyPI
packages `spike` and `softfloatpy`.

## Features

Built and tested at the top level:

- Issue queue of 8 and decode of the whole RVV 1.0 instruction set, with every legality check,
  `vsetvl` family, vector CSRs and the custom bus-error syndrome CSR `vbuserr` (0x5C0).
- 16-tag commit window with in-order commit responses and completion reports, precise
  exceptions, flush with restore of the committed `vtype`, `vl`, `vxrm` and `vstart`, and
  interrupt abort with `quiesced`.
  Abort, kill, write permission and head tag leave registers of commit, and the kill is the
  decode by age of the oldest killed tag, so a micro-op dispatched in the cycle of a fault is
  killed too.
- Read errors on loads classified by commit when the LSU reports them: precise (a load access
  fault at the element) while the load has not committed, and the imprecise bus-error interrupt
  once it has. The LSU reports a unit-stride load's error four cycles after its R beat, without
  waiting for its writeback.
- Scoreboard chaining on element groups with RAW, WAR and WAW checks, `v0` as its own source,
  and same-cycle write-through so a consumer reads an EG in its producer's write cycle.
- Integer ALU (one stage), SEW-partitioned 64 x 64 multiplier (three stages), early-out
  divider, five-stage binary32/binary64 FMA with conversions, compares, sign ops, classify,
  `vfrec7` and `vfrsqrt7`, and an iterative FP divide and square root.
- Fixed point (`vsmul`, `vssra`, `vssrl`, `vnclip`, averaging and saturating ops) under all four
  `vxrm` modes with exact `vxsat`.
- Mask unit (mask logic, `vcpop`, `vfirst`, `vmsbf`, `vmsif`, `vmsof`, `viota`, `vid`) and
  permute unit (scalar moves, slides, whole-register moves, `vrgather`, `vrgatherei16`,
  `vcompress`, integer and unordered FP reductions in a fixed tree order, `vfredosum` and
  `vfwredosum` in element order, with exact `fflags`).
- Unit-stride, mask, whole-register and fault-only-first loads and stores with realignment,
  page crossing, precise page and access faults, the ordering counts in both directions,
  16 reads and 8 writes outstanding on AXI and a 64-entry load reorder buffer.
- Strided, indexed (ordered and unordered, index EEW 8 to 64) and segment (NF 2 to 8, segment
  fault-only-first included) loads and stores on an element path that moves one element per
  cycle as single beats, splits elements that cross a beat or page, translates every page of a
  store in a probe pass before its first write, lets two such stores in a row follow each other
  with at most two idle AW cycles, and reports read errors of these loads as precise access
  faults.

## Measured results

Figures from `make test` on the default build unless stated otherwise.

| Target | Required | Measured | Where |
|---|---|---|---|
| Kernel A, last R beat to WLAST | at most 12 cycles | 10 cycles (13 with the register set of `top:rf_ra1`, see the known issues) | `top:kernel_a` |
| Kernel B, FMA EGs per cycle at 30-cycle memory | at least 0.9 | 0.905 (512 EGs in 566 cycles) | `top:kernel_b` |
| Interrupt to `quiesced` | at most 96 cycles | 77 cycles worst seen | `top:intr_mask_chain` (a committed mask and permute chain behind an LMUL 8 load, 77 over 48 aborts), `top:trev_pend` (72), `top:karev_abort` (72), `top:rev5` (72), `top:intr_latency` (60, 71 in its seed rows), `top:lrev_compress_intr` (70), `top:trev_v0_abort` (70), `top:dr3` (70), `top:qrev_intr` (69), `top:intr_store_run` (committed store streams held by the eight write slots with B after 30 cycles, 44), `top:lrev_fred_budget` and `top:intr_fred` (11, as LMUL 8 FP reductions restart on an abort), `top:lrev_wperm_abort` (10), `top:dr4`, `top:dr10`, `top:dr11`, `top:dr12`, `top:rev4` |
| Streams of one-EG mask logic, slides and both interleaved | 1 EG per cycle | 1.000, 1.000 and 1.000, and 1.000 with slides by a register offset | `top:short_stream` |
| Element-path reads: strided, segment, indexed within a page | one element per cycle | 1.00, 1.00 and 1.00 reads per cycle | `top:mem_rate_stride`, `top:mem_rate_seg`, `top:mem_rate_index` |
| Reads outstanding (30-cycle memory), translations outstanding (indexed, a page per element) | 16 and 4 | 16 and 4 | `top:mem_reads_out`, `top:mem_xlat_out` |
| Two strided loads in a row at 30-cycle memory | overlapped | the second sends its first read 12 cycles before the first's last R beat | `top:mem_elem_overlap` |
| Streams of unit-stride stores of 1, 2 and 4 EGs, no back-pressure | one W beat per cycle | 1.00, 1.00 and 1.00 at the top level (16 stores each), also with every store from one register; 1.00, 1.00 and 1.00 in the LSU testbench (48 stores each, B after 2 cycles) | `top:store_rate`, `top:drain_store_rate`, `unit:lsu_stream` |
| Idle AR cycles between two element-path loads, and idle AW cycles between two element-path stores (strided, indexed, segment) | at most 2 | loads 1, 1 and 1 at 8-cycle memory (at 30-cycle memory 2 beyond the cycles with 16 reads outstanding); stores 2, 2 and 2 at 8 and at 30-cycle memory | `top:mem_elem_gap` |
| Divide by 9 through `vmulh` | equal to integer division | 64 of 64 elements | `top:div9` |
| Spike replays, CI subset (35 seeds, every class), from random register contents | all match | 35 of 35 | `make test` |
| Spike replays, 2,000 seeds | 99% | 100.00% (2,000 of 2,000) from random register contents, on the RTL of the release before (commit c4e5af5, testbench binary built from commit eb9bb7e), not rerun on this release's RTL. The 2,000 traces were built in 31 min on 2 jobs beside other top-level builds, and replayed in 5 min 32 s on 3 jobs with that binary (`dv/bv_run_tests.py --top-binary`) | `make regress` (traces and replay, run as its two steps), `doc/verification.rst` |
| Invariants in SymbiYosys at VLEN 128, two lanes | proved | no EG read before its producer writes it: proved unbounded on the scoreboard (k-induction, depth 2), including that a registered go answer meets no hazard when it is used; no write at or past a faulting `vstart`: proved unbounded on the commit unit (k-induction, depth 2), with the precise load error report in the proof; stores in program order, W and AW progress and no B lost or duplicated: proved unbounded on the memory interface (k-induction, depth 2); read IDs and AR order, every R beat delivered once, in order and within its bound with kills: proved unbounded on the memory interface at 8 LROB slots, 4 read IDs, 4 tags and bursts of 1 to 4 beats (k-induction, depth 2), and checked under Verilator at the reduced configuration's 64 slots and 16-beat bursts (see the known issues) | `make formal` (sb 593 s, commit 322 s, memif_write 29 s, memif_read 100 s, side by side inside the `.ci/run` of commit d54bc18) |
| Length of `.ci/run` (lint, coverage, elab, formal, mutants) | about half an hour | 35 min 5 s, whole and passing, in a fresh clone with an empty HOME on commit d54bc18, with no other build on the machine | `.ci/run`, `doc/verification.rst` |
| One-line RTL faults (`dv/mutants/mutants.tsv`) | 30 rows, at most two waived | 28 killed, 2 waived as equivalent (M03, M20), none held, in the `.ci/run` of commit d54bc18 | `make mutants` |
| Line and branch coverage of `rtl/`, cover points | 90%, every point hit | lines 97.4% (1,976 of 2,028), branches 99.4% (2,236 of 2,250), 80 of 80 cover points, from the `.ci/run` of commit d54bc18 | `make coverage` (part of `make ci`) |
| Murphi models | no error | no error in the last run (5,885,114 and 3,234,539 states) | `make model` |
| 400 MHz on ASAP7 | no negative slack | not met: worst slack -10.6 ps before placement at 7 endpoints inside `bv_lsu`, every other unit meets (against -486.8 ps on commit 69ea01d, see below and the known issues) | `make synth`; `make pnr` has not run whole, see below |

### Timing at 400 MHz

Worst setup slack per unit from `make synth` on this release's RTL (commit df127e6): ASAP7 RVT
cells at the slow corner against the 2,500 ps clock, before placement, with the SDC described in
the architecture specification (Synthesis and timing). The netlists of all units are linked, so a
path is charged to the unit of its endpoint wherever it starts. The units were synthesized in
two passes of the target's steps on 2 jobs, beside a layout: every unit from the RTL of commit
e0a67e4, and `bv_commit` again after its one later change, then all of them timed together. The
earlier column is the same flow on commit 69ea01d.

| Unit | Earlier (69ea01d) | Endpoints | Failing | Worst slack |
|---|---|---|---|---|
| `bv_issue` | +573.4 ps | 1,882 | 0 | +573.4 ps |
| `bv_commit` | +294.7 ps | 3,185 | 0 | +259.3 ps |
| `bv_scoreboard` | +370.9 ps | 990 | 0 | +146.9 ps |
| `bv_vrf` | +308.1 ps | 2,000 | 0 | +716.3 ps |
| lane (each of 4) | +264.7 ps | 8,978 | 0 | +312.4 ps |
| `bv_mem_if` | +178.3 ps | 8,213 | 0 | +322.8 ps |
| `bv_perm` | -15.5 ps | 10,270 | 0 | +18.7 ps |
| `bv_fpu` | -37.8 ps | 7,432 | 0 | +282.9 ps |
| `bv_mask` | -61.0 ps | 4,925 | 0 | +157.7 ps |
| `bv_alu` | -81.7 ps | 4,536 | 0 | +349.4 ps |
| `bv_mdu` | -155.5 ps | 5,892 | 0 | +244.2 ps |
| `bv_lsu` | -486.8 ps | 22,357 | 7 | -10.6 ps |
| output ports | +843.9 ps | 726 | 0 | +843.8 ps |

The lane pieces alone: divider +834.5 ps, bank +682.4 to +700.8 ps, FP divide +657.1 ps,
multiplier +350.5 ps, FMA +348.2 ps and ALU stage +312.4 ps. In `bv_perm` the intake
(+879.1 ps), the gather (+819.6 ps), the integer reduction (+467.3 ps) and the FP reduction
(+312.0 ps) meet with more margin than the cross-lane port (+18.7 ps, from the instruction
register through the step EGs, the port's question and the scoreboard's answer back into the
port).

The units now take the late read grant and scoreboard answer only in their last multiplexers
(architecture, Timing at the unit boundaries), and commit's abort tag register is no longer
merged with the window pointer it copies, which had put the units' copy behind an 18-buffer
chain. Seven endpoints still fail, all inside the LSU's element address generator: from the
register that marks the second piece of a split element through the page compare of the piece's
address and the piece push into the next field's address register (`field_va_q`, -10.6 ps, and
`elem_va_q`, -2.4 ps). No path between units fails.

The same run times the top's reset distribution on the top's glue alone (`syn/bv_reset_sta.tcl`):
the synchronized reset reaches every unit's `rst_ni` 146.4 ps after the clock edge, +603.6 ps
against the 750 ps that the layout SDC assumes, and the synchronizer's second stage has
+2,370.8 ps.

### Layout piece by piece

`make pnr` runs the stock OpenROAD flow (`FLOW_HOME`, its own Makefile and `config.mk`
variables) on ASAP7. The default build is far past 40,000 cells, so the flow takes it piece by
piece from one config (`pnr/config.mk`) and one SDC (`pnr/bv_pnr.sdc`), one piece at a time
(`PNR_JOBS`, 1) on 4 cores (`PNR_CORES`), the largest first. Detailed routing of a piece needs
about 10 GB at 30,000 cells and 17 GB at 56,000 cells on 8 threads, so two pieces at a time can
run out of memory on a 24 GB machine. Every unit is laid out:

| Unit | How | Pieces |
|---|---|---|
| `bv_issue`, `bv_commit`, `bv_scoreboard`, `bv_mask`, `bv_mem_if`, `bv_alu`, `bv_mdu`, `bv_fpu` | whole, full size | one each |
| top | its reset synchronizer, the top's only logic | `bv_rst_sync` |
| lane (each of 4) | its parts, full size (the lane has no logic of its own) | `bv_alu_lane`, `bv_mul_lane`, `bv_div_lane`, `bv_fma_lane`, `bv_fdiv_lane`, one bank `bv_ram_1r1w` |
| `bv_lsu` | its parts, full size | `bv_lsu_ptq`, `bv_lsu_access`, `bv_lsu_wb_ctrl`, `bv_lsu_elem`, `bv_lsu_st_ctrl`, `bv_lsu_query` |
| `bv_perm` | whole at the reduced build's size, and its datapaths at full size | `bv_perm_reduced`, `bv_perm_fred`, `bv_perm_gather`, `bv_perm_red`, `bv_perm_slide` |
| `bv_vrf` | whole at the reduced build's size | `bv_vrf_reduced` |

A piece named `_reduced` is its unit elaborated with the reduced build's configuration (VLEN 128,
two lanes). The LSU is about 160,000 cells even at that size, so the logic in `bv_lsu` itself
(the queue entry selection for the element path, the merge of the AR, AW and W of the element
path and the sequencers, and the register that marks the first edge after reset) is not laid out
(see the known issues). The LROB's `fakeram7_64x256` macros are placed as macros. The SDC sets
the 2,500 ps clock and separate minimum and maximum delays on every port (750 ps and 50 ps on
inputs, 750 ps and -50 ps on outputs, each with its reason in the file), with no timing
exception. Setup is timed at the slow corner (WC) and hold at the fast one (BC), and the flow
repairs setup to 50 ps above zero before routing.

A piece passes when the flow routes every net, the detailed router leaves no DRC violation, and
the worst setup and hold slack at both corners after extraction are not negative.
`pnr/bv_pnr_check.py` reads all of this from the flow's own reports and prints one row per
piece with cells, area, slack per corner and DRC count. A missing report, a line it cannot
parse, a corner with no timed path or a run without extracted parasitics fails the piece, so a
piece that stops in the flow fails the target while the other pieces still run.

Every routed netlist is then started from X in Icarus, with the PDK's cell models, by one bench
for all pieces (`pnr/bv_gl_tb.v`). The bench holds `rst_ni` low for 4 cycles and high for 16
more, and at every falling clock edge no bit of a listed control output may be X or Z. Each
piece has one row in `pnr/bv_gl_pieces.tsv`:

| Column | Contents |
|---|---|
| held at 0 | valid, request, grant, kill and abort inputs, and neighbours' control state that is zero after reset (`head_tag_i`, the scoreboard queries, the LSU queue entries) |
| held at 1 | ready and idle inputs from neighbours (`unit_ready_i` and `cm2iss_i.tag_free` of `bv_issue`) |
| control outputs | valid, ready, busy, idle and kill outputs, and state that neighbours use without a valid (`cm2iss_o`, `kill_o` and `head_tag_o` of `bv_commit`) |

Every other input bit is X. An entry is a port name or a glob over port names, and may end in a
struct field: `vrf_rd_req_o.valid` is the `valid` bit of each of the three read requests. When
the bench is built, `pnr/bv_pnr_check.py bench` writes the instance, the input values and the
checks from the netlist's port list and the piece's row, with field offsets taken from the
piece's RTL through slang (with the reduced configuration for a `_reduced` piece). An entry that
matches no port or field, or a netlist port whose width differs from the RTL, fails the piece.
Two pieces hold no control state and list no control output: `bv_ram_1r1w` (read data only)
and `bv_perm_slide` (combinational). Their netlists are still simulated, but nothing in them is
checked. A model of `fakeram7_64x256` (`pnr/bv_fakeram7_64x256.v`) stands in for the LROB macros
of `bv_mem_if`.

Last, the routed netlist of `PNR_TEST_UNIT` (`bv_issue`) replaces that unit's RTL in the
top-level testbench, which must pass `top:smoke` (`PNR_TEST`).

`make pnr` has not run whole. The pieces below went through the flow with the target's
per-piece step (`make pnr-piece-<piece>`), one or two at a time beside other work, with the
report check and the bench run by hand with the target's commands. The config column names the
config they ran with: A is the config of this release, and B the same without the 50 ps setup
margin (commit c104648 with the reset synchronizer's die). Every piece's RTL on this release is the same as in the
commit named. Cells do not count fill cells.

| Piece | RTL commit | Config | Cores | Flow time | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `bv_fma_lane` | 69ea01d | A | 8 | 90 min | 55,721 | 6,672 µm² | +97.9 ps | +1,008.6 ps | +62.8 ps | +26.7 ps | 0 |
| `bv_fdiv_lane` | 69ea01d | A | 8 | 16 min | 10,729 | 1,243 µm² | +305.8 ps | +1,101.1 ps | +21.7 ps | +18.8 ps | 0 |
| `bv_lsu_query` | d54bc18 | A | 4 | 9 min | 3,523 | 428 µm² | +414.3 ps | +728.1 ps | +7.8 ps | +18.9 ps | 0 |
| `bv_perm_slide` | 69ea01d | A | 4 | 15 min | 8,704 | 818 µm² | +42.6 ps | +530.2 ps | +108.8 ps | +50.7 ps | 0 |
| `bv_alu_lane` | 69ea01d | B | 4 | 30 min | 9,768 | 1,025 µm² | +122.2 ps | +1,025.3 ps | +15.4 ps | +19.1 ps | 0 |
| `bv_div_lane` | 69ea01d | B | 4 | 25 min | 6,252 | 709 µm² | +609.6 ps | +922.4 ps | +5.6 ps | +20.5 ps | 0 |
| `bv_ram_1r1w` | 69ea01d | B | 4 | 16 min | 5,904 | 804 µm² | +515.1 ps | +772.5 ps | +15.8 ps | +21.3 ps | 0 |
| `bv_rst_sync` | 69ea01d | B | 2 | 6 min | 160 | 6 µm² | +863.8 ps | +937.1 ps | +12.0 ps | +25.8 ps | 0 |
| `bv_issue` | d54bc18 | A | 4 | 29 min | 14,310 | 1,805 µm² | +346.8 ps | +816.6 ps | +16.0 ps | +10.8 ps | 0 |

Each of these routed netlists leaves reset with its control outputs known in the bench from X
(the bank and the slide datapath have no control output, so nothing is checked in them).
`top:smoke` passes with this routed `bv_issue` in place of its RTL. With config B,
`bv_perm_slide` routed with -3.7 ps setup at the slow corner, which led to the 50 ps margin. The
other 18 pieces have not been laid out on this release, among them every unit whose RTL changed
for timing but the LSU's question block (`bv_alu`, `bv_mdu`, `bv_fpu`, `bv_mask`,
`bv_scoreboard`, the LSU's other parts, the reduced `bv_perm` and `bv_vrf`), and `bv_commit`,
whose earlier layout is of older RTL (see the known issues). Runs of the multiplier lane and of the FMA lane beside
other work were stopped by the out-of-memory killer in detailed routing at 10.0 and 11.3 GB.

