# Keene-TLB lint, elaboration, tests and synthesis

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-print-directory
.DEFAULT_GOAL := ci

JOBS ?= $(shell nproc)
TOP := kt_top
KT_F ?= rtl/kt.f
KT_SIM_F ?= rtl/kt_sim.f
LINT_MODELS := rtl/lib/sim/fakeram7_128x64.sv rtl/lib/sim/ICGx1_ASAP7_75t_R.sv
LINT_WAIVERS := rtl/lint_waivers.vlt
SV_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2

# Source files of a file list, through its nested -f lists
list_files = $(foreach list,$(shell sed -n 's/^-f //p' $(1)),$(call list_files,$(list))) \
  $(shell sed -n '/^[^-+/].*\.sv$$/p' $(1))

# Tests
TESTS ?=
TEST_TIMEOUT ?= 600

# On the reduced-size build the top-level tests that depend on the full sizes are reported as
# skipped, with the reasons given in dv/tests/reduced_skip.list
REDUCED_SIM_F := syn/reduced/kt_sim.f
TEST_SKIP = $(if $(filter $(REDUCED_SIM_F),$(KT_SIM_F)),dv/tests/reduced_skip.list)
TOP_TESTS = $(sort $(shell awk '!/^[[:space:]]*\#/ && NF >= 2 { print $$1 }' dv/tests/tests.list))
UNITS := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/*.sv))))
TOP_TB_FILES = $(filter %_pkg.sv,$(wildcard dv/ref/*.sv)) \
  $(filter-out %_pkg.sv,$(wildcard dv/ref/*.sv)) \
  $(filter %_pkg.sv,$(wildcard dv/tb/*.sv)) \
  $(filter-out %_pkg.sv,$(wildcard dv/tb/*.sv))
unit_tb_files = $(filter %_pkg.sv,$(wildcard dv/unit/$(1)/*.sv)) \
  $(filter-out %_pkg.sv,$(wildcard dv/unit/$(1)/*.sv)) $(wildcard dv/unit/$(1)/*.c)

# Random initial state comes from --x-initial unique with +verilator+rand+reset+2
# at run time. Warnings stay visible in each build log but do not stop a build.
SIM_FLAGS := --cc --exe --main --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique

# Line, branch and cover-point coverage is collected on every test run, so that
# each testbench is built once. Mutant copies build without it.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
  SIM_FLAGS += --coverage-line --coverage-user
endif

# A selection of tests builds only the testbenches it needs
ifneq ($(strip $(TESTS)),)
  BUILD_UNITS := $(filter $(patsubst tb_%,%,$(filter tb_%,$(TESTS))),$(UNITS))
  BUILD_TOP := $(if $(filter-out tb_%,$(TESTS)),$(if $(wildcard dv/tb/*.sv),yes))
else
  BUILD_UNITS := $(UNITS)
  BUILD_TOP := $(if $(wildcard dv/tb/*.sv),yes)
endif
# The top-level testbench is the largest build and starts first
TB_STAMPS := $(if $(BUILD_TOP),build/test/top/built) $(BUILD_UNITS:%=build/test/unit/%/built)

.PHONY: ci lint lint-files lint-verilator lint-slang lint-format elab test test-build \
  coverage formal format model raster-frame regress synth synth-gate budgets pnr pnr-unit gatesim mutants \
  mutants-ci FORCE

# Every stage runs even when an earlier one fails, each into its own log under build/ci.
# At the end the logs are printed in order with the stage times, and the test log last. The test build
# starts first because the tests wait for it, and lint, elaboration and the proofs run beside
# it at a lower priority. The mutants run on their own copies beside everything else, at the
# lowest priority, so that the tests keep the cores they need.
# A stage's CPU seconds are those of every process of it that was waited for, so they show
# what the stage asks of a shared machine beside its wall time.
CI_STAGES := lint elab formal mutants coverage test
ci_stage = ( TIMEFORMAT='%0R %0U %0S'; \
  { time if $(2) > build/ci/$(1).log 2>&1; then echo 0; else echo 1; fi > build/ci/$(1).status; } \
  2> build/ci/$(1).clock; read -r wall user system < build/ci/$(1).clock; \
  echo "CI $(1) took $$wall s, $$((user + system)) CPU s" > build/ci/$(1).time )

ci:
	@rm -rf build/ci; mkdir -p build/ci; \
	$(call ci_stage,test,$(MAKE) test) & tests=$$!; \
	$(call ci_stage,mutants,nice -n 10 $(MAKE) mutants-ci) & \
	$(call ci_stage,lint,nice -n 5 $(MAKE) lint) & \
	$(call ci_stage,elab,nice -n 5 $(MAKE) elab) & \
	$(call ci_stage,formal,nice -n 5 $(MAKE) formal) & \
	wait $$tests; $(call ci_stage,coverage,$(MAKE) coverage); wait; \
	status=0; \
	for stage in $(CI_STAGES); do \
	  [[ $$(cat build/ci/$$stage.status) == 0 ]] || status=1; \
	  [[ $$stage == test ]] || cat build/ci/$$stage.log; \
	done; \
	cat $(CI_STAGES:%=build/ci/%.time) build/ci/test.log; \
	exit $$status

# Lint. Each size variant has its own file lists, which must match the product's apart from
# the size package.
SIZE_VARIANTS := syn/reduced syn/gate

lint: lint-files lint-verilator lint-slang lint-format

lint-files:
	@status=0; \
	for file in $$(find rtl -name '*.sv' -not -path 'rtl/lib/sim/*' -not -path 'rtl/sva/*' | sort); do \
	  [[ " $(call list_files,$(KT_F)) " == *" $$file "* ]] || \
	    { echo "LINT $$file is not in $(KT_F)"; status=1; }; \
	done; \
	for file in $$(find rtl/lib/sim rtl/sva -name '*.sv' 2>/dev/null | sort); do \
	  [[ " $(call list_files,$(KT_SIM_F)) $(LINT_MODELS) " == *" $$file "* ]] || \
	    { echo "LINT $$file is not in $(KT_SIM_F)"; status=1; }; \
	done; \
	for file in $(call list_files,$(KT_F)) $(call list_files,$(KT_SIM_F)); do \
	  test -f "$$file" || { echo "LINT $$file is listed but missing"; status=1; }; \
	done; \
	for variant in $(SIZE_VARIANTS); do \
	  test -f $$variant/kt_size_pkg.sv || { echo "LINT $$variant/kt_size_pkg.sv is missing"; status=1; }; \
	  for list in kt_common.f kt.f kt_sim.f; do \
	    diff <(sed -e '/^\/\//d' -e "s|^rtl/pkg/kt_size_pkg.sv$$|$$variant/kt_size_pkg.sv|" \
	      -e "s|^-f rtl/kt_common.f$$|-f $$variant/kt_common.f|" rtl/$$list) \
	      <(sed '/^\/\//d' $$variant/$$list) > /dev/null || \
	      { echo "LINT $$variant/$$list differs from rtl/$$list in more than the sizes"; status=1; }; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "LINT file lists complete"; fi; \
	exit $$status

# The way macro and the clock-gating cell have no RTL in the synthesis list, so
# lint reads their behavioural models
lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(KT_F) $(LINT_MODELS)
	@echo "LINT verilator clean"

lint-slang:
	slang --top $(TOP) -Wextra -Werror -q -f $(KT_F) $(LINT_MODELS)
	slang --top $(TOP) -Wextra -Werror -q -f $(KT_SIM_F)
	@echo "LINT slang clean"

lint-format:
	@status=0; \
	for file in $(SV_FILES); do \
	  verible-verilog-format $(VERIBLE_FLAGS) --verify "$$file" > /dev/null 2>&1 || \
	    { echo "LINT $$file needs make format"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "LINT format clean"; fi; \
	exit $$status

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace $(SV_FILES)

# Elaboration
elab:
	@mkdir -p build/elab
	@KT_F=$(KT_F) yosys -q -l build/elab/elab.log -c syn/elab.tcl || \
	  { grep -i -A12 'error' build/elab/elab.log | head -n 60; exit 1; }

# Tests
test:
	@rm -rf build/test/runs
	@start=$$SECONDS; $(MAKE) -k -j$(JOBS) test-build || true; \
	  echo "BUILD all testbenches took $$((SECONDS - start)) s"
	@JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) TEST_SKIP=$(TEST_SKIP) \
	  bash scripts/run_tests.sh $(TESTS)

test-build: $(TB_STAMPS)

build/test/unit/%/built: FORCE
	@mkdir -p $(@D); rm -f $@
	@echo "BUILD tb_$*"
	@start=$$SECONDS; if verilator $(SIM_FLAGS) --top-module tb_$* -Mdir $(@D)/obj -o Vtb_$* \
	    +incdir+dv/unit/$* -CFLAGS -I$(CURDIR)/include \
	    -f $(KT_SIM_F) $(call unit_tb_files,$*) > $(@D)/build.log 2>&1 && \
	  $(MAKE) -C $(@D)/obj -f Vtb_$*.mk >> $(@D)/build.log 2>&1; then \
	  touch $@; echo "BUILD tb_$* took $$((SECONDS - start)) s"; \
	else \
	  echo "BUILD tb_$* failed, see $(@D)/build.log"; tail -n 20 $(@D)/build.log; \
	fi

build/test/top/built: FORCE
	@mkdir -p $(@D); rm -f $@
	@echo "BUILD tb_top"
	@start=$$SECONDS; if verilator $(SIM_FLAGS) --top-module tb_top -Mdir $(@D)/obj -o Vtb_top \
	    +incdir+dv/tb +incdir+dv/ref +incdir+dv/tests \
	    -f $(KT_SIM_F) $(TOP_TB_FILES) > $(@D)/build.log 2>&1 && \
	  $(MAKE) -C $(@D)/obj -f Vtb_top.mk >> $(@D)/build.log 2>&1; then \
	  touch $@; echo "BUILD tb_top took $$((SECONDS - start)) s"; \
	else \
	  echo "BUILD tb_top failed, see $(@D)/build.log"; tail -n 20 $(@D)/build.log; \
	fi

FORCE:

# Coverage of the last make test
coverage:
	@bash scripts/coverage.sh

# Proofs with SymbiYosys, each harness in dv/formal. A harness listed in
# dv/formal/known_failures.list with the properties that are known to fail is
# reported but does not fail the target, as long as every other property is
# proved and only listed properties fail. An error, a time-out, an undecided
# property or any other counterexample fails it.
FORMAL_JOBS := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))
FORMAL_KNOWN := dv/formal/known_failures.list

formal:
	@mkdir -p build/formal; status=0; \
	test -n "$(FORMAL_JOBS)" || { echo "FORMAL no harness in dv/formal"; exit 1; }; \
	printf '%s\n' $(FORMAL_JOBS) | xargs -P $(JOBS) -I {} bash -c \
	  'rm -rf build/formal/$$0; start=$$(date +%s); \
	  (cd dv/formal && timeout 900 sby -f $$0.sby -d ../../build/formal/$$0) > build/formal/$$0.log 2>&1; \
	  echo $$(( $$(date +%s) - start )) > build/formal/$$0.seconds' {}; \
	for job in $(FORMAL_JOBS); do \
	  seconds=$$(cat build/formal/$$job.seconds); \
	  log=build/formal/$$job.log; \
	  engine="$$(sed -n 's/^\[engines\]//;/^abc\|^smtbmc/p' dv/formal/$$job.sby | head -n 1)"; \
	  depth="$$(sed -n 's/^depth /, depth /p' dv/formal/$$job.sby | head -n 1)"; \
	  listed="$$(awk -v job=$$job '$$1 == job { print $$2 }' $(FORMAL_KNOWN))"; \
	  failed="$$(sed -n 's/.*failed assertion [^ .]*\.\([^ ]*\) at .*/\1/p' $$log | sort -u | paste -sd, -)"; \
	  unlisted="$$(tr , '\n' <<< "$$failed" | grep -vxF -f <(tr , '\n' <<< "$$listed") || true)"; \
	  if grep -q 'DONE (PASS' $$log; then \
	    echo "FORMAL $$job proved ($$engine$$depth, $$seconds s)"; \
	    if [ -n "$$listed" ]; then echo "FORMAL $$job is listed in $(FORMAL_KNOWN) but proved"; fi; \
	  elif [ -n "$$listed" ] && grep -q 'DONE (FAIL' $$log && grep -q 'Undecided = 0\.' $$log && \
	      [ -n "$$failed" ] && [ -z "$$unlisted" ]; then \
	    echo "FORMAL $$job fails as listed in $(FORMAL_KNOWN) ($$failed; $$engine, $$seconds s)"; \
	  else \
	    echo "FORMAL $$job not proved, see $$log"; \
	    grep -E 'failed assertion|ERROR|DONE' $$log | head -n 5; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# The raster trace over a whole 3840 x 2160 frame, outside CI because it runs for about
# 2.1 million cycles
RASTER_FRAME_DIR := build/raster-frame

raster-frame:
	@$(MAKE) test-build TESTS=raster_trace
	@mkdir -p $(RASTER_FRAME_DIR)
	@status=0; build/test/top/obj/Vtb_top +test=raster_trace +seed=30 +raster_first_row=0 \
	  +raster_rows=34 +verilator+rand+reset+2 +verilator+seed+30 \
	  +verilator+coverage+file+$(RASTER_FRAME_DIR)/coverage.dat \
	  > $(RASTER_FRAME_DIR)/run.log 2>&1 || status=$$?; \
	grep -E '^(MEASURE|RESULT|INFO raster|ERROR)' $(RASTER_FRAME_DIR)/run.log; \
	grep -q '^RESULT raster_trace PASS$$' $(RASTER_FRAME_DIR)/run.log && \
	  grep -q '^RESULT raster_trace.stall PASS$$' $(RASTER_FRAME_DIR)/run.log && [[ $$status == 0 ]]

# The top-level tests over many seeds, outside CI. Each test runs on seeds 1001 up with the
# plusargs of its line in dv/tests/tests.list, and the seed draws the memory latencies,
# backpressure, traffic, the ring model's clock phase and timing, and the instance's node ID.
# Every test of the list runs here except ref_selfcheck, which exercises only the reference
# model, and desc_overlap and the raster traces, whose figures are measured at fixed latencies
# without interleaving and are meant not to change with the seed. With REGRESS_REDUCED=1, the
# default, the top-level tests then run once more on the reduced-size build, without those of
# dv/tests/reduced_skip.list. That pass rebuilds build/test/top at reduced sizes.
REGRESS_SEEDS ?= 25
REGRESS_REDUCED ?= 1
REGRESS_FIXED := ref_selfcheck desc_overlap raster_trace raster_4k_s1 raster_4k_s2
REGRESS_TESTS ?= $(filter-out $(REGRESS_FIXED),$(TOP_TESTS))
REGRESS_DIR := build/regress

# The two-entry L2 context table of the gate-level sizes meets a case that larger tables never do
GATE_SIM_F := syn/gate/kt_sim.f
GATE_TESTS := tb_l2tlb gate_ctx_reuse

regress:
	@$(MAKE) -j$(JOBS) test-build TESTS="$(REGRESS_TESTS)" COVERAGE=0
	@status=0; REGRESS_DIR=$(REGRESS_DIR) REGRESS_SEEDS=$(REGRESS_SEEDS) JOBS=$(JOBS) \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) bash scripts/regress.sh $(REGRESS_TESTS) || status=1; \
	if [[ $(REGRESS_REDUCED) == 1 ]]; then \
	  echo "Top-level tests on the reduced-size build ($(REDUCED_SIM_F))"; \
	  $(MAKE) test KT_SIM_F=$(REDUCED_SIM_F) COVERAGE=0 TESTS="$(TOP_TESTS)" || status=1; \
	fi; \
	echo "L2 tag tests on the gate-level size build ($(GATE_SIM_F))"; \
	$(MAKE) test KT_SIM_F=$(GATE_SIM_F) COVERAGE=0 TESTS="$(GATE_TESTS)" || status=1; \
	exit $$status

# Model checking, outside CI
model:
	$(MAKE) -C dv/model

# Synthesis and timing on ASAP7, outside CI. SYNTH_TOP names a unit to
# synthesize alone (for example SYNTH_TOP=kt_l2tlb), timed with its port budgets.
# The stock flow names the netlist and its SDC as two targets of one Yosys
# rule, so a parallel make starts two Yosys runs on the same files. We run the
# flow serially and let Yosys use SYNTH_THREADS threads instead.
SYNTH_TOP ?= kt_top
SYNTH_THREADS ?= 3
SYNTH_SDC := syn/constraints.sdc
ifeq ($(SYNTH_TOP),kt_top)
  SYNTH_DIR := build/synth
else
  SYNTH_DIR := build/synth_$(SYNTH_TOP)
endif
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/$(SYNTH_TOP)/base
ORFS = YOSYS_MAX_THREADS=$(SYNTH_THREADS) $(MAKE) -j1 -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYNTH_DIR) KT_F=$(CURDIR)/$(KT_F) \
  KT_TOP=$(SYNTH_TOP)

# The way macros sit in the L2 and the clock gates in kt_power, so only the
# full design and those units have them. Every flop without reset must belong
# to an array in syn/unreset.list, which names each array by its unit and its
# path inside it, so that a unit run is held to the same list. A flop that Yosys
# made without an RTL name must be proved to copy a named reset flop (see
# scripts/copy_proof.py), with the proofs in reset_copies.log.
synth:
	@test -n "$${FLOW_HOME:-}" || { echo "SYNTH FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(ORFS) synth
	@$(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' > $(SYNTH_DIR)/lib_files.txt
	@cp $(SYNTH_DIR)/reports/asap7/$(SYNTH_TOP)/base/synth_stat.txt $(SYNTH_DIR)/cells.txt
	@[ "$(SYNTH_TOP)" != kt_top ] || grep -q 'design hierarchy' $(SYNTH_DIR)/cells.txt || \
	  { echo "SYNTH no hierarchy section in synth_stat.txt"; exit 1; }
	@status=0; cd $(SYNTH_DIR) && LIB_FILES="$$(cat lib_files.txt)" TOP=$(SYNTH_TOP) \
	  MACROS=$(if $(filter kt_top kt_l2tlb,$(SYNTH_TOP)),8,0) \
	  CLOCK_GATES=$(if $(filter kt_top kt_power,$(SYNTH_TOP)),7,0) \
	  NETLIST=$(CURDIR)/$(SYNTH_RESULTS)/1_2_yosys.v SDC=$(CURDIR)/$(SYNTH_SDC) \
	  sta -no_init -no_splash -exit $(CURDIR)/syn/timing.tcl > timing.txt 2>&1 || status=$$?; \
	if grep -q 'design hierarchy' cells.txt; then \
	  awk '/Count including submodules/ { blocks++ } \
	    blocks == 1 && NF == 3 && $$1 ~ /^[0-9]+$$/ { print "SYNTH cells", $$1, "area", $$2, $$3 }' cells.txt; \
	else \
	  awk 'NF == 3 && $$3 == "cells" { print "SYNTH cells", $$1, "area", $$2; exit }' cells.txt; \
	fi; \
	grep '^SYNTH' timing.txt || true; \
	echo "Reports: $(SYNTH_DIR)/cells.txt, $(SYNTH_DIR)/timing.txt, $(SYNTH_DIR)/reset_copies.log"; \
	python3 $(CURDIR)/scripts/reset_check.py $(CURDIR)/$(SYNTH_RESULTS)/1_2_yosys.v \
	  $(CURDIR)/$(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil $(SYNTH_TOP) \
	  $(CURDIR)/syn/unreset.list --libs lib_files.txt --proof-log reset_copies.log || status=1; \
	exit $$status

# Port budgets of the layout units, written into syn/constraints.sdc from the
# netlist of a full make synth (BUDGET_NETLIST, this tree's own by default)
BUDGET_NETLIST ?= build/synth/results/asap7/kt_top/base/1_2_yosys.v
BUDGET_DIR := build/budgets
BUDGET_UNITS = $(PNR_UNITS) kt_ptw kt_l2tlb kt_utlb
FLOW_LIBS = $(MAKE) -s -C build -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUDGET_DIR) print-$(1) | sed -n 's/^$(1): //p'

budgets:
	@test -n "$${FLOW_HOME:-}" || { echo "BUDGET FLOW_HOME is not set"; exit 1; }
	@test -f $(BUDGET_NETLIST) || { echo "BUDGET no netlist $(BUDGET_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUDGET_DIR)
	@for unit in $(BUDGET_UNITS); do \
	  UNIT=$$unit PORTS=$(BUDGET_DIR)/$$unit.ports KT_F=$(KT_F) yosys -q -c syn/ports.tcl || exit 1; \
	done
	@status=0; WC_LIB_FILES="$$($(call FLOW_LIBS,WC_LIB_FILES))" \
	  BC_LIB_FILES="$$($(call FLOW_LIBS,BC_LIB_FILES))" PORT_DIR=$(BUDGET_DIR) \
	  NETLIST=$(BUDGET_NETLIST) SDC=syn/constraints.sdc \
	  sta -no_init -no_splash -exit syn/budgets.tcl > $(BUDGET_DIR)/budgets.txt 2>&1 || status=$$?; \
	grep '^BUDGET' $(BUDGET_DIR)/budgets.txt || tail -n 20 $(BUDGET_DIR)/budgets.txt; \
	echo "Report: $(BUDGET_DIR)/budgets.txt"; \
	exit $$status

# Placement and routing on ASAP7, outside CI, one unit at a time because the
# full-size design is far past what one layout run can take. PNR_TOP names one
# unit, and without it every unit of PNR_UNITS is laid out in turn. Each unit
# gets the port budgets of syn/constraints.sdc (see make budgets), and
# scripts/pnr_report.py fails the run on an unrouted net, a router DRC
# violation or negative setup or hold slack at either corner. The micro-TLB,
# the L2 and the walker are too large for one run at full size and are left
# out of PNR_UNITS until they have reduced-size variants.
PNR_UNITS := kt_regs kt_power kt_fault kt_inv_node kt_ctx
PNR_TOP ?=
PNR_THREADS ?= 4
PNR_HOME ?= build

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "PNR FLOW_HOME is not set"; exit 1; }
	@status=0; for unit in $(or $(PNR_TOP),$(PNR_UNITS)); do \
	  $(MAKE) pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	exit $$status

# kt_inv is laid out with its ring node, through the wrapper in syn/
PNR_DIR = $(PNR_HOME)/pnr_$(PNR_UNIT)
PNR_EXTRA = $(if $(filter kt_inv_node,$(PNR_UNIT)),$(CURDIR)/syn/kt_inv_node.sv)
PNR_FLOW = $(MAKE) -j1 -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) KT_F=$(CURDIR)/$(KT_F) \
  KT_TOP=$(PNR_UNIT) KT_EXTRA_FILES="$(PNR_EXTRA)" NUM_CORES=$(PNR_THREADS) \
  YOSYS_MAX_THREADS=$(PNR_THREADS)

pnr-unit:
	@mkdir -p $(PNR_DIR)
	@echo "PNR $(PNR_UNIT) in $(PNR_DIR), log $(PNR_DIR)/flow.log"
	@status=0; $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	[[ $$status == 0 ]] || { echo "PNR $(PNR_UNIT) flow failed ($$status)"; tail -n 20 $(PNR_DIR)/flow.log; }; \
	python3 scripts/pnr_report.py $(PNR_UNIT) $(PNR_DIR) && [[ $$status == 0 ]]

# Gate-level test of a synthesized netlist in Icarus Verilog, started from X, outside CI.
# The default netlist is the one of the gate-level size variant, which make synth-gate writes
# into build/synth_gate, and GATE_NETLIST names another. The macros run on their behavioural
# model, because the platform's own fakeram7 Verilog files are empty stubs. A time-out, a
# failed compile or a run without its PASS line fails the target.
GATE_SYNTH_DIR := build/synth_gate
GATE_NETLIST ?= $(GATE_SYNTH_DIR)/results/asap7/kt_top/base/1_2_yosys.v
GATE_DIR := build/gatesim
GATE_TIMEOUT ?= 7200
GATE_MODELS := rtl/lib/sim/fakeram7_128x64.sv
ASAP7_CELLS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v \
  SIMPLE_RVT_TT_201020.v)
GATE_FILES = $(GATE_NETLIST) $(ASAP7_CELLS) $(GATE_MODELS) dv/gate/tb_gate.sv

synth-gate:
	$(MAKE) synth KT_F=syn/gate/kt.f SYNTH_DIR=$(GATE_SYNTH_DIR)

gatesim:
	@test -n "$${FLOW_HOME:-}" || { echo "GATESIM FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_FILES); do \
	  test -f "$$file" || { echo "GATESIM $$file is missing"; exit 1; }; \
	done
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	iverilog -g2012 -DKT_NETLIST -s tb_gate -o $(GATE_DIR)/tb_gate.vvp $(GATE_FILES) \
	  > $(GATE_DIR)/compile.log 2>&1 || \
	  { echo "GATESIM compile failed, see $(GATE_DIR)/compile.log"; tail -n 20 $(GATE_DIR)/compile.log; exit 1; }; \
	compiled=$$(date +%s); status=0; \
	! grep -A1 'expects [0-9]* bit(s), given' $(GATE_DIR)/compile.log || \
	  { echo "GATESIM port width mismatch, see $(GATE_DIR)/compile.log"; exit 1; }; \
	timeout $(GATE_TIMEOUT) stdbuf -oL vvp -n $(GATE_DIR)/tb_gate.vvp > $(GATE_DIR)/run.log 2>&1 || status=$$?; \
	finished=$$(date +%s); \
	grep -E '^(INFO|ERROR|RESULT)' $(GATE_DIR)/run.log | grep -v '^INFO cycle' | head -n 60 || true; \
	echo "GATESIM $(GATE_NETLIST): compile $$((compiled - start)) s, run $$((finished - compiled)) s"; \
	[[ $$status != 124 ]] || { echo "GATESIM time-out after $(GATE_TIMEOUT) s, see $(GATE_DIR)/run.log"; exit 1; }; \
	[[ $$status == 0 ]] || { echo "GATESIM vvp ended with status $$status"; exit 1; }; \
	grep -q '^RESULT tb_gate PASS$$' $(GATE_DIR)/run.log || { echo "GATESIM no PASS line"; exit 1; }

# Mutants
mutants:
	bash dv/mutants/run.sh

mutants-ci:
	bash dv/mutants/run.sh --ci
