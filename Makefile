# Brayton-VPU build and check targets

SHELL := /bin/bash
BUILD := build
RTL_F := rtl/bv_vpu.f
TOPS := bv_vpu bv_vpu_reduced
PYTHON ?= python3
VENV := $(BUILD)/venv

.PHONY: all ci lint test coverage fpu-vectors fred-vectors fpconv-vectors spike-ci elab mutants formal model regress synth pnr clean

all: ci

# The tests run once, on builds with coverage counters, and give both the pass and fail list and
# the coverage figures. Lint, elab and formal run beside them, each printed whole when it ends.
# Mutants follow alone, because their builds beside the test builds would pass the machine's
# 23 GB.
ci:
	$(MAKE) --no-print-directory -j4 --output-sync=target lint coverage elab formal
	$(MAKE) --no-print-directory mutants

# Verilator -Wall and slang on each shipped build; waivers with reasons in rtl/bv_lint.vlt
lint:
	@set -e; for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  verilator --lint-only -Wall rtl/bv_lint.vlt -f $(RTL_F) --top-module $$top; \
	  echo "lint: slang $$top"; \
	  slang -q -f $(RTL_F) --top $$top; \
	done
	@echo "lint: 2 builds clean"

# Classes drawn by CI seeds whose line names none
SPIKE_CI_CLASSES := alu,mul,div,fixp,mask,perm,red,mem,smem,imem,seg,ff,fp,fred,csr

# Unit testbenches, top-level tests and the CI subset of Spike replays
COV_OUT := $(BUILD)/coverage

test: fpu-vectors fred-vectors fpconv-vectors spike-ci
	$(PYTHON) dv/bv_run_tests.py --vtrace-dir $(BUILD)/spike/ci

# The same runs built with coverage, then line and branch coverage of rtl/ and the cover points
# of the test plan; exclusions with their reasons in dv/coverage/bv_cov_exclusions.tsv
# A failing test still fails the target, but the figures come first from the data that exists.
coverage: fpu-vectors fred-vectors fpconv-vectors spike-ci
	@tests=0; $(PYTHON) dv/bv_run_tests.py --vtrace-dir $(BUILD)/spike/ci \
	  --coverage $(COV_OUT)/tests || tests=1; \
	figures=0; $(PYTHON) dv/coverage/bv_coverage.py --data $(COV_OUT)/tests --out $(COV_OUT) \
	  || figures=1; \
	if [ $$tests = 1 ]; then echo "coverage: FAIL (a test failed, see the list above)"; fi; \
	[ $$tests = 0 ] && [ $$figures = 0 ]

spike-ci:
	PATH=$(dir $(PYTHON)):$$PATH $(PYTHON) dv/spike/bv_spike_flow.py all --seeds dv/tests/cases/spike_seeds_ci.txt --classes $(SPIKE_CI_CLASSES) --out $(BUILD)/spike/ci -j 4

# softfloat and Spike expected values for the FP lane testbenches
fpu-vectors:
	$(PYTHON) dv/unit/fma/bv_gen_fma_vectors.py
	$(PYTHON) dv/unit/fma/bv_gen_est_vectors.py
	$(PYTHON) dv/unit/fdiv/bv_gen_fdiv_vectors.py
	$(PYTHON) dv/unit/fred/bv_gen_fred_vectors.py

# SoftFloat expected values of the top-level FP reduction tests, kept in dv/tests/cases
fred-vectors:
	$(PYTHON) dv/tests/bv_gen_fred_vectors.py

# SoftFloat expected values of the top-level conversion and NaN-boxing tests, kept in dv/tests/cases
fpconv-vectors:
	$(PYTHON) dv/tests/bv_gen_fpconv_vectors.py

# Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  yosys -q -l $(BUILD)/elab/$$top.log -p "read_slang -f $(RTL_F) --top $$top -D SYNTHESIS; tcl syn/bv_elab_check.tcl"; \
	done
	@echo "elab: 2 builds clean"

# One-line RTL faults from dv/mutants/mutants.tsv, each run against its test on a copy.
# Waivers, with their reasons, are listed in doc/known_issues.rst.
mutants: fpu-vectors fred-vectors
	$(PYTHON) dv/mutants/bv_mutants.py run --jobs 4 --waive M03 M20

# SymbiYosys jobs of the three invariants at the reduced size, after the same properties run as
# concurrent assertions under Verilator. The jobs run side by side, one solver each. A job passes
# only on PASS, and a job listed as formal:<job> in the failing-tests table of doc/known_issues.rst
# is reported as a known failure.
FORMAL_JOBS := sb commit memif_write memif_read
FORMAL_OUT := $(BUILD)/formal

formal:
	@for tool in verilator yosys yosys-abc sby bitwuzla; do \
	  command -v $$tool > /dev/null || { echo "formal: missing tool $$tool"; exit 1; }; \
	done
	@mkdir -p $(FORMAL_OUT)
	@echo "formal: verilator harnesses"
	@verilator --binary --assert --timing -Wno-fatal -DSYNTHESIS --build-jobs 2 -f formal/bv_fv.f \
	  --top-module bv_fv_tb -Mdir $(FORMAL_OUT)/sim -o bv_fv_tb > $(FORMAL_OUT)/sim_build.log 2>&1 \
	  || { tail -n 20 $(FORMAL_OUT)/sim_build.log; exit 1; }
	$(FORMAL_OUT)/sim/bv_fv_tb
	@for job in $(FORMAL_JOBS); do \
	  (cd formal && sby -f bv_fv_$$job.sby -d ../$(FORMAL_OUT)/$$job) > $(FORMAL_OUT)/$$job.log 2>&1 & \
	done; wait
	@fail=0; for job in $(FORMAL_JOBS); do \
	  sby_file=formal/bv_fv_$$job.sby; \
	  mode=$$(sed -n 's/^mode //p' $$sby_file); depth=$$(sed -n 's/^depth //p' $$sby_file); \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_OUT)/$$job.log); \
	  time=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_OUT)/$$job.log); \
	  if [ "$$mode" = bmc ]; then scope="bounded, depth $$depth"; \
	  else scope="unbounded, k-induction depth $$depth"; fi; \
	  echo "formal: $$job $${status:-ERROR} ($$mode, $$scope, $${time:-?} s)"; \
	  if [ "$$status" != PASS ]; then \
	    grep -E "failed assertion|summary" $(FORMAL_OUT)/$$job.log | tail -n 5; \
	    if sed -n '/^Failing tests$$/,/^Targets not met$$/p' doc/known_issues.rst | grep -q "formal:$$job\b"; \
	    then echo "formal: $$job is a known issue"; \
	    else fail=1; fi; \
	  fi; \
	done; exit $$fail

# Murphi protocol models, outside CI
model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in model/*.m; do \
	  name=$$(basename $$m .m); \
	  rumur $$m --output $(BUILD)/model/$$name.c; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  echo "model: $$name"; \
	  timeout 300 $(BUILD)/model/$$name -t 4; \
	done

# Full Spike replay: 2,000 seeds against the 99% target
regress:
	PATH=$(dir $(PYTHON)):$$PATH $(PYTHON) dv/spike/bv_spike_flow.py all --seeds dv/tests/cases/spike_seeds_regress.txt --out $(BUILD)/spike/regress -j 4
	$(PYTHON) dv/bv_run_tests.py --no-unit --top-list /dev/null --vtrace-dir $(BUILD)/spike/regress --jobs 4 --target 99

# Deliberate test bugs in copies of CI traces, each of which the replay must report; outside CI
replay-plants: spike-ci
	$(PYTHON) dv/spike/bv_replay_plants.py --traces $(BUILD)/spike/ci

# Synthesis to ASAP7 and slow-corner timing at 400 MHz, outside CI (SYN_TOP=<unit> for one unit).
# One elaboration writes a checkpoint per unit, the units are synthesized SYN_JOBS at a time,
# and the netlists are timed together. The units of SYN_SPLIT are synthesized as their
# submodules and their own logic, because ABC does not finish bv_perm whole and the lane is laid
# out in the same pieces. Adding bv_lsu gives the cell counts of its layout pieces, but its
# paths then lose the optimization across its submodules. For bv_vpu the top's reset
# distribution is timed as well, on the glue netlist alone, and both timing steps must pass.
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_OUT := $(BUILD)/syn
SYN_TOP ?= bv_vpu
SYN_JOBS ?= 4
SYN_SPLIT ?= bv_perm bv_lane
SYN_NO_SWEEP ?= bv_perm_gather
SYN_CELLS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
SYN_SEQ := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_LIBS = $(foreach c,$(SYN_CELLS),$(SYN_OUT)/lib/asap7sc7p5t_$(c).lib) $(SYN_SEQ)
SYN_ENV = TMPDIR=/tmp BV_SYN_OUT=$(SYN_OUT) BV_SYN_TOP=$(SYN_TOP) BV_SYN_SPLIT="$(SYN_SPLIT)" \
  BV_SYN_NO_SWEEP="$(SYN_NO_SWEEP)" BV_SYN_LIBS="$(SYN_LIBS)" \
  BV_SYN_SEQ_LIB=$(SYN_SEQ) BV_SYN_MACRO_LIB=$(ASAP7_LIB)/fakeram7_64x256.lib

synth:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "synth: FLOW_HOME has no asap7 platform"; exit 1; }
	@rm -rf $(SYN_OUT)/elab $(SYN_OUT)/net
	@mkdir -p $(SYN_OUT)/lib $(SYN_OUT)/log
	@for c in $(SYN_CELLS); do zcat $(ASAP7_LIB)/asap7sc7p5t_$$c.lib.gz > $(SYN_OUT)/lib/asap7sc7p5t_$$c.lib; done
	$(SYN_ENV) yosys -q -l $(SYN_OUT)/log/elab.log -c syn/bv_elab.tcl
	$(SYN_ENV) xargs -a $(SYN_OUT)/elab/modules.txt -P $(SYN_JOBS) -I{} \
	  env BV_SYN_MODULE={} yosys -q -l $(SYN_OUT)/log/{}.log -c syn/bv_synth.tcl
	@set -o pipefail; fail=0; \
	$(SYN_ENV) sta -no_init -no_splash -exit syn/bv_sta.tcl | tee $(SYN_OUT)/log/sta.log || fail=1; \
	if [ "$(SYN_TOP)" = bv_vpu ]; then \
	  $(SYN_ENV) sta -no_init -no_splash -exit syn/bv_reset_sta.tcl | tee $(SYN_OUT)/log/reset_sta.log \
	    || fail=1; \
	fi; exit $$fail

# Layout through the stock OpenROAD flow on ASAP7, outside CI. The design is past 40,000 cells,
# so it is taken piece by piece from pnr/config.mk and pnr/bv_pnr.sdc, the largest first. A
# piece is a unit at full size, a submodule of a unit too large for one layout run, or such a
# unit whole at the reduced build's size (a name ending in _reduced). Detailed routing of a piece
# of 30,000 cells peaks near 10 GB, and its memory grows with its threads (17 GB for the FMA lane
# on 8), so the pieces run one at a time (PNR_JOBS) on 4 cores (PNR_CORES). Every piece must route every net with no router DRC violation and no negative
# setup or hold slack at either corner, as read from the flow's own reports by
# pnr/bv_pnr_check.py. The routed netlist of every piece is then started from X in Icarus by
# pnr/bv_gl_tb.v, with the idle inputs and control outputs of its row in pnr/bv_gl_pieces.tsv,
# and must leave reset with every control output known. Last, the routed netlist of
# PNR_TEST_UNIT replaces its RTL in the top-level testbench for PNR_TEST.
PNR_OUT := $(BUILD)/pnr
PNR_UNITS ?= bv_vrf_reduced bv_lsu_elem bv_perm_reduced bv_fma_lane bv_lsu_st_ctrl bv_scoreboard \
  bv_perm_fred bv_fpu bv_mask bv_mem_if bv_lsu_ptq bv_mdu bv_lsu_wb_ctrl bv_perm_gather bv_alu \
  bv_mul_lane bv_commit bv_lsu_access bv_perm_red bv_issue bv_fdiv_lane \
  bv_alu_lane bv_perm_slide bv_ram_1r1w bv_div_lane bv_lsu_query bv_rst_sync
PNR_JOBS ?= 1
PNR_CORES ?= 4
PNR_TEST_UNIT ?= bv_issue
PNR_TEST ?= smoke
PNR_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
PNR_MODELS := pnr/bv_fakeram7_64x256.v
PNR_NET = $(PNR_OUT)/results/asap7/$(1)/base/6_final.v
# The gate-level testbench is compiled without C++ optimization, which builds in a fraction of
# the time and runs one short test fast enough
PNR_TB_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME has no OpenROAD flow"; exit 1; }
	@mkdir -p $(PNR_OUT)/gl
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) $(addprefix pnr-piece-,$(PNR_UNITS))
	@fail=0; \
	$(PYTHON) pnr/bv_pnr_check.py reports $(PNR_OUT) $(PNR_UNITS) || fail=1; \
	for unit in $(PNR_UNITS); do \
	  gl=$(PNR_OUT)/gl/$$unit; mkdir -p $$gl; \
	  $(PYTHON) pnr/bv_pnr_check.py bench $$unit $(call PNR_NET,$$unit) $$gl/bv_gl_piece.vh > $$gl/sim.log 2>&1 \
	    && iverilog -g2012 -s bv_gl_tb -I $$gl -o $$gl/sim.vvp pnr/bv_gl_tb.v $(call PNR_NET,$$unit) \
	      $(PNR_MODELS) $(PNR_CELLS) >> $$gl/sim.log 2>&1 \
	    && vvp -n $$gl/sim.vvp >> $$gl/sim.log 2>&1; \
	  grep "^pnr:" $$gl/sim.log; grep "^gl: cycle" $$gl/sim.log | head -n 8; grep "^gl: [^c]" $$gl/sim.log; \
	  grep -Eq "^gl: $$unit (control outputs known|has no control output)" $$gl/sim.log \
	    || { echo "pnr: $$unit netlist from X failed, see $$gl/sim.log"; fail=1; }; \
	done; \
	echo "pnr: top:$(PNR_TEST) with the routed $(PNR_TEST_UNIT)"; \
	sed '/\/$(PNR_TEST_UNIT)\.sv$$/d' $(RTL_F) > $(PNR_OUT)/gl/rtl.f; \
	sed 's#^-f $(RTL_F)$$#-f $(PNR_OUT)/gl/rtl.f#' dv/tb/files.f > $(PNR_OUT)/gl/tb.f; \
	if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
	    --x-assign unique --x-initial unique --build-jobs $(PNR_CORES) -MAKEFLAGS "$(PNR_TB_OPT)" \
	    -f $(PNR_OUT)/gl/tb.f \
	    $(call PNR_NET,$(PNR_TEST_UNIT)) $(PNR_CELLS) --top-module tb_top -Mdir $(PNR_OUT)/gl/tb \
	    -o tb_top > $(PNR_OUT)/gl/tb_build.log 2>&1; then \
	  args=$$(sed -n 's/^$(PNR_TEST) \+//p' dv/tests/ci.list); \
	  $(PNR_OUT)/gl/tb/tb_top +TEST=$(PNR_TEST) $$args > $(PNR_OUT)/gl/top_$(PNR_TEST).log 2>&1; \
	  rc=$$?; tail -n 1 $(PNR_OUT)/gl/top_$(PNR_TEST).log; \
	  if [ $$rc != 0 ] || ! grep -Eq "^[1-9][0-9]* passed, 0 failed" $(PNR_OUT)/gl/top_$(PNR_TEST).log; then \
	    echo "pnr: top:$(PNR_TEST) failed"; fail=1; \
	  fi; \
	else \
	  tail -n 20 $(PNR_OUT)/gl/tb_build.log; echo "pnr: top-level build failed"; fail=1; \
	fi; exit $$fail

# One piece through the flow. A piece that stops in the flow lacks its reports, which fails it in
# the report check of make pnr, so the other pieces still run.
pnr-piece-%:
	@echo "pnr: $* started $$(date +%T)"
	@mkdir -p $(PNR_OUT)
	@rm -rf $(foreach stage,logs objects reports results,$(PNR_OUT)/$(stage)/asap7/$*)
	@$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_OUT) BV_ROOT=$(CURDIR) BV_PNR_UNIT=$* \
	  NUM_CORES=$(PNR_CORES) finish > $(PNR_OUT)/$*.log 2>&1 \
	  && echo "pnr: $* ended $$(date +%T)" \
	  || { tail -n 20 $(PNR_OUT)/$*.log; echo "pnr: $* stopped in the flow $$(date +%T)"; }

clean:
	rm -rf $(BUILD)
