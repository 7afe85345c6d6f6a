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
| `dv/` | Top-level testbench, unit testbenches, Spike trace flow, mutation table |
| `model/` | Murphi models of the commit, abort and translation protocol |
| `syn/` | Elaboration checks run by `make elab`, Yosys and OpenSTA scripts and the SDC of `make synth` |
| `pnr/` | Config and SDC of `make pnr` for the stock OpenROAD flow, and the Icarus benches of routed unit netlists |

The shipped builds are `bv_vpu` (default configuration) and `bv_vpu_reduced` (VLEN 128, two
lanes, 128-bit AXI), which is the size used for proofs and the reduced smoke test.

## Running

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on both builds), `make test` (unit
testbenches, top-level tests and a CI subset of Spike replays under Verilator with assertions
on), `make elab` (Yosys elaboration of both builds with no latch, loop, undriven or multiply
driven net), `make formal` (SymbiYosys proofs of the three invariants at the reduced size, with
the same properties run under Verilator) and `make mutants` (the one-line faults of
`dv/mutants/mutants.tsv`, each run against its test). Lint, test, elab and formal run side by
side, and the mutants follow. Tests listed in `doc/known_issues.rst` are run and reported as known
failures without failing the command. `make coverage` runs the tests of `make test` with
Verilator's line, branch and cover-point counters built in, and checks line and branch coverage
of `rtl/` against 90% and every cover point of the test plan (`doc/verification.rst`, Code
coverage). It has not run to the end on the full test set, so it has no figures and is not part of
`make ci` (see the known issues).
`.ci/run`
installs the packages these use and then runs the same command. `make model` runs the Murphi
models with rumur, `make regress` runs the full Spike replay, `make replay-plants` checks that
the replay reports deliberately wrong traces, and `make synth` synthesizes the default build to
ASAP7 with Yosys and times it with OpenSTA at the slow corner against 2,500 ps (`SYN_TOP=<unit>`
times one unit alone); none of them is part of CI. `make synth` elaborates the design once,
synthesizes every unit from that checkpoint in its own Yosys run (`SYN_JOBS`, 4 by default) and
the top's glue with the units as black boxes, and then links all netlists in OpenSTA and times
them as one design, so paths between units are timed whole. Reports go to `build/syn`.
`make pnr` lays out single units with the stock OpenROAD flow and checks their netlists (see the
layout section below), with reports in `build/pnr`.

Tools: Verilator 5.052, ccache, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla, Verible, Python 3, and for `make synth` and `make pnr` OpenROAD-flow-scripts with its ASAP7 platform (`FLOW_HOME`) and Icarus Verilog. The Spike flow uses
the Debian packages `gcc-riscv64-unknown-elf` and `picolibc-riscv64-unknown-elf` and the PyPI
packages `spike` and `softfloatpy`.

## Features

Built and tested at the top level:

- Issue queue of 8 and decode of the whole RVV 1.0 instruction set, with every legality check,
  `vsetvl` family, vector CSRs and the custom bus-error syndrome CSR `vbuserr` (0x5C0).
- 16-tag commit window with in-order commit responses and completion reports, precise
  exceptions, flush with restore of the committed `vtype`, `vl`, `vxrm` and `vstart`, and
  interrupt abort with `quiesced` (worst case seen in the tests: 70 cycles against the 96 limit).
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
  store in a probe pass before its first write, and reports read errors of these loads as
  precise access faults.

## Measured results

Figures from `make test` on the default build unless stated otherwise.

| Target | Required | Measured | Where |
|---|---|---|---|
| Kernel A, last R beat to WLAST | at most 12 cycles | 11 cycles | `top:kernel_a` |
| Kernel B, FMA EGs per cycle at 30-cycle memory | at least 0.9 | 0.906 (512 EGs in 565 cycles) | `top:kernel_b` |
| Interrupt to `quiesced` | at most 96 cycles | 70 cycles worst seen | `top:intr_latency` (58 over 132 aborts), `top:trev_pend` (70 over 36), `top:trev_v0_abort` (68 over 40), `top:trev_abort` (66 over 80), `top:intr_fred`, `top:dr3`, `top:dr4`, `top:dr10`, `top:dr11`, `top:dr12`, `top:rev4`, `top:rev5`, `top:karev_abort` |
| Streams of one-EG mask logic, slides and both interleaved | 1 EG per cycle | 1.000, 1.000 and 1.000 | `top:short_stream` |
| Element-path reads: strided, segment, indexed within a page | one element per cycle | 1.00, 1.00 and 1.00 reads per cycle | `top:mem_rate_stride`, `top:mem_rate_seg`, `top:mem_rate_index` |
| Reads outstanding (30-cycle memory), translations outstanding (indexed, a page per element) | 16 and 4 | 16 and 4 | `top:mem_reads_out`, `top:mem_xlat_out` |
| Two strided loads in a row at 30-cycle memory | overlapped | the second sends its first read 12 cycles before the first's last R beat | `top:mem_elem_overlap` |
| Divide by 9 through `vmulh` | equal to integer division | 64 of 64 elements | `top:div9` |
| Spike replays, CI subset (34 seeds, every class) | all match | 34 of 34 | `make test` |
| Spike replays, 2,000 seeds | 99% | 99.90% (1,998 of 2,000; seeds 1136 and 1332 failed the store-order check through a fault of the check, and both match when replayed alone after its correction; the full run was not repeated). Measured on the RTL of an earlier release and not repeated on this one. Traces of `make regress` replayed with the `make test` testbench binary in 11 min 43 s on 3 jobs; building the 2,000 traces took 46 min on 4 jobs of a loaded machine | `make regress` (traces), `doc/verification.rst` |
| Invariants in SymbiYosys at VLEN 128, two lanes | proved | no EG read before its producer writes it: proved unbounded on the scoreboard (k-induction); no write at or past a faulting `vstart`: holds to depth 12 on the commit unit; no AXI response lost or duplicated and stores in order: holds to depth 10 on the memory interface. The last two are bounded (see known issues) | `make formal` |
| Length of `.ci/run` (lint, test, elab, formal, mutants) | about half an hour | 21 min 43 s in a fresh clone on 8 idle cores, installs included, on the previous release; 32 min 30 s on this one while a layout and a synthesis run shared the machine | `.ci/run`, `doc/verification.rst` |
| Line and branch coverage of `rtl/`, cover points | 90%, every point hit | not measured: no full run has finished (see the known issues) | `make coverage` |
| Murphi models | no error | no error in the last run (5,885,114 and 3,234,539 states) | `make model` |
| 400 MHz on ASAP7 | no negative slack | not met: worst slack -2,526 ps (`bv_mask`) before placement, with `bv_perm` not timed (see below and the known issues) | `make synth`; `make pnr` takes only `bv_issue` (see the known issues) |

### Timing at 400 MHz

Worst setup slack per unit from the netlists of `make synth` on the default build: ASAP7 RVT
cells at the slow corner against the 2,500 ps clock, before placement, data pins only (the reset
and clock nets are unbuffered until layout). Ports carry 750 ps of external delay. The netlists
of all units are linked, so a path is charged to the unit of its endpoint wherever it starts.
The run took this release's RTL before its last two LSU changes (the store AW sent ahead of its
first beat's answers, and the overlap of element-path loads). `bv_perm` was still in ABC when the
timing step (`syn/bv_sta.tcl`) was run by hand with its netlist left out, so it is a black box
and no path into or through it is timed. The first column is the previous whole-design run.

| Unit | Earlier run | Endpoints | Failing | Worst slack |
|---|---|---|---|---|
| `bv_issue` | +709 ps | 1,880 | 0 | +709 ps |
| `bv_commit` | +462 ps | 2,993 | 0 | +427 ps |
| `bv_scoreboard` | -2,268 ps | 960 | 112 | -1,439 ps |
| `bv_vrf` | -2,509 ps | 1,912 | 161 | -1,707 ps |
| `bv_lane` (each of 4) | -2,549 ps | 8,873 | 69 | -1,743 ps |
| `bv_fpu` | -3,068 ps | 7,400 | 844 | -2,288 ps |
| `bv_mdu` | -3,094 ps | 5,860 | 836 | -2,288 ps |
| `bv_mem_if` | -2,996 ps | 9,075 | 931 | -2,297 ps |
| `bv_alu` | -3,084 ps | 4,492 | 835 | -2,322 ps |
| `bv_lsu` | -6,742 ps | 14,798 | 2,634 | -2,375 ps |
| `bv_mask` | -3,266 ps | 3,759 | 1,708 | -2,526 ps |
| output ports | +557 ps | 726 | 0 | +556 ps |
| `bv_perm` | not timed | | | not timed |

The changes between the two runs took 700 to 830 ps off every failing unit and 4.4 ns off the LSU.
The v0 copy in `bv_vrf` no longer forwards a write in its write cycle (a masked reader starts a
cycle later instead), the LSU's first-active-element check is a prefix OR and OR trees instead of a
512-step loop, and the mask and permute units raise their bank requests from a register with a held
scoreboard answer. What is left is one chain per cycle. Every worst path now starts at commit's
abort tag register. The worst one (to `bv_mask`) passes the abort compare in commit, the LSU's
scoreboard question, the LSU's write grant in the register-file arbiter, the scoreboard a second
time (where the granted LSU announce counts as written for every other unit), the arbiter again and
the mask unit's context update, 114 cells arriving at 4,992 ps. The cut for it (the scoreboard
counting only fixed-latency announces in their announce cycle, a registered abort, step EGs and
grant compares from registers) was written, but it made `top:intr_latency` hang and is not in the
RTL (see the known issues). The figures include the buffer chains that ABC builds on high-fanout
nets. The stock layout flow removes those buffers before it buffers the placed design, so paths with
long buffer chains read worse here than they will after placement.

### Layout of single units

`make pnr` runs the stock OpenROAD flow (`FLOW_HOME`, its own Makefile and `config.mk`
variables) on ASAP7. The default build is far past 40,000 cells, so the flow takes one unit at a
time, whole, from one config (`pnr/config.mk`) and one SDC (`pnr/bv_pnr.sdc`). `PNR_UNITS`
names the units and is `bv_issue` by default, and the flow uses two cores (`PNR_CORES`). The
SDC sets the 2,500 ps clock and separate minimum and maximum delays on every port (750 ps and
50 ps on inputs, 750 ps and -50 ps on outputs, each with its reason in the file), with no timing
exception. Setup is timed at the slow corner (WC) and hold at the fast one (BC).

A unit passes when the flow routes every net, the detailed router leaves no DRC violation, and
the worst setup and hold slack over both corners after extraction are not negative, all read
from the flow's own reports by `pnr/bv_pnr_check.py`. Its routed netlist is then started from X
in Icarus with the PDK's cell models (`pnr/bv_gl_<unit>_tb.v`), with idle control inputs and
unknown data, and every control output must be known through reset and after it. Last, the
routed netlist of `PNR_TEST_UNIT` (`bv_issue`) replaces that unit's RTL in the top-level
testbench, which must pass `top:smoke` (`PNR_TEST`) under Verilator.
