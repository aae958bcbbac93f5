# ============================================================================
# gl.mk : gate-level simulation and equivalence of the dual netlist
# ============================================================================

# ----------------------------------------------------------------------------
# Netlist and models
# ----------------------------------------------------------------------------
GL_BUILD   := dual
GL_NETLIST := $(BUILD)/synth/$(GL_BUILD)/$(TOP).v
GL_CELLS   := $(PLATFORM_DIR)/verilog/stdcell
GL_DIR     := $(BUILD)/gl
GL_LIMIT   ?= 1800

# Specify blocks off: the cells run on zero delays, and every flop starts
# from x because no start value is given
GL_SIM     := $(SIM) -nospecify

GL_ENV      = GL_SIM='$(GL_SIM)' SIM='$(SIM)' SIM_RUN=$(SIM_RUN) SIM_THREADS=$(SIM_THREADS) \
              BKD_GL_NETLIST=$(GL_NETLIST) BKD_GL_CELLS=$(GL_CELLS)

# Top-level test: both stacks, CRC errors and replays, as tb_crc_errors_dual
GL_TEST_NAME := gl_crc_errors_dual
GL_TEST_SEED := 15
GL_TEST_ARGS := $(PARAMS_$(GL_BUILD)) +TEST=crc_errors +ERR_N=20 +FLITS=400

# Reset from x, held for the minimum of the interface specification
GL_RESET_NAME  := gl_reset_dual
GL_RESET_ARGS  := RESET_EDGES=2 CHECK_EDGES=32

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so it
# runs in the real folder with the inputs one folder below
EQ_DIR       = $(BUILD)/eqcheck
EQ_BUDGET_S ?= 3600
EQ_RSS_GB   ?= 16
EQ_THREADS  ?= 3
EQ_LIBS      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
EQ_SYN_ENV   = SYN_TOP=$(TOP) SYN_FLIST=$(BUILD)/synth/rtl.f SYN_PARAMS='$(PARAMS_$(GL_BUILD))' \
               SYN_SDC=$(SYN_SDC) SYN_LIBS='$(EQ_LIBS)' SYN_DONT_USE='$(DONT_USE_CELLS)' \
               SYN_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) SYN_RESETS='$(SYN_RESETS)'

# Shell step after a failed synthesis run with log $(1) and netlist $(2): it
# passes only where the run failed on setup slack alone
gl_slack_only = { grep '^synth.tcl: setup slack' $(1) \
                  && echo "the netlist misses setup and is used all the same" \
                  || { tail -n 5 $(1); rm -f $(2); exit 1; }; }

# ============================================================================
# Targets
# ============================================================================
.PHONY: gl gl-reset eqcheck

# The netlist of make synth, built again only when its sources change. A
# netlist that misses setup is still simulated and proved, and the run says so.
$(GL_NETLIST): $(RTL_F) $(RTL_SOURCES) $(wildcard rtl/include/*.vh) $(SYN_SDC) tools/synth.tcl
	$(MAKE) --no-print-directory synth-$(GL_BUILD) BUILD=$(BUILD) \
	    || $(call gl_slack_only,$(BUILD)/synth/$(GL_BUILD).log,$@)
	@test -s $@ || { echo "synthesis wrote no netlist $@"; exit 1; }

gl: $(GL_NETLIST)
	$(GL_ENV) scripts/gl_test.sh --rtl dv/tb/bkd_tb.f $(GL_DIR)/$(GL_TEST_NAME) $(GL_TEST_NAME) \
	    dv/gl/bkd_gl_tb.f bkd_tb_top $(GL_TEST_SEED) $(GL_LIMIT) $(GL_TEST_ARGS) \
	    2>&1 | tee $(GL_DIR)/$(GL_TEST_NAME).log

gl-reset: $(GL_NETLIST)
	$(GL_ENV) scripts/gl_test.sh $(GL_DIR)/$(GL_RESET_NAME) $(GL_RESET_NAME) \
	    dv/gl/bkd_gl_reset.f bkd_gl_reset_tb 1 $(GL_LIMIT) $(GL_RESET_ARGS) \
	    2>&1 | tee $(GL_DIR)/$(GL_RESET_NAME).log

$(GL_DIR):
	@mkdir -p $@

gl: | $(GL_DIR)
gl-reset: | $(GL_DIR)

# The stages need a synthesis run of their own, whose netlist must be that of
# make synth. Both rules take rtl.f, which make writes anew on every call, as
# order-only, so that only a change of the RTL builds them again.
$(EQ_DIR)/in/net/$(TOP).v: $(RTL_F) $(RTL_SOURCES) $(wildcard rtl/include/*.vh) $(SYN_SDC) \
                           tools/synth.tcl tools/eq_synth.tcl | $(BUILD)/synth/rtl.f
	@mkdir -p $(EQ_DIR)/in
	rm -rf $(EQ_DIR)/in/stages
	$(EQ_SYN_ENV) SYN_OUT=$(EQ_DIR)/in/net SYN_STAGES=$(EQ_DIR)/in/stages \
	    $(SYN) --run-record $(EQ_DIR)/synth.run.json tools/eq_synth.tcl \
	    > $(EQ_DIR)/synth.log 2>&1 || $(call gl_slack_only,$(EQ_DIR)/synth.log,$@)

$(EQ_DIR)/in/ref/$(TOP).v: $(RTL_F) $(RTL_SOURCES) $(wildcard rtl/include/*.vh) | $(BUILD)/synth/rtl.f
	@mkdir -p $(dir $@)
	$(SYN) ref --top $(TOP) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix -G ,$(PARAMS_$(GL_BUILD))) \
	    --findings $(EQ_DIR)/in/ref/findings.txt -o $@ -f $(BUILD)/synth/rtl.f \
	    > $(EQ_DIR)/ref.log 2>&1 || { tail -n 5 $(EQ_DIR)/ref.log; rm -f $@; exit 1; }

eqcheck: $(GL_NETLIST) $(EQ_DIR)/in/net/$(TOP).v $(EQ_DIR)/in/ref/$(TOP).v
	@command -v $(EQ) > /dev/null || { echo "$(EQ) not on PATH"; exit 1; }
	@cmp -s $(GL_NETLIST) $(EQ_DIR)/in/net/$(TOP).v \
	    || { echo "$(GL_NETLIST) differs from the netlist with stages"; exit 1; }
	@echo "the netlist of make synth is the one proved"
	@echo "reference findings other than names:"
	@grep -v -e '^wire ' -e '^file ' -e '^module ' -e '^memory ' $(EQ_DIR)/in/ref/findings.txt || true
	tools/eq_job.sh $(EQ_DIR)/job.yaml $(TOP) lclk $(EQ_BUDGET_S) $(EQ_RSS_GB) $(EQ_THREADS) \
	    in/ref/$(TOP).v in/net/$(TOP).v in/stages $(EQ_LIBS)
	cd "$$(realpath $(EQ_DIR))" && /usr/bin/time -f "eqcheck: %e s wall, %M KB peak" \
	    $(EQ) --config job.yaml 2>&1 | tee eqcheck.log

# ----------------------------------------------------------------------------
# Reset release net
# ----------------------------------------------------------------------------
# The set and clear pins of the dual netlist's synchronized reset are placed
# on an even grid over a die of the netlist's area at the units' utilization,
# and laypnr buffers the net and times recovery and removal at the slow corner
RST_DIR      = $(BUILD)/reset_tree
RST_SDC     := syn/bkd_reset_tree.sdc
RST_UTIL    := 45

.PHONY: reset-tree

reset-tree: $(GL_NETLIST)
	@mkdir -p $(RST_DIR)
	area=$$(awk '$$1 == "area" {print $$2; exit}' $(BUILD)/synth/$(GL_BUILD).log) && \
	{ test -n "$$area" || { echo "no area in $(BUILD)/synth/$(GL_BUILD).log"; exit 1; }; } && \
	python3 tools/reset_tree.py --netlist $(GL_NETLIST) --area $$area --utilization $(RST_UTIL) \
	    --out $(RST_DIR)/bkd_reset_tree.v --places $(RST_DIR)/places.txt | tee $(RST_DIR)/model.txt
	cd $(RST_DIR) && RESET_NET_BUFFERED=1 PLATFORM_DIR=$(PLATFORM_DIR) \
	    RST_NETLIST=bkd_reset_tree.v RST_PLACES=places.txt RST_SDC=$(abspath $(RST_SDC)) \
	    RST_DIE=$$(awk '$$1 == "die" {print $$2}' model.txt) RST_OUT=. \
	    RST_LIBS='$(WC_NLDM_LIB_FILES)' \
	    $(PNR_EXE) -exit $(abspath tools/reset_tree.tcl) 2>&1 | tee reset_tree.log; \
	    exit $${PIPESTATUS[0]}
