TOP     := thr_top
BUILDS  := full layout
PYTEST  := python3 -m pytest
SEED    ?= 1
JOBS    ?= 4
TEAM_JOBS ?= 3
COVERAGE_DATA := build/coverage/data
TEAM_TESTS ?= dv/tests
MUTANT_JOBS ?= 4
FORMAL_JOBS ?= 1

# the team simulator's part on a machine with fewer than 8 cores
TEAM_SUBSET := $(filter-out dv/tests/top/,$(wildcard dv/tests/*/)) \
	dv/tests/top/test_top.py::test_top_basic_layout dv/tests/top/test_top.py::test_top_reset_layout

# one test at a time to each worker, in the order of dv/tests/conftest.py
SCHEDULE := --dist load --maxschedchunk 1

include tools/tools.mk

.PHONY: all lint test test-long test-team elab mutants model synth equiv pnr-macros pnr gate gate-route clean $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

# lint every shipped build with both front ends
lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%: | build
	verilator --lint-only -Wall -Wno-fatal --top-module $(TOP) -F rtl/thr_$*.f rtl/lint/waivers.vlt 2>&1 | tee build/lint-$*.log
	@! grep -q '^%\(Warning\|Error\)' build/lint-$*.log
	slang --top $(TOP) -F rtl/thr_$*.f

# unit and top-level tests, built with line, branch and cover-point coverage
# the exit status is kept beside the data, so the report can refuse an incomplete run
test: | build
	rm -rf $(COVERAGE_DATA)
	mkdir -p $(COVERAGE_DATA)
	THR_COVERAGE=$(CURDIR)/$(COVERAGE_DATA) THR_SEED=$(SEED) \
	  $(PYTEST) -q -p no:cacheprovider -n $(JOBS) $(SCHEDULE) --junitxml=build/test-report.xml dv/tests; \
	  status=$$?; echo $$status > $(COVERAGE_DATA)/exit; exit $$status

# long top-level runs (goodput under loss, slow ticks, holdback at the event ports), outside CI
test-long: | build
	THR_LONG=1 THR_SEED=$(SEED) $(PYTEST) -q -p no:cacheprovider dv/tests/top/test_top.py::test_top_long \
	  dv/tests/top/test_top.py::test_top_rules_long

# the same tests on the team simulator, see tools/README.rst
test-team: | build
	THR_SIM=team THR_SEED=$(SEED) $(PYTEST) -q -p no:cacheprovider -n $(TEAM_JOBS) $(SCHEDULE) \
	  --junitxml=build/test-team-report.xml $(TEAM_TESTS)

# whole-design elaboration with the synthesis front end
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%: | build
	$(ELAB_CHECK) $(ELAB_MODELS) -F rtl/thr_$*.f

# full-size and layout-size synthesis at the slow corner, reports in build/syn
synth: | build
	$(SYNTH_RUN) full layout

# layout-size netlist against the RTL, unit by unit, reports in build/syn/layout/eq
equiv: | build
	$(EQUIV_SYNTH) layout
	$(EQUIV_RUN) layout

# macro placement for syn/macro_place.tcl, from the macro placer on the layout-size netlist
PNR_MACROS_DIR = build/pnr/results/asap7/thr_top/macros
pnr-macros: | build
	$(PNR_SYNTH)
	rm -rf build/pnr/*/asap7/thr_top/macros
	$(PNR_RUN) FLOW_VARIANT=macros MACRO_PLACEMENT_TCL= POST_MACRO_PLACE_TCL=$(CURDIR)/syn/macro_post.tcl \
	  MACRO_EXPORT=$(CURDIR)/$(PNR_MACROS_DIR)/macro_place.tcl $(CURDIR)/$(PNR_MACROS_DIR)/2_2_floorplan_macro.odb
	cp $(PNR_MACROS_DIR)/macro_place.tcl syn/macro_place.tcl

# the release check of the layout-size build, outside CI: one synthesis run with the stages
# of the equivalence check, then the layout to GDS, the equivalence check and the gate-level
# test side by side, then the routed netlist against the netlist that layout was given
# it fails on any missed layout figure, any check that ends without a proof, and any failed case
PNR_COMMIT = build/pnr/netlist/commit
PNR_LOGS   = build/pnr/check
pnr: | build
	rm -rf $(PNR_LOGS) build/pnr/eq/$(PNR_VARIANT) \
	  $(foreach dir,logs objects reports results,build/pnr/$(dir)/asap7/thr_top/$(PNR_VARIANT))
	mkdir -p $(PNR_LOGS)
	$(PNR_SYNTH)
	git describe --always --dirty --abbrev=7 > $(PNR_COMMIT)
	$(MAKE) --no-print-directory -j 3 pnr-layout pnr-equiv pnr-gate
	$(MAKE) --no-print-directory equiv-route
	@echo "make pnr: every check passed on the netlist of $$(cat $(PNR_COMMIT))"

# the parts of make pnr, each with its own log in build/pnr/check
# the flow runs its stages one at a time, outside the job slots of make pnr
PNR_DRC = build/pnr/reports/asap7/thr_top/$(PNR_VARIANT)/5_route_drc.rpt
.PHONY: pnr-layout pnr-equiv pnr-gate
pnr-layout: | build
	@mkdir -p $(PNR_LOGS)
	@echo "layout: floorplan to GDS, log in $(PNR_LOGS)/layout.log"
	@$(PNR_RUN) -j 1 finish > $(PNR_LOGS)/layout.log 2>&1 || \
	  { tail -30 $(PNR_LOGS)/layout.log; echo "layout: the flow failed"; exit 1; }
	@test -f $(PNR_DRC) || { echo "layout: missing $(PNR_DRC)"; exit 1; }
	@test -s $(PNR_COMMIT) || { echo "layout: missing $(PNR_COMMIT)"; exit 1; }
	python3 syn/layout_report.py build/pnr $(PNR_VARIANT) "the netlist of $$(cat $(PNR_COMMIT))"

pnr-equiv: | build
	@mkdir -p $(PNR_LOGS)
	@echo "equivalence: layout-size netlist against the RTL, log in $(PNR_LOGS)/equiv.log"
	@$(EQUIV_RUN) layout > $(PNR_LOGS)/equiv.log 2>&1; status=$$?; tail -11 $(PNR_LOGS)/equiv.log; exit $$status

pnr-gate: | build
	@mkdir -p $(PNR_LOGS)
	@echo "gate level: the netlist given to layout, log in $(PNR_LOGS)/gate.log"
	@$(MAKE) --no-print-directory gate GATE_NETLIST=$(PNR_NETLIST) > $(PNR_LOGS)/gate.log 2>&1; status=$$?; tail -3 $(PNR_LOGS)/gate.log; exit $$status

# final netlist of the last layout run against the netlist it was given, reports in build/pnr/eq
.PHONY: equiv-route
equiv-route: | build
	$(EQUIV_ROUTE) $(PNR_NETLIST) $(PNR_RESULTS)/6_final.v build/pnr/eq/$(PNR_VARIANT)

# layout-size pair tests on the synthesized netlist and on the routed one, outside CI
# GATE_MODULE=cocotb_gate_basic GATE_CASES=test_tick_wrap runs a basic test instead of the short cases
GATE_MODULE ?= cocotb_gate_short
GATE_CASES  ?=
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST   = THR_SIM=team THR_SEED=$(SEED) THR_GATE_CELLS="$(GATE_CELLS)" THR_GATE_MODULE=$(GATE_MODULE) \
              THR_GATE_CASES=$(GATE_CASES) \
              $(PYTEST) -q -p no:cacheprovider dv/gate

GATE_NETLIST ?= build/syn/layout/thr_top.v
gate: | build
	THR_GATE_NETLIST=$(CURDIR)/$(GATE_NETLIST) THR_GATE_LABEL=synth $(GATE_TEST)

gate-route: | build
	$(PNR_RUN) $(PNR_KEEP) 5_route.odb.v
	THR_GATE_NETLIST=$(PNR_RESULTS)/5_route.odb.v THR_GATE_LABEL=route $(GATE_TEST)

# deliberate one-line RTL faults, each on its own copy (doc/mutants.rst)
mutants: | build
	python3 dv/mutants/run.py -j $(MUTANT_JOBS)

# protocol models, outside CI
model:
	bash dv/murphi/run.sh

# proofs at small sizes, each task in its own folder under build/formal (doc/formal.rst)
FORMAL_TASKS := fifo:depth4 fifo:depth3 err_log:count4 err_log:count3 err_log:count2 err_log:records \
	tx_credit:typical tx_credit:minimum tx_credit:reach send_ctx:window send_ctx:wheel send_ctx:reach \
	retx_slot:slots retx_slot:pairdown wheel_lists:prove wheel_lists:reach \
	ing_banks:banks ing_banks:reach ing_knockout:ports8 ing_knockout:reach \
	rob_free:prove rob_free:reach rob_blocks:prove rob_blocks:reach asm_window:prove asm_window:reach \
	asm_packets:prove asm_packets:bounded asm_packets:reach

.PHONY: formal coverage coverage-report

# FORMAL_JOBS tasks at a time; xargs fails when any task fails, after the others have run
formal: | build
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -n 1 sh -c ' \
	  file=$${0%%:*}; task=$${0##*:}; log=build/formal-$${file}_$$task.log; \
	  (cd dv/formal && sby -f -d ../../build/formal/$${file}_$$task $$file.sby $$task) > $$log 2>&1; \
	  tail -n 1 $$log; \
	  grep -q "DONE (PASS, rc=0)\|DONE (FAIL, rc=0)" $$log'

# coverage report of the last make test, in build/coverage/report
coverage-report: | build
	python3 dv/coverage/report.py $(COVERAGE_DATA) --out build/coverage/report > build/coverage/summary.txt; \
	  status=$$?; cat build/coverage/summary.txt; exit $$status

# the test run and its report
coverage: test
	$(MAKE) coverage-report

build:
	mkdir -p build

clean:
	rm -rf build
