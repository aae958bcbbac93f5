# ============================================================================
# config.mk : layout settings of one unit on ASAP7
# ============================================================================

# The unit comes from the make call (PNR_UNIT, PNR_NETLIST)
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM        = asap7

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# ----------------------------------------------------------------------------
# Netlist and constraints
# ----------------------------------------------------------------------------
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(abspath $(PNR_CONFIG_DIR)bkd_unit.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Retry buffer RAMs
# ----------------------------------------------------------------------------
# Only bkd_retx instantiates them. The other units list them too, so that
# all units share one configuration.
PNR_RAMS               = fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach ram,$(PNR_RAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(PNR_RAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fakeram.*

export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Most units have thousands of port bits, far more than the edge of a die
# sized by cell area can hold. The die is therefore square and large enough
# for both, and the pins use two layers in each direction, one track apart.
PNR_UTILIZATION = 45
PNR_PIN_PITCH   = 0.035
PNR_MARGIN      = 2
PNR_FLOORPLAN  := $(shell python3 $(PNR_CONFIG_DIR)../../tools/pnr_die.py \
                    --netlist $(PNR_NETLIST) --synth-log $(dir $(PNR_NETLIST))../synth.log \
                    --utilization $(PNR_UTILIZATION) --pin-pitch $(PNR_PIN_PITCH) \
                    --margin $(PNR_MARGIN))
export DIE_AREA  = $(wordlist 1,4,$(PNR_FLOORPLAN))
export CORE_AREA = $(wordlist 5,8,$(PNR_FLOORPLAN))

export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY   = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired to 10 ps beyond the constraint, so that the slack after
# extraction at the fast corner stays positive
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 10
