# =============================================================================
# tools.mk : commands of the team's simulator and synthesis tools
# =============================================================================

# Event simulator, one testbench per call: FILELIST TOP SEED [+args]
SIM_RUN  := $(TPZ_ROOT)/tools/sim.sh

# Structural check of the whole design: no latch, loop, undriven or multiply
# driven net
ELAB_CMD  = gatesyn lint --top tpz_top_$(1) --rules chip --no-latches -f $(TPZ_ROOT)/rtl/tpz_$(1).f

# Synthesis of one build at the slow corner with the RAM macros: BUILD FILELIST
# SDC OUTDIR
SYNTH_CMD = $(TPZ_ROOT)/tools/synth.sh $(1) $(2) $(3) $(4)

# Synthesis and layout of one unit: UNIT OUTDIR
PNR_CMD     = $(TPZ_ROOT)/tools/pnr.sh $(1) $(2)

# Equivalence of a routed unit with its RTL: UNIT OUTDIR (of PNR_CMD)
EQUIV_CMD = $(TPZ_ROOT)/tools/eqcheck.sh $(1) $(2)

# Timing of a build's routed units joined by its top: BUILD PNRDIR OUTDIR UNITS
ASSEMBLED_CMD = $(TPZ_ROOT)/tools/pnr_assembled.sh $(1) $(2) $(3) $(4)

# Reset check and one scene on a synthesized build: BUILD NETLIST OUTDIR
GATESIM_CMD = $(TPZ_ROOT)/tools/gatesim.sh $(1) $(2) $(3)
