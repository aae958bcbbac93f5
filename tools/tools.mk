# ============================================================================
# tools.mk : command lines of the simulation and implementation tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM         := poppy sim
SIM_THREADS ?= 1
SIM_RUN     := tools/sim_run.sh

# ----------------------------------------------------------------------------
# Synthesis and design checks
# ----------------------------------------------------------------------------
SYN         := gatesyn
SYN_THREADS ?= $(shell nproc)

# Synthesis script run, $(1) is the run record. With the record, an SDC line
# that fails ends the run with an exit code of 2 instead of a warning.
syn_script   = gatesyn --run-record $(1) tools/synth.tcl

# Latches, combinational loops, undriven and multiply driven nets are refused
# only with both options; the bare command accepts all four.
ELAB        := gatesyn lint --rules chip --no-latches

# Modules of $(1) stay black boxes in the elaboration check
elab_blackbox = $(addprefix --blackbox ,$(1))

# ----------------------------------------------------------------------------
# Equivalence and place and route
# ----------------------------------------------------------------------------
EQ          := eqcheck
PNR         := laypnr

export SIM SIM_THREADS SYN SYN_THREADS ELAB
