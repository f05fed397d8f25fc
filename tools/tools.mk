# Commands of the simulator, synthesis and equivalence tools, included by the Makefile

# Simulator: the test runner fills in the fields in braces. The tests run side by
# side on every core, so each builds its model on one thread: with the default
# the builds of eight tests at once spent 20 to 35% more processor time.
SIM_CMD := poppy sim --build-threads 1 -f {files} --top {top} --seed {seed} {params} {defines} {random_init} {plusargs}
SIM_PARAM := -pvalue+{name}={value}
SIM_DEFINE := +define+{name}={value}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
export SIM_CMD SIM_PARAM SIM_DEFINE SIM_RANDOM_INIT

# Design rule check of one build
# $(call elab_cmd,top,file list,parameters NAME=VALUE,log)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches --threads $(JOBS) \
	$(addprefix -G ,$(3)) \
	$(addprefix --ours ,$(MACRO_MODELS)) \
	$(addprefix --blackbox ,$(MACRO_NAMES)) \
	-f $(2) > $(4) 2>&1

# Synthesis of one top into a folder, then its summary
# $(call synth_cmd,top,file list,parameters NAME=VALUE,folder)
synth_cmd = gatesyn tools/synth.tcl $(1) $(2) $(SDC) $(4) \
	"$(SYNTH_LIBS)" "$(DONT_USE_CELLS)" "$(3)" rst_n $(JOBS) > $(4)/synth.log 2>&1 \
	&& python3 tools/synth_summary.py $(4)

TOOL_VERSIONS_CMD := gatesyn --version; poppy --version; eqcheck --version; laypnr -version

# One line of figures of a synthesis folder
# $(call synth_line_cmd,folder)
synth_line_cmd = python3 tools/synth_summary.py --line $(1)

# Equivalence check of a synthesis folder, or of the routed netlist made from
# it, against the RTL of its file list
# $(call eq_cmd,top,file list,parameters NAME=VALUE,synthesis folder,check folder[,routed netlist])
eq_cmd = python3 tools/eq.py --top $(1) --list $(2) --params "$(3)" --synth $(4) --out $(5) \
	--libs "$(SYNTH_LIBS)" --macros "$(MACRO_NAMES)" --budget $(EQ_BUDGET) --threads $(JOBS) \
	$(if $(6),--netlist $(6)) \
	$(if $(EQ_MODE),--mode $(EQ_MODE)) $(if $(EQ_RESET_CYCLES),--reset-cycles $(EQ_RESET_CYCLES))

# Checker mode, empty for eq.py's own choice. EQ_MODE=reset compares both
# designs only after rst_n has been held low for EQ_RESET_CYCLES clock ticks.
EQ_MODE ?=
EQ_RESET_CYCLES ?=

# Place and route of one unit under the stock OpenROAD flow, with laypnr in
# the place of openroad at every stage, up to the flow's target (finish by default)
# $(call pnr_cmd,config,work folder,top,synthesis folder,cores[,flow target])
pnr_cmd = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
	WORK_HOME=$(abspath $(2)) UNIT=$(3) SYNTH_FOLDER=$(abspath $(4)) NUM_CORES=$(5) \
	OPENROAD_EXE=$(shell command -v laypnr) CTS_ARGS="$(PNR_CTS_ARGS)" $(or $(6),finish)

# The flow's clock tree options, with a bound on skew. Unbounded, laypnr's tree
# builder spends skew on setup, and every hold check then pays for it: smo_seq
# got 206 ps of skew and 11,677 hold ends that no repair could close. Within
# 40 ps its tree came to 10.7 ps and its hold was repaired.
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 40

# Gate-level run of one top-level test on a netlist, from unknown values, with the cell models'
# timing left out
# $(call gate_cmd,file list,netlist and cell models,parameters NAME=VALUE,defines NAME=VALUE,seed,plusargs,log)
gate_cmd = poppy sim -nospecify $(addprefix +define+,$(4)) $(addprefix -pvalue+,$(3)) -f $(1) $(2) \
	--top tb_top --seed $(5) $(6) > $(7) 2>&1

# Gate-level run of one unit test on a routed netlist, from unknown values, with the cell models'
# timing left out. dv/gate/run_unit_gate.py fills in the fields in braces.
GATE_SIM_CMD := poppy sim -nospecify -f {files} {cells} {netlist} --top {top} --seed {seed} {params} {defines} {plusargs}
export GATE_SIM_CMD
