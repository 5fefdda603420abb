# Commands of the simulator, the synthesis tool and the router, used by the top Makefile.

SIM        ?= poppy
SYNTH      ?= gatesyn
PNR        ?= laypnr
EQCHECK    ?= eqcheck

# One simulation: $(call sim_run,FILELIST,TOP,SEED,PLUSARGS,LOG)
sim_run = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# Synthesis lint: no latch, loop, undriven or multiply driven net
elab_cmd = $(SYNTH) lint --top chr_rbe --rules chip --no-latches -f $(1)

sim_tests = tools/sim_tests.sh

# Synthesis of one build: $(call synth_cmd,FILELIST,OUTDIR)
synth_cmd = $(SYNTH) tools/synth.tcl $(1) $(2) $(shell nproc)

# Worst slack per unit of a build, from its endpoint report: $(call synth_table_cmd,OUTDIR)
synth_table_cmd = python3 tools/synth_slack.py rtl/chr_rbe.sv $(1)

# Synthesis of one unit of a build: $(call synth_unit_cmd,FILELIST,OUTDIR,MODULE)
synth_unit_cmd = $(SYNTH) tools/synth.tcl $(1) $(2) 2 $(3) syn/chr_unit.sdc

# Tests on synthesized netlists: $(call gate_cmd,NETLISTS,OUTDIR,TESTS,RTL_FILELIST,TB_FILELIST),
# where the RTL file list, if given, supplies the rest of the block around unit netlists
gate_cmd = GATE_RTL="$(4)" GATE_TB="$(5)" tools/gate_sim.sh "$(1)" $(2) $(3)

# Layout of one unit with its synthesis and the equivalence check, part by part where PARTS
# names modules: $(call pnr_unit_cmd,FILELIST,UNIT,OUTDIR,PARAMETERS,PARTS)
pnr_unit_cmd = NUM_CORES=$(PNR_CORES) PNR_PARTS="$(5)" tools/pnr.sh $(2) $(1) $(3) $(4)

# Layout figures of the units laid out: $(call pnr_table_cmd,UNIT_DIRS)
pnr_table_cmd = python3 tools/pnr_table.py $(1)
