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
| Invariants in SymbiYosys at VLEN 128, two lanes | proved | no EG read before its producer writes it: proved unbounded on the scoreboard (k-induction, depth 2), including that a registered go answer meets no hazard when it is used; no write at or past a faulting `vstart`: proved unbounded on the commit unit (k-induction, depth 2), with the precise load error report in the proof; stores in program order, W and AW progress and no B lost or duplicated: proved unbounded on the memory interface (k-induction, depth 2); read IDs and AR order, every R beat delivered once, in order and within its bound with kills: proved unbounded on the memory interface at 8 LROB slots, 4 read IDs, 4 tags and bursts of 1 to 4 beats (k-induction, depth 2), and checked under Verilator at the reduced configuration's 64 slots and 16-beat bursts (see the known issues) | `make formal` (sb 221 s, commit 266 s, memif_write 23 s, memif_read 103 s, side by side inside the `.ci/run` of commit 3526d81) |
| Length of `.ci/run` (lint, coverage, elab, formal, mutants) | about half an hour | 28 min 16 s, whole and passing, in a fresh clone with an empty HOME on commit 3526d81, with no other build on the machine | `.ci/run`, `doc/verification.rst` |
| One-line RTL faults (`dv/mutants/mutants.tsv`) | 30 rows, at most two waived | 28 killed, 2 waived as equivalent (M03, M20), none held, in the `.ci/run` of commit 3526d81 | `make mutants` |
| Line and branch coverage of `rtl/`, cover points | 90%, every point hit | lines 97.4% (1,952 of 2,004), branches 99.5% (2,172 of 2,184), 80 of 80 cover points, from the `.ci/run` of commit 3526d81 | `make coverage` (part of `make ci`) |
| Murphi models | no error | no error in the last run (5,885,114 and 3,234,539 states) | `make model` |
| 400 MHz on ASAP7 | no negative slack | not met: worst slack -486.8 ps (`bv_lsu`) before placement, and -155.5 ps or better in every other unit, against -887.5 ps on commit c45a021 (see below and the known issues) | `make synth`; in `make pnr` six of the 26 pieces have been laid out, and they have no negative slack (see below) |

### Timing at 400 MHz

Worst setup slack per unit from one `make synth` run of this release's RTL (commit 23f2c73):
ASAP7 RVT cells at the slow corner against the 2,500 ps clock, before placement, with the SDC
described in the architecture specification (Synthesis and timing). The netlists of all units
are linked, so a path is charged to the unit of its endpoint wherever it starts. The run took
17 min 38 s on 3 jobs, beside a top-level test run. `bv_perm` and the lane are synthesized as
pieces (`SYN_SPLIT`). The earlier column is from commit c45a021, from the same flow with the SDC
of that release, which left out every path from `rst_ni` and the reset synchronizer and gave
every port 50 ps minimum delay.

| Unit | Earlier (c45a021) | Endpoints | Failing | Worst slack |
|---|---|---|---|---|
| `bv_issue` | +634.6 ps | 1,882 | 0 | +573.4 ps |
| `bv_commit` | +294.7 ps | 3,181 | 0 | +294.7 ps |
| `bv_scoreboard` | +311.1 ps | 990 | 0 | +370.9 ps |
| `bv_vrf` | +243.6 ps | 2,000 | 0 | +308.1 ps |
| lane (each of 4) | +268.0 ps | 8,978 | 0 | +264.7 ps |
| `bv_mem_if` | +121.4 ps | 8,213 | 0 | +178.3 ps |
| `bv_perm` | -80.3 ps | 10,270 | 1 | -15.5 ps |
| `bv_fpu` | -130.2 ps | 7,432 | 7 | -37.8 ps |
| `bv_mask` | -128.4 ps | 4,925 | 11 | -61.0 ps |
| `bv_alu` | -86.2 ps | 4,536 | 5 | -81.7 ps |
| `bv_mdu` | +40.9 ps | 5,892 | 52 | -155.5 ps |
| `bv_lsu` | -887.5 ps | 22,357 | 4,455 | -486.8 ps |
| output ports | +419.6 ps | 726 | 0 | +843.9 ps |

The lane pieces alone: divider +682.1 ps, FP divide +613.4 ps, banks +457.3 to +514.5 ps, FMA
+389.4 ps, multiplier +347.5 ps and ALU stage +264.7 ps, so the lane meets. In `bv_perm` the
intake (+836.3 ps), the gather (+819.6 ps), the integer reduction (+467.3 ps) and the FP reduction
(+274.4 ps) meet, and only the cross-lane port misses (-15.5 ps into its write-queue count).

The scoreboard's answer is registered and its write pointers move on registered announces only,
so the scoreboard meets. The units still read on its combinational answer, which the scoreboard
keeps until they move onto the registered read protocol (see the known issues, Registered read
protocol not used by the units). So the chain across the units remains and ends in the units:
from the ALU's registered announce through the scoreboard's answer, the LSU's read request and
the register file's read arbiter into the next question of the LSU (69 cells), the multiplier and
divider, the ALU and the FPU, and from commit's abort tag through the ALU and the register file
into the write-queue counts of the mask and permute ports. The figures include the buffer chains
that ABC builds on high-fanout nets, which the layout flow removes before it buffers the placed
design.

The same run times the top's reset distribution on the top's glue alone (`syn/bv_reset_sta.tcl`):
the synchronized reset reaches every unit's `rst_ni` 146.4 ps after the clock edge, +603.6 ps
against the 750 ps that the layout SDC assumes, and the synchronizer's second stage has
+2,370.8 ps.

### Layout piece by piece

`make pnr` runs the stock OpenROAD flow (`FLOW_HOME`, its own Makefile and `config.mk`
variables) on ASAP7. The default build is far past 40,000 cells, so the flow takes it piece by
piece from one config (`pnr/config.mk`) and one SDC (`pnr/bv_pnr.sdc`), on two cores
(`PNR_CORES`). A piece is a whole unit (`bv_issue`, `bv_commit`, `bv_scoreboard`, `bv_mask`,
`bv_mem_if`, `bv_alu`, `bv_mdu`, `bv_fpu`), or, for a unit past what one layout run holds in this
machine's memory, its datapath submodules: one lane for the four (ALU, multiplier, divider, FMA,
FP divide and register-file bank pieces), the LSU's queue, mask, translation, AR, write-back,
element and store pieces, and the FP reduction, gather, reduction and slide datapaths of
`bv_perm`. `bv_vrf` and the own logic of the LSU and of `bv_perm` are not taken. The LROB's
`fakeram7_64x256` macros are placed as macros. The SDC sets the 2,500 ps clock and separate
minimum and maximum delays on every port (750 ps and 50 ps on inputs, 750 ps and -50 ps on
outputs, each with its reason in the file), with no timing exception. Setup is timed at the slow
corner (WC) and hold at the fast one (BC).

A piece passes when the flow routes every net, the detailed router leaves no DRC violation, and
the worst setup and hold slack at both corners after extraction are not negative.
`pnr/bv_pnr_check.py` reads all of this from the flow's own reports and prints one row per
piece with cells, area, slack per corner and DRC count. A missing report, a line it cannot
parse, a corner with no timed path or a run without extracted parasitics fails the piece.

Every routed netlist is then started from X in Icarus, with the PDK's cell models, by one bench
for all pieces (`pnr/bv_gl_tb.v`). The bench holds `rst_ni` low for 4 cycles and high for 16
more, and at every falling clock edge no bit of a listed control output may be X or Z. Each
piece has one row in `pnr/bv_gl_pieces.tsv`:

| Column | Contents |
|---|---|
| held at 0 | valid, request, grant, kill and abort inputs, and neighbours' control state that is zero after reset (`head_tag_i`, the scoreboard queries) |
| held at 1 | ready and idle inputs from neighbours (`unit_ready_i` and `cm2iss_i.tag_free` of `bv_issue`) |
| control outputs | valid, ready, busy, idle and kill outputs, and state that neighbours use without a valid (`cm2iss_o`, `kill_o` and `head_tag_o` of `bv_commit`) |

Every other input bit is X. An entry is a port name or a glob over port names, and may end in a
struct field: `vrf_rd_req_o.valid` is the `valid` bit of each of the three read requests. When
the bench is built, `pnr/bv_pnr_check.py bench` writes the instance, the input values and the
checks from the netlist's port list and the piece's row, with field offsets taken from the
piece's RTL through slang. An entry that matches no port or field, or a netlist port whose width
differs from the RTL, fails the piece. Three pieces hold no control state and list no control
output: `bv_ram_1r1w` (read data only), `bv_lsu_mask` (no reset) and `bv_perm_slide`
(combinational). Their netlists are still simulated, but nothing in them is checked. A model of
`fakeram7_64x256` (`pnr/bv_fakeram7_64x256.v`) stands in for the LROB macros of `bv_mem_if`.

Last, the routed netlist of `PNR_TEST_UNIT` (`bv_issue`) replaces that unit's RTL in the
top-level testbench, which must pass `top:smoke` (`PNR_TEST`) under Verilator.

Six pieces have been through the whole flow. The table names the commit each piece was laid out
from, and each piece's RTL on this release is the same as there (the `bv_issue` run took
f4b6f10 with this release's changes to `bv_decode` and `bv_issue`, and one assertion of
`bv_issue` has changed since). `bv_issue` (3 cores) and `bv_commit` (5 cores) ran side by side,
`bv_issue` by the flow command with its report check, bench from X and `top:smoke` then run with
the target's commands. `bv_fdiv_lane` ran by `make pnr` on 5 cores beside `make synth`, with the
routed netlist in every lane for `top:dr3` (`PNR_TEST_UNIT=bv_fdiv_lane PNR_TEST=dr3`). Cells do
not count fill cells.

| Piece | Commit | Flow time | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC |
|---|---|---|---|---|---|---|---|---|---|
| `bv_issue` | f4b6f10 and this release's issue port | 59 min | 14,138 | 1,795 µm² | +362.1 ps | +847.3 ps | +21.9 ps | +10.8 ps | 0 |
| `bv_commit` | f4b6f10 | 92 min | 36,154 | 4,104 µm² | +267.2 ps | +886.1 ps | +79.8 ps | +36.4 ps | 0 |
| `bv_div_lane` | 4266858 | 9 min | 6,199 | 708 µm² | +660.8 ps | +920.3 ps | +8.8 ps | +23.4 ps | 0 |
| `bv_ram_1r1w` | 4266858 | 8 min | 5,922 | 800 µm² | +538.4 ps | +786.7 ps | +11.5 ps | +23.4 ps | 0 |
| `bv_alu_lane` | 4266858 | 17 min | 9,579 | 1,018 µm² | +60.0 ps | +997.5 ps | +20.1 ps | +23.8 ps | 0 |
| `bv_fdiv_lane` | 32ff2f1 | 22 min | 10,563 | 1,237 µm² | +395.4 ps | +1,117.6 ps | +20.6 ps | +22.8 ps | 0 |

Every routed netlist leaves reset with its control outputs known in the bench from X (the bank
has no control output, so nothing is checked in it). `top:smoke` passes with the routed
`bv_issue` and, in a second build, with the routed `bv_commit` in place of their RTL, and `top:dr3`
passes with the routed `bv_fdiv_lane`. The other
20 pieces have not been laid out (see the known issues).
