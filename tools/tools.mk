# simulator
# The design under test is instantiated as dut in every testbench top, and the
# whole subtree below it starts from random two-state values drawn from the seed.
# The simulator writes its work folder and compiler temporaries into the current
# folder, which the test runner sets to the run's own folder under the build folder.
SIM_COMMANDS = poppy
SIM_RUN = poppy sim --top {top} --seed {seed} --two-state=random:{seed} --two-state-scope {top}.dut --status {status} --status-ended -f {files} {csources} {plusargs}
SIM_RAN = ^ran
SIM_FAIL = ^(ERROR|FATAL):|ProcAssertFail

# synthesis lint
# $(call ELAB_CHECK,top,NAME=VALUE ...,file list)
ELAB_COMMANDS = gatesyn
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches $(addprefix -G ,$(2)) -f $(3)

# synthesis
# The script takes its settings from the SYNTH_* variables of the Makefile,
# which the synth target exports.
SYNTH_COMMANDS = gatesyn
SYNTH_RUN = gatesyn tools/synth.tcl

# place and route: the stock OpenROAD flow with laypnr in place of openroad,
# from the netlist of synth.tcl
# $(call PNR_RUN,config,work folder,netlist,flow targets)
PNR_COMMANDS = laypnr
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
	WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(shell command -v laypnr) \
	SYNTH_NETLIST_FILES=$(abspath $(3)) NUM_CORES=$(NUM_CORES) $(4)

# equivalence of the routed netlist with the RTL; the Makefile exports EQUIV_*
EQUIV_COMMANDS = gatesyn eqcheck
EQUIV_RUN = bash tools/equiv.sh

# gate-level simulation from unknown values: four states, no specify blocks
GATE_SIM_RUN = poppy sim --top {top} --seed {seed} -nospecify --status {status} --status-ended $(GATE_SOURCES) -f {files} {csources} {plusargs}

TOOL_COMMANDS = $(SIM_COMMANDS) $(ELAB_COMMANDS) $(SYNTH_COMMANDS) $(PNR_COMMANDS) $(EQUIV_COMMANDS)
TOOL_VERSIONS = poppy --version && gatesyn --version && laypnr --version && eqcheck --version
