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
