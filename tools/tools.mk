# the team's simulator, synthesis, layout and equivalence tools

SIM_VERSION := poppy 2026-12-14
SYNTH_VERSION := gatesyn 0.19.0
PNR_VERSION := laypnr 0.25.0
EQ_VERSION := eqcheck 0.14.0

# simulation of one test: file list, top, seed, C files, plusargs
SIM_TEMPLATE := poppy sim -f {flist} {cfiles} --top {top} --seed {seed} {args}
export SIM_TEMPLATE

# elaboration check: no unintended latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/asap7_cells.v --empty-blackboxes -f $(RTL_F)

# gate-level synthesis of the whole block
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CMD = gatesyn tools/synth.tcl

TEAM_TOOLS := poppy gatesyn laypnr eqcheck

.PHONY: tools-check
tools-check:
	@for tool in $(TEAM_TOOLS); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "team tools present: $(SIM_VERSION), $(SYNTH_VERSION), $(PNR_VERSION), $(EQ_VERSION)"

# synthesis settings, read by tools/synth.tcl from the environment
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SDC ?= syn/$(TOP).sdc
SYNTH_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/, \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS ?= $(SYNTH_LIB_DIR)/fakeram7_256x32.lib
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF*
SYNTH_RESETS ?= rst_ni presetn_i
SYNTH_THREADS ?= $(JOBS)
SYNTH_PATHS ?= 20

synth: export SYNTH_TOP = $(TOP)
synth: export SYNTH_FILES = $(RTL_F)
synth: export SYNTH_DIR := $(SYNTH_DIR)
synth: export SYNTH_SDC := $(SYNTH_SDC)
synth: export SYNTH_LIBS := $(SYNTH_LIBS)
synth: export SYNTH_MACRO_LIBS := $(SYNTH_MACRO_LIBS)
synth: export SYNTH_DONT_USE := $(SYNTH_DONT_USE)
synth: export SYNTH_RESETS := $(SYNTH_RESETS)
synth: export SYNTH_THREADS := $(SYNTH_THREADS)
synth: export SYNTH_PATHS := $(SYNTH_PATHS)
synth: export TMPDIR := /tmp

# random start state of one module, for tests marked @random_init in dv/tests.txt
SIM_RANDOM_INIT_TEMPLATE := --two-state=random:{seed} --two-state-module {module}
export SIM_RANDOM_INIT_TEMPLATE
