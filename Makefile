TOP := dm_top
FULL_F := rtl/full.f
LAYOUT_F := rtl/layout.f
LAYOUT_PARAMS := ENGINES=1 FFT_POINTS=4096 DWELLS=1

BUILD ?= build
JOBS ?= $(shell n=$$(nproc); echo $$((n > 8 ? 8 : n)))
TEST_TIMEOUT ?= 300
MUTANT_TIMEOUT ?= 300

include tools/tools.mk

# open tools
VERILATOR_LINT = verilator --lint-only -Wall --quiet-stats --top-module $(TOP) rtl/lint_waivers.vlt
SLANG_WAIVERS =
SLANG_LINT = slang --quiet --top $(TOP) -Wextra -Werror $(SLANG_WAIVERS)

# testbench build for coverage, which the simulator does not count
VERILATOR_SIM = verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS)

export SIM_RUN SIM_RAN SIM_FAIL

.PHONY: all check-tools lint lint-waivers lint-verilator lint-slang elab test mutants \
	synth pnr coverage formal stats clean

all: lint test elab

check-tools:
	@for tool in $(TOOL_COMMANDS) verilator slang python3 gcc g++ shuf; do \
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
	python3 dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# statistical runs that take far longer than the per-landing budget
stats:
	python3 dv/run_tests.py --list dv/stats.list --build $(BUILD)/stats --jobs $(JOBS) --timeout 7200

mutants:
	bash dv/mutants/run.sh --build $(BUILD)/mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

synth pnr coverage formal:
	@echo "$@: not set up yet"
	@exit 1

clean:
	rm -rf $(BUILD)/test $(BUILD)/mutants
