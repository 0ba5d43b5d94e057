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

# layout, equivalence and gate-level runs of make pnr, in the order of PNR_STEPS
PNR_DIR ?= $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_SYNTH_DIR = $(PNR_DIR)/synth
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(TOP).v
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(TOP)/base
PNR_LOGS = $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base
PNR_STEPS := pnr-synth pnr-layout pnr-equiv-synth pnr-equiv-route pnr-gate-test pnr-gate-reset pnr-check

SYNTH_STAGES ?=
synth: export SYNTH_STAGES := $(SYNTH_STAGES)

.PHONY: pnr-synth pnr-layout pnr-equiv-synth pnr-equiv-route pnr-gate-test pnr-gate-reset

# Synthesis as in make synth, with the inner stages that guide the equivalence proofs. It runs in a
# copy of the sources, which the later steps read too, so that they see the RTL that was synthesized
# while the working tree moves on.
PNR_SRC = $(abspath $(PNR_DIR)/src)

pnr-synth:
	rm -rf $(PNR_SRC) && mkdir -p $(PNR_SRC) && cp -r Makefile tools rtl syn dv $(PNR_SRC)/
	cd $(PNR_SRC) && $(MAKE) --no-print-directory synth SYNTH_DIR=$(abspath $(PNR_SYNTH_DIR)) \
		SYNTH_THREADS=$(PNR_THREADS) SYNTH_STAGES=$(abspath $(PNR_SYNTH_DIR)/stages)

# The stock flow on laypnr. The floorplan hook has the virtual clock of the port delays follow the
# clock tree, kept in the design from there on; PNR_ALIGN_VIRTUAL_CLOCKS=1 alone was seen to leave it
# at zero latency in this flow.
PNR_FLOW_CMD = make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
	OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	SDC_FILE=$(PNR_SRC)/syn/$(TOP).sdc PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align_clocks.tcl) \
	NUM_CORES=$(PNR_THREADS) finish

pnr-layout:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: no flow scripts at FLOW_HOME"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	@test -s $(PNR_SRC)/syn/$(TOP).sdc || { echo "pnr: no constraints in $(PNR_SRC)"; exit 1; }
	rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	cd $(PNR_FLOW_DIR) && MAKEFLAGS= $(PNR_FLOW_CMD) >flow.log 2>&1 || { tail -n 30 flow.log; exit 1; }
	@tail -n 16 $(PNR_FLOW_DIR)/flow.log

# equivalence with the RTL: eqcheck runs in the job's own folder, with its inputs in in/
EQ_LIBS = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
EQ_MACROS := fakeram7_256x32
EQ_WALL ?= 3600
define EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(TOP)'
verilog_design2_top: '$(TOP)'
liberty_files: [$(foreach lib,$(EQ_LIBS),'$(abspath $(lib))',)]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $(EQ_WALL)
threads: $(PNR_THREADS)
report_json: 'report.json'
log_file: 'eqcheck.log'
endef
export EQ_JOB

# one proof: $(1) folder, $(2) netlist
define eq_run
	rm -rf $(1) && mkdir -p $(1)/in
	test -s $(2) || { echo "pnr: no netlist $(2)"; exit 1; }
	test -d $(PNR_SYNTH_DIR)/stages || { echo "pnr: no stages in $(PNR_SYNTH_DIR)"; exit 1; }
	cp $(2) $(1)/in/net.v
	cp -r $(PNR_SYNTH_DIR)/stages $(1)/in/stages
	cd $(PNR_SRC) && gatesyn ref --top $(TOP) $(addprefix --lib ,$(EQ_LIBS)) --blackbox $(EQ_MACROS) \
		--findings $(abspath $(1))/in/ref.findings -o $(abspath $(1))/in/ref.v -f $(RTL_F) \
		>$(abspath $(1))/ref.log 2>&1 || { tail -n 20 $(abspath $(1))/ref.log; exit 1; }
	printf '%s\n' "$$EQ_JOB" | sed 's/, *\]/]/' >$(1)/job.yaml
	cd $(1) && eqcheck --config job.yaml >run.log 2>&1 || { tail -n 20 run.log; exit 1; }
	@tail -n 3 $(1)/run.log
endef

pnr-equiv-synth:
	$(call eq_run,$(PNR_DIR)/equiv-synth,$(PNR_NETLIST))

pnr-equiv-route:
	$(call eq_run,$(PNR_DIR)/equiv-route,$(PNR_RESULTS)/6_final.v)

# gate-level runs of the synthesized netlist with the kit's cell models, without timing
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST ?= pi_step
GATE_SIM = poppy sim -nospecify --seed $(SEED)

pnr-gate-test:
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	mkdir -p $(PNR_DIR)/gate
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(PNR_NETLIST) >$(PNR_DIR)/gate/$(TOP)_netlist.v
	grep -q '^module $(TOP)_netlist(' $(PNR_DIR)/gate/$(TOP)_netlist.v
	cd $(PNR_SRC) && $(GATE_SIM) -f dv/gate/tb_gate.f $(abspath $(PNR_DIR)/gate/$(TOP)_netlist.v) $(GATE_CELLS) \
		--top tb_top +test=$(GATE_TEST) >$(abspath $(PNR_DIR)/gate/$(GATE_TEST).log) 2>&1 \
		|| { tail -n 20 $(PNR_DIR)/gate/$(GATE_TEST).log; exit 1; }
	grep -q '^TEST PASSED $(GATE_TEST)$$' $(PNR_DIR)/gate/$(GATE_TEST).log
	@grep -E 'TEST PASSED|checks' $(PNR_DIR)/gate/$(GATE_TEST).log | tail -n 2

pnr-gate-reset:
	@test -s $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	mkdir -p $(PNR_DIR)/gate
	cd $(PNR_SRC) && $(GATE_SIM) -f dv/gate/tb_gate_reset.f $(abspath $(PNR_NETLIST)) $(GATE_CELLS) \
		--top tb_gate_reset >$(abspath $(PNR_DIR)/gate/reset.log) 2>&1 \
		|| { tail -n 20 $(PNR_DIR)/gate/reset.log; exit 1; }
	grep -q '^TEST PASSED reset_from_x$$' $(PNR_DIR)/gate/reset.log
	@grep -E 'known|TEST' $(PNR_DIR)/gate/reset.log
