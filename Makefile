# Sotkamo-MIMO: lint, tests, design rule check, synthesis and equivalence

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

JOBS ?= $(shell nproc)
T ?=
UNIT ?= smo_top
BUILD ?= uplink

# Builds of smo_top
BUILDS := uplink precoder
LIST_uplink ?= rtl/smo_uplink.f
LIST_precoder ?= rtl/smo_precoder.f
PRECODER_uplink := 0
PRECODER_precoder := 1

MACRO_LIST := rtl/macros/macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
LINT_WAIVERS := rtl/lint_waivers.vlt
SDC := syn/smo.sdc

# ASAP7 slow corner, RVT cells, macros last
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS := $(SLOW_LIBS) $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SV_FILES := $(shell find rtl dv -name '*.sv' 2>/dev/null | sort)

include tools/tools.mk

.PHONY: all ci lint test soak elab synth synth-units eq pnr pnr-table pnr-unit pnr-eq pnr-latency pnr-sta gate gate-unit mutants formal coverage coverage-report test-order format format-check tool-versions clean FORCE

all: lint test elab

# CI runs its steps side by side under one make -j, whose jobserver hands out the JOBS slots. The test runner,
# SymbiYosys and the equivalence proofs take a slot for every program they start. Mutants wait for make test,
# because its results are their baseline. Each step writes build/ci/<step>.log, printed in this order at the end.
# The runner reads only a fifo jobserver, which needs GNU make 4.4 or later.
CI_STEPS := lint elab test coverage formal mutants
CI_DIR := build/ci
# formal starts first, because the time limits of its proofs and SymbiYosys tasks run from their start, waits for
# slots included, while a test's limit runs only once the test has its slot
CI_TARGETS := $(addprefix ci-,formal $(filter-out formal,$(CI_STEPS)))
.PHONY: $(CI_TARGETS)

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@date +%s > $(CI_DIR)/start
	@echo "ci: $(CI_STEPS) side by side on $(JOBS) slots"
	+@$(MAKE) --no-print-directory -j $(JOBS) --jobserver-style=fifo $(CI_TARGETS) || echo "ci: make of the steps failed"
	@status=0; \
	for step in $(CI_STEPS); do \
		echo "==== make $$step"; \
		cat $(CI_DIR)/$$step.log 2>/dev/null || echo "ci: make $$step left no log"; \
		grep -q '^passed ' $(CI_DIR)/$$step.status 2>/dev/null || status=1; \
	done; \
	echo "==== ci steps (seconds from the start of make ci)"; \
	printf '%-10s %-8s %7s %7s %7s %9s\n' step verdict start end wall CPU; \
	for step in $(CI_STEPS); do \
		if [ -f $(CI_DIR)/$$step.status ]; then \
			awk -v step=$$step -v origin=$$(cat $(CI_DIR)/start) \
				'{ printf "%-10s %-8s %7d %7d %7.0f %9.0f\n", step, $$1, $$2 - origin, $$3 - origin, $$4, $$5 + $$6 }' \
				$(CI_DIR)/$$step.status; \
		else \
			printf '%-10s %-8s\n' $$step "not run"; \
		fi; \
	done; \
	exit $$status

# One step of make ci: its make target with the wall and CPU time that bash measures (children included). The
# recipe itself always succeeds, so that the other steps go on, and the verdict is read from the status file.
ci-mutants: ci-test

$(CI_TARGETS): ci-%:
	+@TIMEFORMAT='%R %U %S'; start=$$(date +%s); \
	if { time $(MAKE) --no-print-directory -Otarget $* > $(CI_DIR)/$*.log 2>&1; } 2> $(CI_DIR)/$*.time; then \
		verdict=passed; \
	else \
		verdict=failed; \
	fi; \
	echo "$$verdict $$start $$(date +%s) $$(tail -n 1 $(CI_DIR)/$*.time)" > $(CI_DIR)/$*.status; \
	awk -v step=$* '{ printf "ci: make %s %s after %.0f s, %.0f CPU-seconds\n", step, $$1, $$4, $$5 + $$6 }' \
		$(CI_DIR)/$*.status

# Plain file lists for synthesis and the rule check: no checkers, no macro models. Each is written beside
# and renamed, because make ci reads it in lint and elab at the same time.
.PRECIOUS: build/design/%.f
build/design/%.f: FORCE
	@test -f "$(LIST_$*)" || { echo "file list '$(LIST_$*)' of build '$*' is missing"; exit 1; }
	@mkdir -p $(@D)
	grep -v -E '_chk(_pkg)?\.sv|rtl/macros/' $(LIST_$*) > $@.$$$$ && mv $@.$$$$ $@

# Formatting is checked first, on every RTL and testbench file
lint: format-check $(addprefix lint-,$(BUILDS))

# Verilator -Wall covers the shipped RTL. The bound checkers are linted at
# Verilator's default level, because -Wall counts every "disable iff" as a
# synchronous use of an asynchronous reset.
lint-%: build/design/%.f
	@mkdir -p build/lint
	verilator --lint-only -Wall --top-module smo_top -GPRECODER=$(PRECODER_$*) \
		$(LINT_WAIVERS) -f $(MACRO_LIST) -f $< > build/lint/$*_verilator.log 2>&1 \
		|| { cat build/lint/$*_verilator.log; exit 1; }
	verilator --lint-only --top-module smo_top -GPRECODER=$(PRECODER_$*) \
		$(LINT_WAIVERS) -f $(MACRO_LIST) -f $(LIST_$*) > build/lint/$*_checkers.log 2>&1 \
		|| { cat build/lint/$*_checkers.log; exit 1; }
	slang -Werror --top smo_top -G PRECODER=$(PRECODER_$*) \
		-f $(MACRO_LIST) -f $(LIST_$*) > build/lint/$*_slang.log 2>&1 \
		|| { cat build/lint/$*_slang.log; exit 1; }
	@echo "lint $*: clean"

# Longest tests first, by the last run here or, on a clean clone, by the committed times of one full run
TEST_ORDER := $(firstword $(wildcard build/tests/results.txt) dv/tests/cases/test_seconds.txt)

test:
	python3 dv/run_tests.py -j $(JOBS) --order $(TEST_ORDER) --summary build/tests/summary.txt \
		--results build/tests/results.txt $(T)

# Writes the committed test times from the results of a full make test
test-order: build/tests/results.txt
	{ echo "# Generated by make test-order from the results of make test on $$(sed -n 's/^# tree //p' $< | cut -c1-7); only the order of tests reads it"; \
	  grep -E '^(PASS|FAIL|KNOWN-FAIL)' $<; } > dv/tests/cases/test_seconds.txt

# Named random seeds of both builds, outside CI. The list is not called tests.list, so make test never reads it.
SOAK_LIST ?= dv/tests/cases/soak.list
SOAK_JOBS ?= 2

soak:
	@mkdir -p build/soak
	@rm -f build/soak/summary.txt build/soak/runner.txt build/soak/table.txt
	status=0; start=$$(date +%s); \
	nice -n 10 python3 dv/run_tests.py -j $(SOAK_JOBS) --file $(SOAK_LIST) --summary build/soak/summary.txt $(T) \
		| tee build/soak/runner.txt || status=1; \
	python3 dv/tests/soak_table.py build/soak/runner.txt --wall $$(( $$(date +%s) - start )) \
		| tee build/soak/table.txt || status=1; \
	cat build/soak/summary.txt || { echo "soak: the runner left no summary"; status=1; }; \
	exit $$status

elab: $(addprefix elab-,$(BUILDS))

elab-%: build/design/%.f
	@mkdir -p build/elab
	$(call elab_cmd,smo_top,$<,PRECODER=$(PRECODER_$*),build/elab/$*.log) \
		|| { cat build/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

SYNTH_DIR := build/synth/$(UNIT)$(if $(filter precoder,$(BUILD)),_precoder)

# Units whose precoding logic sits behind a PRECODER parameter
PRECODER_UNITS := smo_cmac smo_jobq smo_ldl smo_rd_dma smo_seq smo_tile smo_wr_dma

synth: build/design/$(BUILD).f
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(call synth_cmd,$(UNIT),$<,$(if $(filter smo_top $(PRECODER_UNITS),$(UNIT)),PRECODER=$(PRECODER_$(BUILD))),$(SYNTH_DIR)) \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }

# Every unit alone, one at a time, with one line of figures each
SYNTH_UNITS := smo_cmac smo_demap smo_jobq smo_ldl smo_rd_dma smo_seq smo_sinr smo_tile smo_wr_dma \
	$(if $(wildcard rtl/smo_ssor.sv),smo_ssor) $(if $(wildcard rtl/smo_stat_mux.sv),smo_stat_mux) \
	$(if $(wildcard rtl/smo_prec.sv),smo_prec) $(if $(wildcard rtl/smo_idft.sv),smo_idft)

synth-units:
	@mkdir -p build/synth
	@: > build/synth/units.txt
	status=0; \
	for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory synth UNIT=$$unit > build/synth/$$unit.make.log 2>&1 \
			&& $(call synth_line_cmd,build/synth/$$unit) | tee -a build/synth/units.txt \
			|| { echo "$$unit: synthesis failed, see build/synth/$$unit.make.log" \
				| tee -a build/synth/units.txt; status=1; }; \
	done; \
	exit $$status

# Equivalence of the netlist of make synth (same UNIT and BUILD) with its RTL.
# Too slow for ci; passes only on the checker's proof.
EQ_DIR := build/eq/$(notdir $(SYNTH_DIR))
EQ_BUDGET ?= 3600

eq: build/design/$(BUILD).f
	$(call eq_cmd,$(UNIT),$<,$(if $(filter smo_top $(PRECODER_UNITS),$(UNIT)),PRECODER=$(PRECODER_$(BUILD))),$(SYNTH_DIR),$(EQ_DIR))

# Layout under the stock flow, from syn/config.mk and syn/smo.sdc, outside CI.
# The top is far too large to lay out whole, so make pnr lays out every unit of
# both builds, a unit with a PRECODER parameter once in each build, and UNIT=
# one unit of BUILD. Each is synthesized, laid out, read by syn/pnr_report.py
# and its routed netlist proved equal to the RTL. PNR_PARALLEL units run at
# once, each on PNR_CORES cores. make pnr fails if any unit misses.
PNR_UNITS_uplink := $(filter-out smo_prec,$(SYNTH_UNITS))
PNR_UNITS_precoder := $(PRECODER_UNITS) $(filter smo_prec,$(SYNTH_UNITS))
PNR_BUILDS := $(if $(filter command line,$(origin BUILD)),$(BUILD),$(BUILDS))
PNR_RUNS := $(foreach build,$(PNR_BUILDS),$(addsuffix @$(build),$(PNR_UNITS_$(build))))
PNR_CORES ?= 4
PNR_PARALLEL ?= 2
PNR_WORK := build/pnr
PNR_NAME := $(notdir $(SYNTH_DIR))
PNR_RESULTS := $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_EQ_DIR := build/eq/pnr_$(PNR_NAME)$(if $(EQ_MODE),_$(EQ_MODE))
PNR_EQ = $(call eq_cmd,$(UNIT),build/design/$(BUILD).f,$(if $(filter $(PRECODER_UNITS),$(UNIT)),PRECODER=$(PRECODER_$(BUILD))),$(SYNTH_DIR),$(PNR_EQ_DIR),$(PNR_RESULTS)/6_final.v)

# Each run leaves build/pnr/<name>.verdict, whose first word is met or missed
PNR_VERDICT = $(PNR_WORK)/$(1)$(if $(filter precoder,$(2)),_precoder).verdict

.PHONY: $(addprefix pnr-run-,$(PNR_RUNS))

ifneq ($(UNIT),smo_top)
pnr: pnr-unit
else
pnr:
	@mkdir -p $(PNR_WORK)
	@rm -f $(foreach run,$(PNR_RUNS),$(call PNR_VERDICT,$(firstword $(subst @, ,$(run))),$(lastword $(subst @, ,$(run)))))
	@echo "pnr: $(words $(PNR_RUNS)) layouts, $(PNR_PARALLEL) at a time on $(PNR_CORES) cores each"
	+$(MAKE) --no-print-directory -k -j $(PNR_PARALLEL) -Otarget $(addprefix pnr-run-,$(PNR_RUNS)) || true
	@$(MAKE) --no-print-directory pnr-table
endif

# The verdicts of the layouts of make pnr, one line each; fails unless every one is met
pnr-table:
	@status=0; \
	printf '%-24s %s\n' layout verdict; \
	for run in $(PNR_RUNS); do \
		unit=$${run%@*}; build=$${run#*@}; name=$$unit; \
		if [ $$build = precoder ]; then name=$${unit}_precoder; fi; \
		verdict=$(PNR_WORK)/$$name.verdict; \
		if [ -f $$verdict ]; then line=$$(cat $$verdict); else line="missed (no verdict: the run stopped early)"; fi; \
		printf '%-24s %s\n' $$name "$$line"; \
		case "$$line" in met*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

# The layout flow's own makefile must run serially and stop at its first error,
# so each run leaves the -j and -k of make pnr behind
$(addprefix pnr-run-,$(PNR_RUNS)): pnr-run-%:
	+@unit=$(firstword $(subst @, ,$*)); build=$(lastword $(subst @, ,$*)); \
	$(MAKE) --no-print-directory -j1 --no-keep-going pnr-unit UNIT=$$unit BUILD=$$build \
		PNR_CORES=$(PNR_CORES) JOBS=$(PNR_CORES)

# Reuse the netlist of make synth where it is newer than its sources
PNR_NETLIST = \
	if [ -f $(SYNTH_DIR)/netlist.v ] && [ -z "$$(find $$(cat $(LIST_$(BUILD))) $(SDC) tools/synth.tcl \
			-newer $(SYNTH_DIR)/netlist.v)" ]; then \
		echo "$@: $(SYNTH_DIR)/netlist.v is newer than its sources and is used as it is"; \
	else \
		$(MAKE) --no-print-directory synth; \
	fi

pnr-unit: build/design/$(BUILD).f
	@test "$(UNIT)" != smo_top || { echo "pnr-unit: name one unit, smo_top is laid out unit by unit"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "missed (did not finish)" > $(PNR_WORK)/$(PNR_NAME).verdict
	@{ $(PNR_NETLIST); } || { echo "missed (synthesis failed)" > $(PNR_WORK)/$(PNR_NAME).verdict; exit 1; }
	rm -rf $(foreach kind,results logs reports objects,$(PNR_WORK)/$(kind)/asap7/$(PNR_NAME))
	$(call pnr_cmd,syn/config.mk,$(PNR_WORK),$(UNIT),$(SYNTH_DIR),$(PNR_CORES)) > $(PNR_WORK)/$(PNR_NAME).log 2>&1 \
		|| { tail -n 30 $(PNR_WORK)/$(PNR_NAME).log; \
			echo "missed (layout flow failed: $$(grep -m 1 -oE '^Error: .*' $(PNR_WORK)/$(PNR_NAME).log || echo see the log))" \
			> $(PNR_WORK)/$(PNR_NAME).verdict; exit 1; }
	status=0; \
	python3 syn/pnr_report.py $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base --name $(PNR_NAME) \
		| tee $(PNR_WORK)/$(PNR_NAME).summary.txt || status=1; \
	signoff=$$(grep -m 1 '^sign-off:' $(PNR_WORK)/$(PNR_NAME).summary.txt | sed 's/^sign-off: *//'); \
	eq=proved; \
	$(PNR_EQ) | tee -a $(PNR_WORK)/$(PNR_NAME).summary.txt || { status=1; eq="not proved"; }; \
	if [ $$status = 0 ]; then \
		echo "met (timing, routing and DRC met, routed netlist proved)" > $(PNR_WORK)/$(PNR_NAME).verdict; \
	else \
		echo "missed (sign-off: $${signoff:-not read}; routed netlist $$eq)" > $(PNR_WORK)/$(PNR_NAME).verdict; \
	fi; \
	exit $$status

# The equivalence check of make pnr-unit alone, on the routed netlist that an
# earlier make pnr left (same UNIT and BUILD), for example in another mode
pnr-eq: build/design/$(BUILD).f
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr-eq: $(PNR_RESULTS)/6_final.v is missing; run make pnr UNIT=$(UNIT) BUILD=$(BUILD)"; exit 1; }
	$(PNR_EQ)

# One unit up to its clock tree, for the latency at its registers that the
# port delays of syn/smo.sdc take. It leaves the layout folders as make pnr does.
pnr-latency: build/design/$(BUILD).f
	@test "$(UNIT)" != smo_top || { echo "pnr-latency: name one unit"; exit 1; }
	$(PNR_NETLIST)
	rm -rf $(foreach kind,results logs reports objects,$(PNR_WORK)/$(kind)/asap7/$(PNR_NAME))
	@mkdir -p $(PNR_WORK)
	$(call pnr_cmd,syn/config.mk,$(PNR_WORK),$(UNIT),$(SYNTH_DIR),$(PNR_CORES),cts) \
		> $(PNR_WORK)/$(PNR_NAME).latency.log 2>&1 \
		|| { tail -n 30 $(PNR_WORK)/$(PNR_NAME).latency.log; exit 1; }
	cat $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base/4_clock_latency.rpt

# Timing of the routed result of make pnr (same UNIT and BUILD) again, at both
# corners on its own parasitics, against syn/smo.sdc as it stands now (or
# PNR_STA_SDC), with no stage of the layout run again. Routing, antenna and
# power figures of the summary are those of the layout run.
PNR_STA_SDC ?= syn/smo.sdc
PNR_STA_REPORTS := $(PNR_WORK)/sta/$(PNR_NAME)
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base

pnr-sta:
	@test "$(UNIT)" != smo_top || { echo "pnr-sta: name one unit"; exit 1; }
	@for file in $(PNR_RESULTS)/6_final.odb $(PNR_RESULTS)/6_final.spef $(PNR_REPORTS)/5_route_drc.rpt \
			$(PNR_REPORTS)/6_finish.rpt $(SYNTH_DIR)/netlist.v; do \
		test -f $$file || { echo "pnr-sta: $$file is missing; run make pnr UNIT=$(UNIT) BUILD=$(BUILD)"; exit 1; }; \
	done
	rm -rf $(PNR_STA_REPORTS)
	mkdir -p $(PNR_STA_REPORTS)
	$(call pnr_cmd,syn/config.mk,$(PNR_WORK),$(UNIT),$(SYNTH_DIR),$(PNR_CORES),run \
		RUN_SCRIPT=$(abspath syn/sta_routed.tcl) RUN_LOG_NAME_STEM=6_sta \
		SDC_FILE=$(abspath $(PNR_STA_SDC)) REPORTS_DIR=$(abspath $(PNR_STA_REPORTS))) \
		> $(PNR_WORK)/$(PNR_NAME).sta.log 2>&1 \
		|| { tail -n 30 $(PNR_WORK)/$(PNR_NAME).sta.log; exit 1; }
	grep -m 1 "^Endpoint" $(PNR_STA_REPORTS)/6_sta_probe.rpt
	grep -m 1 "output external delay" $(PNR_STA_REPORTS)/6_sta_probe.rpt
	cp $(PNR_REPORTS)/5_route_drc.rpt $(PNR_REPORTS)/6_finish.rpt $(PNR_STA_REPORTS)/
	python3 syn/pnr_report.py $(PNR_STA_REPORTS) --name $(PNR_NAME) | tee $(PNR_WORK)/$(PNR_NAME).sta.txt

# Gate-level runs of short top-level tests on the netlist of make synth (same BUILD), from
# unknown values with the PDK's cell models. Too slow for ci.
GATE_DIR := build/gate/$(BUILD)
GATE_CELLS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
# Tests as name:simulator seed:stimulus seed, both those of the test's RTL run (the seed
# in dv/tb/tests.list and the one its log prints), so that the cycle counts can be compared
GATE_TESTS_uplink := smoke:101:2396512672781009151 ssor_smoke:601:16715224634783324865
GATE_TESTS_precoder := smoke:102:175674519636591608 ssor_smoke:602:13396228188613552453 \
	precoder_smoke:701:7718265345602634653
GATE_TESTS ?= $(GATE_TESTS_$(BUILD))

gate:
	@test -f $(SYNTH_DIR)/netlist.v || { echo "gate: $(SYNTH_DIR)/netlist.v is missing; run make synth BUILD=$(BUILD)"; exit 1; }
	@test -n "$(strip $(GATE_CELLS))" || { echo "gate: no cell models under $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed -e 's/^module smo_top(/module smo_top_netlist(/' $(SYNTH_DIR)/netlist.v > $(GATE_DIR)/netlist.v
	status=0; \
	for run in $(GATE_TESTS); do \
		test=$${run%%:*}; seeds=$${run#*:}; seed=$${seeds%%:*}; start=$$(date +%s); \
		$(call gate_cmd,dv/gate/gate_$(BUILD).f,$(GATE_CELLS) $(GATE_DIR)/netlist.v,PRECODER=$(PRECODER_$(BUILD)),SMO_GATE SMO_GATE_PRECODER=$(PRECODER_$(BUILD)),$$seed,+test=$$test +seed=$${seeds#*:} +sinr_dump=$(GATE_DIR)/$$test.sinr.txt,$(GATE_DIR)/$$test.log) \
			&& grep -qx 'TEST PASSED' $(GATE_DIR)/$$test.log \
			&& ! grep -q -E 'TEST FAILED|%Error|Error:' $(GATE_DIR)/$$test.log \
			&& verdict=passed || { verdict=failed; status=1; }; \
		echo "gate $(BUILD) $$test: $$verdict in $$(( $$(date +%s) - start )) s, $$(grep -h -E 'entry:|^simulated|^gate:' $(GATE_DIR)/$$test.log | tr '\n' ' ')(log $(GATE_DIR)/$$test.log)"; \
	done; \
	exit $$status

# Unit tests on the routed netlist of make pnr (same UNIT and BUILD), from unknown values with the
# PDK's cell models and the macros' own models, each beside its RTL run. Outside ci, because it needs
# the layout of make pnr.
GATE_UNIT_FILES_smo_prec := dv/gate/gate_prec.f
GATE_UNIT_FILES_smo_tile := dv/gate/gate_tile.f
GATE_UNIT_TESTS_smo_prec_precoder := prec_random_aspen prec_random_linden prec_full_rate_swift \
	prec_backpressure_wren prec_cut_runs_hazel prec_reset_owl prec_norms_cedar prec_pages_maple \
	prec_fast_service_robin prec_norm_latency_kite prec_unequal_rows_fern
GATE_UNIT_TESTS_smo_tile := tile_random_heron tile_full_rate_swift tile_backpressure_crane tile_reset_stork \
	tile_reset_no_first_egret tile_uplink_ignores_precode_quail
GATE_UNIT_TESTS_smo_tile_precoder := tile_prec_mixed_robin tile_prec_full_rate_swift \
	tile_prec_backpressure_crane tile_prec_reset_stork
GATE_UNIT_TESTS ?= $(GATE_UNIT_TESTS_$(PNR_NAME))

gate-unit:
	@test -n "$(GATE_UNIT_FILES_$(UNIT))" || { echo "gate-unit: $(UNIT) has no gate-level testbench"; exit 1; }
	@test -n "$(strip $(GATE_UNIT_TESTS))" || { echo "gate-unit: no tests named for $(PNR_NAME)"; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "gate-unit: $(PNR_RESULTS)/6_final.v is missing; run make pnr UNIT=$(UNIT) BUILD=$(BUILD)"; exit 1; }
	@test -z "$$(find $$(cat $(LIST_$(BUILD))) -newer $(PNR_RESULTS)/6_final.v)" \
		|| { echo "gate-unit: RTL of build $(BUILD) is newer than $(PNR_RESULTS)/6_final.v"; exit 1; }
	python3 dv/gate/run_unit_gate.py --unit $(UNIT) --build $(BUILD) --precoder $(PRECODER_$(BUILD)) \
		--netlist $(PNR_RESULTS)/6_final.v --files $(GATE_UNIT_FILES_$(UNIT)) --cells "$(GATE_CELLS)" \
		--out build/gate/$(PNR_NAME) $(GATE_UNIT_TESTS)

mutants:
	@test -f dv/mutants/run_mutants.py || { echo "mutants: dv/mutants/run_mutants.py is missing"; exit 1; }
	python3 dv/mutants/run_mutants.py --baseline-results build/tests/results.txt

# Proofs: one SymbiYosys job per unit under dv/formal, each task must end PASS, and beside them the eqy
# proof of every mutant survivor listed as proved equivalent
FORMAL_JOBS := $(sort $(wildcard dv/formal/*/*.sby))

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no proof jobs under dv/formal"; exit 1; }
	@mkdir -p build/formal
	status=0; \
	python3 dv/mutants/run_equivalence_proofs.py > build/formal/equivalence.txt 2>&1 & equivalence=$$!; \
	for job in $(FORMAL_JOBS); do \
		name=$$(basename $$job .sby); \
		tasks=$$(sby --dumptasks $$job | wc -l); \
		sby -f -j $(JOBS) --prefix build/formal/$$name $$job > build/formal/$$name.log 2>&1 || status=1; \
		grep -E '\] DONE \(' build/formal/$$name.log || true; \
		passed=$$(grep -c -E '\] DONE \(PASS' build/formal/$$name.log || true); \
		if [ "$$passed" -ne "$$tasks" ]; then \
			echo "formal $$name: $$passed of $$tasks tasks passed"; status=1; \
		fi; \
	done; \
	wait $$equivalence || status=1; \
	cat build/formal/equivalence.txt; \
	exit $$status

# Line and branch coverage of rtl/ and the test plan's cover bins, from top-level tests built with Verilator
COV_DIR := build/coverage
COV_FLOOR := 90
# The two builds run side by side, each on half the cores
COV_BUILD_JOBS := $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
COV_TESTS := random_small_b fetch_error read_error_slow regs desc_rule_07 desc_rule_13 ring_wrap \
	cpl_write_error write_error backpressure_all reset_traffic ssor_random ssor_mode_change
# The rest of the descriptor rules, the full completion ring, resets in SSOR jobs, identical columns and the
# directed tests of the cover points
COV_TESTS += desc_rule_01 desc_rule_02 desc_rule_03 desc_rule_04 desc_rule_05 desc_rule_06 desc_rule_08 \
	desc_rule_09 desc_rule_10 desc_rule_11 desc_rule_12 desc_rule_14 desc_rule_15 desc_rule_16 desc_rule_17 \
	unsupported_precode cpl_full ssor_reset identical_columns prb_mix read_error_channel ring_alone reset_busy \
	traffic_peak
COV_ARGS_random_small_b := +seed=112 +test=random +jobs=6 +backpressure=85
COV_ARGS_fetch_error := +seed=163 +test=fetch_error
COV_ARGS_read_error_slow := +seed=162 +test=read_error +slow
COV_ARGS_regs := +seed=103 +test=regs
COV_ARGS_desc_rule_07 := +seed=147 +test=desc_rule +rule=7
COV_ARGS_desc_rule_13 := +seed=153 +test=desc_rule +rule=13
COV_ARGS_ring_wrap := +seed=134 +test=ring_wrap
COV_ARGS_cpl_write_error := +seed=166 +test=cpl_write_error
COV_ARGS_write_error := +seed=164 +test=write_error
COV_ARGS_backpressure_all := +seed=113 +test=random +jobs=4 +backpressure=35
COV_ARGS_reset_traffic := +seed=167 +test=reset_traffic
COV_ARGS_ssor_random := +seed=615 +test=ssor_random +jobs=8 +backpressure=70
COV_ARGS_ssor_mode_change := +seed=609 +test=ssor_mode_change +wrap
COV_ARGS_desc_rule_01 := +seed=141 +test=desc_rule +rule=1
COV_ARGS_desc_rule_02 := +seed=142 +test=desc_rule +rule=2
COV_ARGS_desc_rule_03 := +seed=143 +test=desc_rule +rule=3
COV_ARGS_desc_rule_04 := +seed=144 +test=desc_rule +rule=4
COV_ARGS_desc_rule_05 := +seed=145 +test=desc_rule +rule=5
COV_ARGS_desc_rule_06 := +seed=146 +test=desc_rule +rule=6
COV_ARGS_desc_rule_08 := +seed=148 +test=desc_rule +rule=8
COV_ARGS_desc_rule_09 := +seed=149 +test=desc_rule +rule=9
COV_ARGS_desc_rule_10 := +seed=150 +test=desc_rule +rule=10
COV_ARGS_desc_rule_11 := +seed=151 +test=desc_rule +rule=11
COV_ARGS_desc_rule_12 := +seed=152 +test=desc_rule +rule=12
COV_ARGS_desc_rule_14 := +seed=154 +test=desc_rule +rule=14
COV_ARGS_desc_rule_15 := +seed=155 +test=desc_rule +rule=15
COV_ARGS_desc_rule_16 := +seed=156 +test=desc_rule +rule=16
COV_ARGS_desc_rule_17 := +seed=157 +test=desc_rule +rule=17
COV_ARGS_unsupported_precode := +seed=140 +test=desc_rule +rule=0
COV_ARGS_cpl_full := +seed=165 +test=cpl_full
COV_ARGS_ssor_reset := +seed=613 +test=ssor_reset
COV_ARGS_prb_mix := +seed=801 +test=prb_mix
COV_ARGS_identical_columns := +seed=131 +test=identical_columns
COV_ARGS_read_error_channel := +seed=802 +test=read_error_channel
COV_ARGS_ring_alone := +seed=804 +test=ring_alone
COV_ARGS_reset_busy := +seed=805 +test=reset_busy
COV_ARGS_traffic_peak := +seed=807 +test=traffic_peak

# Transform precoding: every size of the directed tests, each modulation, both modes, erased PRBs, two TP UEs,
# each fault and each TP rule, with the largest jobs first
COV_TESTS += tp_size_270 tp_size_243 tp_size_128 tp_size_075 tp_size_064 tp_random_a tp_size_027 tp_size_025 \
	tp_size_005 tp_size_003 tp_size_002 tp_size_001 tp_erased_prbs_ssor tp_all_prbs_erased tp_two_ues \
	tp_error_before tp_error_after tp_error_scratch_read tp_error_scratch_read_pass2 tp_error_scratch_write \
	tp_error_scratch_write_pass1 tp_error_reset tp_rule_21 tp_rule_22 tp_rule_23 tp_rule_24 tp_rule_25

# The precoder build's logic is reached only from a testbench built with PRECODER = 1
COV_TESTS_PRECODER := precoder_random precoder_mixed_ring precoder_read_error precoder_write_error \
	precoder_reset_traffic precoder_grid_4k desc_rule_18 desc_rule_19 desc_rule_20 precoder_identical_columns \
	prb_mix_precoder reset_busy_precoder traffic_peak_precoder
COV_ARGS_precoder_random := +seed=718 +test=precoder_random +jobs=10 +backpressure=70
COV_ARGS_precoder_mixed_ring := +seed=712 +test=precoder_mixed_ring
COV_ARGS_precoder_read_error := +seed=714 +test=precoder_read_error
COV_ARGS_precoder_write_error := +seed=715 +test=precoder_write_error
COV_ARGS_precoder_reset_traffic := +seed=717 +test=precoder_reset
COV_ARGS_precoder_grid_4k := +seed=707 +test=precoder_grid_4k
COV_ARGS_desc_rule_18 := +seed=708 +test=precoder_rule +rule=18
COV_ARGS_desc_rule_19 := +seed=709 +test=precoder_rule +rule=19
COV_ARGS_desc_rule_20 := +seed=710 +test=precoder_rule +rule=20
COV_ARGS_precoder_identical_columns := +seed=704 +test=precoder_identical_columns
COV_ARGS_prb_mix_precoder := +seed=803 +test=prb_mix
COV_ARGS_reset_busy_precoder := +seed=806 +test=reset_busy
COV_ARGS_traffic_peak_precoder := +seed=808 +test=traffic_peak
COV_ARGS_tp_size_270 := +seed=911 +test=tp_size +prbs=270 +qm=2 +groups=3 +symbols=2
COV_ARGS_tp_size_243 := +seed=910 +test=tp_size +prbs=243 +qm=8 +groups=4 +symbols=2
COV_ARGS_tp_size_128 := +seed=909 +test=tp_size +prbs=128 +qm=6 +groups=2 +symbols=2
COV_ARGS_tp_size_075 := +seed=908 +test=tp_size +prbs=75 +qm=1 +groups=3 +symbols=2
COV_ARGS_tp_size_064 := +seed=907 +test=tp_size +prbs=64 +qm=4 +groups=2 +symbols=2
COV_ARGS_tp_random_a := +seed=1014 +test=tp_random +jobs=10 +backpressure=70
COV_ARGS_tp_size_027 := +seed=906 +test=tp_size +prbs=27 +qm=2 +groups=3 +symbols=2
COV_ARGS_tp_size_025 := +seed=905 +test=tp_size +prbs=25 +qm=8 +groups=2 +symbols=2
COV_ARGS_tp_size_005 := +seed=904 +test=tp_size +prbs=5 +qm=6 +groups=1 +symbols=3
COV_ARGS_tp_size_003 := +seed=903 +test=tp_size +prbs=3 +qm=1 +groups=2 +symbols=3
COV_ARGS_tp_size_002 := +seed=902 +test=tp_size +prbs=2 +qm=4 +groups=1 +symbols=3
COV_ARGS_tp_size_001 := +seed=901 +test=tp_size +prbs=1 +qm=2 +groups=1 +symbols=3
COV_ARGS_tp_erased_prbs_ssor := +seed=973 +test=tp_erased +ssor
COV_ARGS_tp_all_prbs_erased := +seed=974 +test=tp_erased +all
COV_ARGS_tp_two_ues := +seed=953 +test=tp_shared +shape=two_ues
COV_ARGS_tp_error_before := +seed=991 +test=tp_error +where=before
COV_ARGS_tp_error_after := +seed=993 +test=tp_error +where=after
COV_ARGS_tp_error_scratch_read := +seed=995 +test=tp_error +where=scratch_read
COV_ARGS_tp_error_scratch_read_pass2 := +seed=1019 +test=tp_error +where=scratch_read_pass2
COV_ARGS_tp_error_scratch_write := +seed=997 +test=tp_error +where=scratch_write
COV_ARGS_tp_error_scratch_write_pass1 := +seed=1021 +test=tp_error +where=scratch_write_pass1
COV_ARGS_tp_error_reset := +seed=999 +test=tp_error +where=reset
COV_ARGS_tp_rule_21 := +seed=981 +test=tp_rule +rule=21
COV_ARGS_tp_rule_22 := +seed=983 +test=tp_rule +rule=22
COV_ARGS_tp_rule_23 := +seed=985 +test=tp_rule +rule=23
COV_ARGS_tp_rule_24 := +seed=987 +test=tp_rule +rule=24
COV_ARGS_tp_rule_25 := +seed=989 +test=tp_rule +rule=25

$(COV_DIR)/obj/Vtb_top: FORCE
	@mkdir -p $(COV_DIR)
	verilator --binary --timing --assert --coverage-line --coverage-user --top-module tb_top \
		-f dv/tb/tb.f dv/tb/coverage.vlt --Mdir $(COV_DIR)/obj -j $(COV_BUILD_JOBS) > $(COV_DIR)/build.log 2>&1 \
		|| { tail -n 30 $(COV_DIR)/build.log; exit 1; }

$(COV_DIR)/obj_precoder/Vtb_top: FORCE
	@mkdir -p $(COV_DIR)/precoder
	verilator --binary --timing --assert --coverage-line --coverage-user --top-module tb_top -GPRECODER=1 \
		-f dv/tb/tb_precoder.f dv/tb/coverage.vlt --Mdir $(COV_DIR)/obj_precoder -j $(COV_BUILD_JOBS) \
		> $(COV_DIR)/build_precoder.log 2>&1 || { tail -n 30 $(COV_DIR)/build_precoder.log; exit 1; }

$(COV_DIR)/precoder/%.dat: $(COV_DIR)/obj_precoder/Vtb_top
	@rm -f $@
	$< $(COV_ARGS_$*) +sinr_dump=$(COV_DIR)/precoder/$*.sinr.txt +verilator+coverage+file+$@ \
		> $(COV_DIR)/precoder/$*.log 2>&1 \
		&& grep -qx 'TEST PASSED' $(COV_DIR)/precoder/$*.log \
		&& ! grep -q -E 'TEST FAILED|%Error' $(COV_DIR)/precoder/$*.log \
		|| { rm -f $@; echo "coverage: top_$* (precoder build) failed, see $(COV_DIR)/precoder/$*.log"; exit 1; }

$(COV_DIR)/%.dat: $(COV_DIR)/obj/Vtb_top
	@rm -f $@
	$< $(COV_ARGS_$*) +sinr_dump=$(COV_DIR)/$*.sinr.txt +verilator+coverage+file+$@ > $(COV_DIR)/$*.log 2>&1 \
		&& grep -qx 'TEST PASSED' $(COV_DIR)/$*.log && ! grep -q -E 'TEST FAILED|%Error' $(COV_DIR)/$*.log \
		|| { rm -f $@; echo "coverage: top_$* failed, see $(COV_DIR)/$*.log"; exit 1; }

# Builds and tests run side by side under one make with JOBS slots, or on the slots of make ci
coverage:
	$(MAKE) --no-print-directory $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS)) coverage-report

coverage-report: $(addprefix $(COV_DIR)/,$(addsuffix .dat,$(COV_TESTS))) \
		$(addprefix $(COV_DIR)/precoder/,$(addsuffix .dat,$(COV_TESTS_PRECODER)))
	verilator_coverage --write-info $(COV_DIR)/rtl.info $^
	python3 dv/tb/coverage_summary.py $(COV_DIR)/rtl.info $(COV_FLOOR) --plan doc/test_plan.rst $^

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	verible-verilog-format --verify --inplace $(SV_FILES)

tool-versions:
	@$(TOOL_VERSIONS_CMD)

clean:
	rm -rf build
