# ============================================================================
# pnr.mk : command lines of unit synthesis, layout and equivalence
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
NUM_CORES   ?= 3
PNR_THREADS ?= 3
PNR_EXE     ?= $(shell command -v $(PNR))

# Arguments of the commands below: $(1) unit, $(2) its parameters, $(3) its
# folder under $(BUILD), $(4) the lclk period in ps that the unit SDC reads
pnr_results = $(abspath $(3))/flow/results/asap7/$(1)/base

# ----------------------------------------------------------------------------
# Synthesis and reference
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence check of the routed netlist, and the
# routed timing, not the slack at ideal clocks, decides on setup
pnr_synth = rm -rf $(3)/synth/stages && \
            SYN_TOP=$(1) SYN_FLIST=$(BUILD)/synth/rtl.f SYN_PARAMS='$(2)' \
            SYN_SDC=$(PNR_SDC) SYN_LIBS='$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)' \
            SYN_DONT_USE='$(DONT_USE_CELLS)' SYN_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
            SYN_RESETS=rst_n SYN_THREADS=$(PNR_THREADS) SYN_OUT=$(3)/synth \
            LCLK_PERIOD_PS=$(4) \
            SYN_STAGES=$(3)/synth/stages SYN_SLACK_GATE=0 \
            $(SYN) --run-record $(3)/synth/run.json tools/eq_synth.tcl

# The RAM models are read as black boxes, so the check compares the macros
# at their pins
pnr_ref = mkdir -p $(3)/ref && \
          $(SYN) ref --top $(1) $(addprefix -G,$(2)) $(addprefix --blackbox ,$(MACROS)) \
            --findings $(3)/ref/findings.txt -f $(RTL_F) -o $(3)/ref/$(1).v

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The netlist is copied in as the flow's own synthesis result, with its time
# kept, and -o stops the flow from running its synthesis again. Under -o the
# flow no longer sees a new netlist or SDC, and it never sees a change of the
# layout settings or of the scripts it is given, so a layout is kept only if
# the sum of all of them matches the one stamped after it finished, and is
# removed otherwise. The clock period counts as an input too. The hook after
# the final report times each corner on its own.
pnr_stamp  = $(abspath $(3))/flow/inputs.sha256
pnr_inputs = $(3)/synth/$(1).v $(PNR_SDC) $(PNR_CONFIG) tools/pnr_die.py tools/pnr_corners.tcl
pnr_flow = { inputs=$$({ cat $(pnr_inputs); echo "LCLK_PERIOD_PS=$(4)"; } | sha256sum) && \
           { [ "$$(cat $(pnr_stamp) 2> /dev/null)" = "$$inputs" ] || rm -rf $(abspath $(3))/flow; } && \
           mkdir -p $(call pnr_results,$(1),$(2),$(3)) && \
           cp -p $(3)/synth/$(1).v $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v && \
           cp -p $(PNR_SDC) $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc && \
           env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL LCLK_PERIOD_PS=$(4) \
           make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
             FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(3))/flow \
             PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(3))/synth/$(1).v \
             OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
             POST_FINAL_REPORT_TCL=$(abspath tools/pnr_corners.tcl) \
             -o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v \
             -o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc \
             finish && \
           echo "$$inputs" > $(pnr_stamp); }

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# The RAM macros take their pins from the reference's box file. Their Liberty
# files are left out, because the checker refuses a box that shadows a cell.
pnr_eq = EQ_THREADS=$(PNR_THREADS) tools/pnr_eq.sh $(3)/eq $(1) $(3)/ref/$(1).v \
           $(call pnr_results,$(1),$(2),$(3))/6_final.v $(3)/synth/stages \
           $(WC_NLDM_LIB_FILES)
