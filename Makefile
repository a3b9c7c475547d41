TOP := dm_top
FULL_F := rtl/full.f
LAYOUT_F := rtl/layout.f
LAYOUT_PARAMS := ENGINES=1 FFT_POINTS=4096 DWELLS=1

BUILD ?= build
JOBS ?= $(shell n=$$(nproc); echo $$((n > 8 ? 8 : n)))
# wall-clock guards only; every testbench stops itself by its own cycle watchdog,
# and the longest top-level runs of 12 to 18 million cycles take up to 300 s on a
# shared machine
TEST_TIMEOUT ?= 600
STATS_TIMEOUT ?= 7200
MUTANT_TIMEOUT ?= 600
EQUIV_TIMEOUT ?= 1800
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 600

include tools/tools.mk

# open tools
VERILATOR_LINT = verilator --lint-only -Wall --quiet-stats --top-module $(TOP) rtl/lint_waivers.vlt
SLANG_WAIVERS =
SLANG_LINT = slang --quiet --top $(TOP) -Wextra -Werror $(SLANG_WAIVERS)

# testbench builds in Verilator, for coverage, which the simulator does not count
VERILATOR_SIM = verilator --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	--threads 1 --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
VERILATOR_MAKE = make OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2
VERILATOR_MAKE_TAIL = -f $(CURDIR)/dv/tb/verilator.mk

export SIM_RUN SIM_RAN SIM_FAIL

.PHONY: all check-tools lint lint-waivers lint-verilator lint-slang elab test mutants \
	synth vsim pnr pnr-synth pnr-layout pnr-report pnr-paths pnr-equiv pnr-gates coverage formal stats clean

all: lint test elab

check-tools:
	@for tool in $(TOOL_COMMANDS) verilator slang python3 gcc g++ shuf eqy yosys sby bitwuzla yices-smt2 setsid pgrep ps; do \
	  command -v $$tool > /dev/null || { echo "missing on PATH: $$tool"; exit 1; }; \
	done
	@python3 -c 'import numpy' || { echo "missing: python3 numpy"; exit 1; }
	@$(TOOL_VERSIONS)
	@verilator --version
	@slang --version

lint: lint-waivers lint-verilator lint-slang

# every waiver must carry its reason as a trailing comment
lint-waivers:
	@! grep -nE '^[[:space:]]*lint_off' rtl/lint_waivers.vlt | grep -v '//' || \
	  { echo "rtl/lint_waivers.vlt: waiver without a reason"; exit 1; }

lint-verilator:
	$(VERILATOR_LINT) -f $(FULL_F)
	$(VERILATOR_LINT) $(addprefix -G,$(LAYOUT_PARAMS)) -f $(LAYOUT_F)

lint-slang:
	$(SLANG_LINT) -f $(FULL_F)
	$(SLANG_LINT) $(addprefix -G ,$(LAYOUT_PARAMS)) -f $(LAYOUT_F)

elab:
	$(call ELAB_CHECK,$(TOP),,$(FULL_F))
	$(call ELAB_CHECK,$(TOP),$(LAYOUT_PARAMS),$(LAYOUT_F))

test:
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(ONLY),--only $(ONLY))

# statistical runs that take far longer than the per-landing budget
stats:
	python3 dv/run_tests.py --list dv/stats.list --build $(BUILD)/stats --jobs $(JOBS) --timeout $(STATS_TIMEOUT) $(if $(ONLY),--only $(ONLY))

mutants:
	bash dv/mutants/run.sh --build $(BUILD)/mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --equiv-timeout $(EQUIV_TIMEOUT)

# proofs of dv/formal, each task of a .sby file run on its own
formal:
	bash dv/formal/run.sh --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# full build at the slow corner, RVT cells, fakeram macros last
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,fakeram7_2048x39.lib fakeram7_256x32.lib \
	fakeram7_128x64.lib fakeram7_64x28.lib)
synth: export SYNTH_TOP = $(TOP)
synth: export SYNTH_FILE_LIST = $(FULL_F)
synth: export SYNTH_SDC = syn/dm_top.sdc
synth: export SYNTH_OUT = $(BUILD)/synth
synth: export SYNTH_LIBS = $(ASAP7_SLOW_LIBS)
synth: export SYNTH_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
synth: export SYNTH_DEFINES = DM_RAM_MACROS
synth: export SYNTH_PARAMS = ENGINES=4 FFT_POINTS=16384 DWELLS=4
synth: export SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) > $(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	python3 syn/check_reports.py $(BUILD)/synth

# one top-level test built and run in Verilator
VSIM_TEST ?= reg_access
VSIM_DIR = $(BUILD)/vsim
VSIM_LINE := $(shell awk '{ sub(/\#.*/, "") } $$1 == "$(VSIM_TEST)"' dv/tests.list)
VSIM_TOP = $(word 2,$(VSIM_LINE))
VSIM_CSOURCES = $(subst $(comma), ,$(filter-out -,$(word 4,$(VSIM_LINE))))
VSIM_PLUSARGS = $(addprefix +,$(subst $(comma), ,$(filter-out -,$(word 5,$(VSIM_LINE)))))
VSIM_SEED = $(firstword $(subst $(comma), ,$(word 6,$(VSIM_LINE))))
VSIM_FAIL = ^(ERROR|FATAL):|%Error|%Fatal
comma := ,

vsim:
	@test -n "$(VSIM_TOP)" || { echo "vsim: $(VSIM_TEST) is not in dv/tests.list"; exit 1; }
	mkdir -p $(VSIM_DIR)
	$(VERILATOR_SIM) --top-module $(VSIM_TOP) -Mdir $(VSIM_DIR) -o V$(VSIM_TOP) \
	  -f $(word 3,$(VSIM_LINE)) $(VSIM_CSOURCES) > $(VSIM_DIR)/build.log 2>&1 || \
	  { tail -20 $(VSIM_DIR)/build.log; exit 1; }
	$(VERILATOR_MAKE) -j $(JOBS) -C $(VSIM_DIR) -f V$(VSIM_TOP).mk $(VERILATOR_MAKE_TAIL) >> $(VSIM_DIR)/build.log 2>&1 || \
	  { tail -20 $(VSIM_DIR)/build.log; exit 1; }
	$(VSIM_DIR)/V$(VSIM_TOP) +verilator+seed+$(VSIM_SEED) +verilator+rand+reset+2 +seed=$(VSIM_SEED) \
	  $(VSIM_PLUSARGS) > $(VSIM_DIR)/$(VSIM_TEST).log 2>&1 || { tail -20 $(VSIM_DIR)/$(VSIM_TEST).log; exit 1; }
	@grep -q 'TEST PASSED' $(VSIM_DIR)/$(VSIM_TEST).log || { tail -20 $(VSIM_DIR)/$(VSIM_TEST).log; exit 1; }
	@! grep -qE '$(VSIM_FAIL)' $(VSIM_DIR)/$(VSIM_TEST).log || { grep -E '$(VSIM_FAIL)' $(VSIM_DIR)/$(VSIM_TEST).log | head; exit 1; }
	@echo "vsim: $(VSIM_TEST) passed in Verilator"

# line and branch coverage of rtl/full.f and the checkers' cover points, from the
# tests of dv/coverage/tests.list built in Verilator, half as many builds or runs
# at once as JOBS, each compile two wide; COVERAGE_OPTIONS takes the script's
# own options, such as --timeout; TB_COVERAGE_SUBSET leaves the top-level tests
# that the selection never runs out of the tb_top build
COVERAGE_JOBS ?= $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
coverage: export COV_VERILATE = $(VERILATOR_SIM) --coverage-line --coverage-user dv/coverage/coverage.vlt \
  +define+TB_COVERAGE_SUBSET
coverage: export COV_MAKE = $(VERILATOR_MAKE) -j 2
coverage: export COV_MAKE_TAIL = $(VERILATOR_MAKE_TAIL)

coverage:
	python3 dv/coverage/run.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS) $(COVERAGE_OPTIONS)

# layout build: synthesis, placement and routing on ASAP7 at both corners,
# the routed netlist proved against the RTL, and gate-level tests
NUM_CORES ?= 4
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/layout/config.mk
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP).v
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_ROUTED = $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base/6_final.v
ASAP7_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(addprefix $(ASAP7_CELL_MODEL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_NETLIST ?= $(PNR_ROUTED)
# absolute, because each run starts in a folder of its own under the build folder
GATE_SOURCES = $(abspath $(GATE_NETLIST)) $(ASAP7_CELL_MODELS)

# the checks after the layout all run, and any failure fails the target
pnr:
	$(MAKE) pnr-synth
	$(MAKE) pnr-layout
	status=0; \
	$(MAKE) pnr-report || status=1; \
	$(MAKE) pnr-equiv || status=1; \
	$(MAKE) pnr-gates || status=1; \
	exit $$status

pnr-synth: export SYNTH_TOP = $(TOP)
pnr-synth: export SYNTH_FILE_LIST = $(LAYOUT_F)
pnr-synth: export SYNTH_SDC = syn/dm_top.sdc
pnr-synth: export SYNTH_OUT = $(PNR_DIR)/synth
pnr-synth: export SYNTH_LIBS = $(ASAP7_SLOW_LIBS)
pnr-synth: export SYNTH_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
pnr-synth: export SYNTH_DEFINES = DM_RAM_MACROS
pnr-synth: export SYNTH_PARAMS = $(LAYOUT_PARAMS)
pnr-synth: export SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
pnr-synth: export SYNTH_STAGES = $(PNR_DIR)/synth/stages

pnr-synth:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "pnr: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	rm -rf $(PNR_DIR)/synth
	mkdir -p $(PNR_DIR)/synth
	$(SYNTH_RUN) > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	python3 syn/check_reports.py $(PNR_DIR)/synth

pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	rm -rf $(PNR_FLOW_DIR)
	mkdir -p $(PNR_FLOW_DIR)
	$(call PNR_RUN,$(PNR_CONFIG),$(PNR_FLOW_DIR),$(PNR_NETLIST),finish) > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -30 $(PNR_DIR)/flow.log; exit 1; }

pnr-report:
	python3 syn/layout/report.py $(PNR_FLOW_DIR) $(TOP)

# routed slack of the paths that make synth reports worst, for comparison
pnr-paths:
	$(call PNR_RUN,$(PNR_CONFIG),$(PNR_FLOW_DIR),$(PNR_NETLIST),run RUN_SCRIPT=$(abspath syn/layout/paths.tcl) \
	  RUN_LOG_NAME_STEM=6_paths) > $(PNR_DIR)/paths.log 2>&1 || { tail -20 $(PNR_DIR)/paths.log; exit 1; }
	cat $(PNR_FLOW_DIR)/reports/asap7/$(TOP)/base/6_paths.rpt

pnr-equiv: export EQUIV_DIR = $(PNR_DIR)/equiv
pnr-equiv: export EQUIV_TOP = $(TOP)
pnr-equiv: export EQUIV_FILE_LIST = $(LAYOUT_F)
pnr-equiv: export EQUIV_PARAMS = $(LAYOUT_PARAMS)
pnr-equiv: export EQUIV_DEFINES = DM_RAM_MACROS
pnr-equiv: export EQUIV_NETLIST = $(PNR_ROUTED)
pnr-equiv: export EQUIV_STAGES = $(PNR_DIR)/synth/stages
pnr-equiv: export EQUIV_LIBS = $(ASAP7_SLOW_LIBS)
pnr-equiv: export EQUIV_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
pnr-equiv: export EQUIV_CLOCK = clk
pnr-equiv: export EQUIV_THREADS = $(NUM_CORES)

pnr-equiv:
	$(EQUIV_RUN)

# gate-level tests start from unknown values in four states, without timing
pnr-gates: export SIM_RUN = $(GATE_SIM_RUN)

pnr-gates:
	@test -f $(GATE_NETLIST) || { echo "pnr: no netlist $(GATE_NETLIST)"; exit 1; }
	python3 dv/run_tests.py --list dv/gate/tests.list --known-issues - --build $(PNR_DIR)/gates \
	  --jobs 2 --timeout 1800


clean:
	rm -rf $(BUILD)/test $(BUILD)/mutants $(BUILD)/vsim $(BUILD)/coverage $(BUILD)/formal
