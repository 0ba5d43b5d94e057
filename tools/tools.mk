# the team's simulator, synthesis, layout and equivalence tools

SIM_VERSION := poppy 2026-12-14
SYNTH_VERSION := gatesyn 0.19.0
PNR_VERSION := laypnr 0.25.0
EQ_VERSION := eqcheck 0.14.0

# simulation of one test: file list, top, seed, C files, plusargs
SIM_TEMPLATE := poppy sim -f {flist} {cfiles} --top {top} --seed {seed} {args}
export SIM_TEMPLATE

# elaboration check: no unintended latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox sid_clock_gate -f $(RTL_F)

# gate-level synthesis of the whole block
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CMD = gatesyn tools/synth.tcl

TEAM_TOOLS := poppy gatesyn laypnr eqcheck

.PHONY: tools-check
tools-check:
	@for tool in $(TEAM_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "team tools present: $(SIM_VERSION), $(SYNTH_VERSION), $(PNR_VERSION), $(EQ_VERSION)"
