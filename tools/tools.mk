# team tools: synthesis, simulation, equivalence and place and route
SYNTH_TOOL := gatesyn
SIM_TOOL   := poppy
EQUIV_TOOL := eqcheck
PNR_TOOL   := laypnr

# elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CHECK = $(SYNTH_TOOL) lint --rules chip --no-latches --top $(TOP)
# the macro models are read as ordinary modules, so no file is named twice
ELAB_MODELS =

# the same cocotb tests on the team simulator
# cocotb tests on the team simulator: dv/common/runner.py loads tools/team_sim.py when THR_SIM=team

# synthesis at the ASAP7 slow corner, reports in build/syn/BUILD
SYNTH_THREADS ?= 4
SYNTH_RUN = SYNTH_THREADS=$(SYNTH_THREADS) sh tools/synth.sh

# layout-size place and route under the stock flow, outside CI
# the flow reads its own copy of the netlist, so a later synthesis run cannot change it mid-run
PNR_NETLIST = build/pnr/netlist/thr_top.v
PNR_TAKE    = mkdir -p $(dir $(PNR_NETLIST)) && cp build/syn/layout/thr_top.v $(PNR_NETLIST)
# one synthesis run gives the netlist and the stages of its equivalence check
PNR_SYNTH   = SYNTH_STAGES=1 SYNTH_SLACK=report $(SYNTH_RUN) layout && $(PNR_TAKE)
PNR_VARIANT ?= base
PNR_CORES   ?= 3
PNR_RESULTS = $(CURDIR)/build/pnr/results/asap7/thr_top/$(PNR_VARIANT)
PNR_KEEP    = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc
PNR_RUN     = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(CURDIR)/build/pnr FLOW_VARIANT=$(PNR_VARIANT) NUM_CORES=$(PNR_CORES) \
              OPENROAD_EXE=$(or $(shell command -v $(PNR_TOOL)),$(error $(PNR_TOOL) not found)) \
              SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST)

# equivalence of the layout-size netlist with the RTL, one job for each unit and one for the top
# with its units as black boxes; only a proof passes
EQUIV_THREADS ?= 4
EQUIV_WALL    ?= 3600
EQUIV_SYNTH = SYNTH_STAGES=1 SYNTH_SLACK=report $(SYNTH_RUN)
EQUIV_RUN   = EQ_THREADS=$(EQUIV_THREADS) EQ_WALL=$(EQUIV_WALL) sh tools/eqcheck.sh

# routed netlist of a layout run against the netlist handed to it, as one flat check
EQUIV_ROUTE = EQ_THREADS=$(EQUIV_THREADS) EQ_WALL=$(EQUIV_WALL) sh tools/eqcheck_route.sh
