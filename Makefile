# ============================================================================
# Makefile : lint, test, elaboration, mutants and synthesis
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS  ?= $(shell nproc)

include tools/tools.mk

# ----------------------------------------------------------------------------
# Design and builds
# ----------------------------------------------------------------------------
TOP    := bkd_adapter
RTL_F  := rtl/bkd_adapter.f
BUILDS := dual single wide wide_single

PARAMS_dual        := STACKS=2 RDI_BYTES=256 MODULES=1 RETRY_DEPTH=128
PARAMS_single      := STACKS=1 RDI_BYTES=256 MODULES=1 RETRY_DEPTH=128
PARAMS_wide        := STACKS=2 RDI_BYTES=512 MODULES=1 RETRY_DEPTH=192 LCLK_KHZ=500000
PARAMS_wide_single := STACKS=1 RDI_BYTES=512 MODULES=1 RETRY_DEPTH=192 LCLK_KHZ=500000

# lclk period in ps at the slow corner. The 512-byte builds run at 500 MHz
# and the others at 360 MHz. The constraints of syn/ read the period from
# LCLK_PERIOD_PS.
LCLK_PS             := 2778
LCLK_PS_wide        := 2000
LCLK_PS_wide_single := 2000

lclk_ps = $(or $(LCLK_PS_$(1)),$(LCLK_PS))

gparams = $(addprefix -G,$(PARAMS_$(1)))

# RAM macros have simulation models in the file list. Synthesis takes the
# macros from their Liberty files instead, and the elaboration check keeps
# them as black boxes.
RTL_SOURCES  = $(shell sed -e 's#//.*##' $(RTL_F) 2> /dev/null | grep -v -e '^[[:space:]]*[-+#]')
MACRO_MODELS = $(filter rtl/common/fakeram%.v,$(RTL_SOURCES))
MACROS       = $(basename $(notdir $(MACRO_MODELS)))

HDL_FILES = $(sort $(shell find rtl dv -type f \( -name '*.v' -o -name '*.sv' \
                -o -name '*.vh' -o -name '*.svh' \) 2> /dev/null))

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 \
                  rtl/lint/verilator.vlt
SLANG_LINT     := slang --std 1364-2005 -Weverything -Werror --error-limit=0 \
                  -f rtl/lint/slang.flags

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
TEST_LIST  := dv/tests.list
TEST_LIMIT ?= 300
T          ?=
TAGS       ?=

# Seed sweep of a random task, outside CI. GROUP is f2 (+TEST=random_f2) or
# f36 (+TEST=random), and CYCLES and FLITS_MAX shorten the runs when given.
# WIDTH fixes RDI_BYTES, which is otherwise drawn from 64, 128, 256 and 512.
N         ?= 100
FIRST     ?= 100000
GROUP     ?= f2
CYCLES    ?=
FLITS_MAX ?=
WIDTH     ?=

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Tasks start longest first by dv/times.tsv, and in this order where it has
# no time
PROOFS ?= stream crc replay throttle lsm retx

formal:
	JOBS=$(JOBS) formal/run.sh $(BUILD)/formal $(PROOFS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
COV_SELECTION := dv/cov/selection.txt

coverage:
	@python3 scripts/coverage.py --list $(TEST_LIST) --out $(BUILD)/coverage \
	    --jobs $(JOBS) --limit $(TEST_LIMIT) --name '$(T)' --selection $(COV_SELECTION)

# Every coverage test with its own counts kept, and the choice made from them
coverage-all:
	@python3 scripts/coverage.py --list $(TEST_LIST) --out $(BUILD)/coverage-all \
	    --jobs $(JOBS) --limit $(TEST_LIMIT) --all

coverage-select:
	@python3 scripts/cov_select.py --list $(TEST_LIST) --run $(BUILD)/coverage-all \
	    --output $(COV_SELECTION)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Units whose mutants run in make mutants. A unit joins once its own tests
# pass.
MUTANT_UNITS ?= csr pex retx rxseq arb rxunpack ram_sp txfmt txpack fdi parity lsm
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_LIMIT ?= 300

# MUTANT_IDS runs only these rows. A draw with SINCE=REF takes only lines
# that the tree adds to REF, is checked on MUTANT_CHECK_BUILD and gives each
# row the first test of its unit whose name matches MUTANT_NAMES.
MUTANT_IDS         ?=
MUTANT_CHECK_BUILD ?= dual
MUTANT_NAMES       ?=
SINCE              ?=

# ----------------------------------------------------------------------------
# Synthesis on ASAP7, slow corner
# ----------------------------------------------------------------------------
SYN_BUILD          := dual
SYN_CORNER_BUILDS  := single narrow quad
SYN_SDC            := syn/bkd_adapter.sdc
SYN_RESETS         := lrst_n
PLATFORM_DIR       ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR            := $(PLATFORM_DIR)/lib/NLDM
WC_NLDM_LIB_FILES  := $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                      $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                      $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                      $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                      $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ADDITIONAL_LIBS    ?= $(patsubst %,$(LIB_DIR)/%.lib,$(MACROS))
DONT_USE_CELLS     := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Arrays are built from flops up to the layout flow's own limit, so an array
# that the layout would refuse stops synthesis too
SYNTH_MEMORY_MAX_BITS := 4096

# Corner builds, synthesized for their slack only
PARAMS_narrow := STACKS=2 RDI_BYTES=64 MODULES=1 RETRY_DEPTH=192
PARAMS_quad   := STACKS=2 RDI_BYTES=256 MODULES=4 RETRY_DEPTH=128

# ----------------------------------------------------------------------------
# Place and route on ASAP7, unit by unit
# ----------------------------------------------------------------------------
# Units whose dual build passes 40,000 cells are laid out at the largest
# RDI_BYTES that stays below it, from the same configuration and constraints.
# bkd_fdi is laid out whole, because its queues hold the same number of bytes
# at every RDI_BYTES.
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC    := syn/pnr/bkd_unit.sdc
PNR_UNITS  ?= lsm pex csr parity rxseq arb txfmt retx txpack rxunpack fdi

PNR_PARAMS_fdi      := RDI_BYTES=256 STACK_ID=0
PNR_PARAMS_arb      := RDI_BYTES=256 STACKS=2
PNR_PARAMS_retx     := RDI_BYTES=128 RETRY_DEPTH=128 STACKS=2
PNR_PARAMS_txfmt    := RDI_BYTES=256
PNR_PARAMS_txpack   := RDI_BYTES=64
PNR_PARAMS_parity   := RDI_BYTES=256 MODULES=1
PNR_PARAMS_rxunpack := RDI_BYTES=64
PNR_PARAMS_rxseq    := STACKS=2
PNR_PARAMS_lsm      := STACKS=2 LCLK_KHZ=360000
PNR_PARAMS_pex      := STACKS=2 MODULES=1 LCLK_KHZ=360000
PNR_PARAMS_csr      := RDI_BYTES=256 MODULES=1 RETRY_DEPTH=128 STACKS=2

# Units of the wide build at 500 MHz, from the same configuration and
# constraints at the wide build's period. A unit whose netlist at 512 bytes
# passes 40,000 cells is laid out at the largest RDI_BYTES that stays below
# it, and at 64 bytes where none does. bkd_fdi is laid out whole, because
# its queues grow at 512 bytes and no width brings it below 40,000 cells.
PNR_WIDE_UNITS ?= lsm pex csr parity rxseq txfmt arb retx txpack rxunpack fdi

PNR_WIDE_PARAMS_fdi      := RDI_BYTES=512 STACK_ID=0
PNR_WIDE_PARAMS_arb      := RDI_BYTES=256 STACKS=2
PNR_WIDE_PARAMS_retx     := RDI_BYTES=128 RETRY_DEPTH=192 STACKS=2
PNR_WIDE_PARAMS_txfmt    := RDI_BYTES=512
PNR_WIDE_PARAMS_txpack   := RDI_BYTES=64
PNR_WIDE_PARAMS_parity   := RDI_BYTES=512 MODULES=1
PNR_WIDE_PARAMS_rxunpack := RDI_BYTES=64
PNR_WIDE_PARAMS_rxseq    := RDI_BYTES=512 STACKS=2
PNR_WIDE_PARAMS_lsm      := STACKS=2 LCLK_KHZ=500000
PNR_WIDE_PARAMS_pex      := STACKS=2 MODULES=1 LCLK_KHZ=500000
PNR_WIDE_PARAMS_csr      := RDI_BYTES=512 MODULES=1 RETRY_DEPTH=192 STACKS=2

include tools/pnr.mk

# ============================================================================
# Targets
# ============================================================================
.PHONY: all lint lint-verilator lint-slang lint-format format test regress tier elab model formal \
        coverage coverage-all coverage-select mutants mutants-draw synth synth-corners clean \
        check-rtl check-tools help sweep

all: lint test elab

help:
	@echo "make lint                  Verilator, slang and Verible format check"
	@echo "make test [T=a,b] [TAGS=x] the CI tier of dv/tests.list, or the lines named"
	@echo "make regress               every line of dv/tests.list, outside CI"
	@echo "make tier                  tag the CI tier of dv/tests.list by its rule"
	@echo "make sweep [GROUP=f2|f36] [N=n] [FIRST=s] [CYCLES=c] [FLITS_MAX=f] [WIDTH=w]"
	@echo "                           seeds of a random task over drawn builds"
	@echo "make elab                  synthesis read of each build"
	@echo "make mutants [MUTANT_IDS=n m]"
	@echo "                           enabled units' mutants (MUTANT_UNITS)"
	@echo "make mutants-draw [ADD=n] [SINCE=ref]"
	@echo "                           draw the mutant table, or add rows to it"
	@echo "make model                 Murphi models"
	@echo "make formal                SymbiYosys proofs of the CRC, stream, throttle, LSM, replay and retry buffer rules"
	@echo "make coverage              line, branch and cover point coverage of the RTL"
	@echo "make coverage-all          every coverage test, each with its own counts"
	@echo "make coverage-select       choose the coverage tests from make coverage-all"
	@echo "make synth                 synthesis of the dual build"
	@echo "make synth-corners         synthesis of the single and corner builds"
	@echo "make synth-wide            synthesis of the wide build at 500 MHz"
	@echo "make pnr [PNR_UNITS=a b]   layout, checks and equivalence of each unit"
	@echo "make pnr-wide [PNR_WIDE_UNITS=a b]"
	@echo "                           the same for the units of the wide build at 500 MHz"
	@echo "make gl                    one top-level test on the synthesized dual netlist"
	@echo "make gl-reset              netlist reset from X, control outputs known"
	@echo "make reset-tree            recovery and removal on the placed reset release net"
	@echo "make eqcheck               equivalence of the dual netlist with the RTL"
	@echo "make signoff               every step above from synth on, with a summary"
	@echo "make format FILES=...      format files in place"

check-rtl:
	@test -f $(RTL_F) || { echo "$(RTL_F) not found"; exit 1; }

# Programs that lint, test, elab, mutants, coverage and formal run
CI_PROGRAMS := $(firstword $(SIM)) $(firstword $(ELAB)) verilator slang \
               verible-verilog-format python3 timeout tar verilator_coverage \
               sby yosys yosys-smtbmc bitwuzla yices-smt2

check-tools:
	@missing=""; \
	for program in $(CI_PROGRAMS); do \
	  command -v $$program > /dev/null || missing="$$missing $$program"; \
	done; \
	if [ -n "$$missing" ]; then echo "not on PATH:$$missing"; exit 1; fi; \
	echo "all on PATH: $(CI_PROGRAMS)"

$(BUILD)/lint $(BUILD)/elab $(BUILD)/synth:
	@mkdir -p $@

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%: check-rtl | $(BUILD)/lint
	@echo "== verilator $*"
	$(VERILATOR_LINT) --top-module $(TOP) $(call gparams,$*) -f $(RTL_F) \
	    2>&1 | tee $(BUILD)/lint/verilator-$*.log

lint-slang-%: check-rtl | $(BUILD)/lint
	@echo "== slang $*"
	$(SLANG_LINT) --top $(TOP) $(call gparams,$*) -f $(RTL_F) \
	    2>&1 | tee $(BUILD)/lint/slang-$*.log

lint-format: | $(BUILD)/lint
	@echo "== format"
	@scripts/format_check.sh $(BUILD)/lint/format $(HDL_FILES)

format:
	@test -n "$(FILES)" || { echo "name the files: make format FILES=..."; exit 1; }
	verible-verilog-format --flagfile=.verible-format --failsafe_success=false \
	    --inplace $(FILES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# With neither T nor TAGS, make test runs the lines tagged ci after checking
# that the tags still follow the rule of scripts/test_tier.py
test:
	@$(if $(T)$(TAGS),,python3 scripts/test_tier.py --check --list $(TEST_LIST) && )\
	python3 scripts/run_tests.py --list $(TEST_LIST) --out $(BUILD)/test \
	    --sim $(SIM_RUN) --jobs $(JOBS) --limit $(TEST_LIMIT) \
	    --name '$(T)' --tags '$(TAGS)' --tier ci

regress:
	@python3 scripts/run_tests.py --list $(TEST_LIST) --out $(BUILD)/regress \
	    --sim $(SIM_RUN) --jobs $(JOBS) --limit $(TEST_LIMIT)

tier:
	@python3 scripts/test_tier.py --list $(TEST_LIST)

sweep:
	@python3 scripts/sweep.py --group $(GROUP) --n $(N) --first $(FIRST) --jobs $(JOBS) \
	    --sim $(SIM_RUN) --out $(BUILD)/sweep-$(GROUP) --limit $(TEST_LIMIT) \
	    $(if $(CYCLES),--cycles $(CYCLES)) $(if $(FLITS_MAX),--flits-max $(FLITS_MAX)) \
	    $(if $(WIDTH),--width $(WIDTH))

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%: check-rtl | $(BUILD)/elab
	@echo "== elab $*"
	$(ELAB) $(call elab_blackbox,$(MACROS)) --top $(TOP) $(call gparams,$*) -f $(RTL_F) \
	    2>&1 | tee $(BUILD)/elab/$*.log
	ELAB_OPTIONS='$(call elab_blackbox,$(MACROS))' ELAB_SKIP='$(TOP) $(MACROS)' \
	    scripts/elab_modules.sh $(BUILD)/elab/$*-modules $(RTL_F) $(PARAMS_$*)

# ----------------------------------------------------------------------------
# Murphi models
# ----------------------------------------------------------------------------
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@test -x model/run.sh || { echo "model: neither model/model.mk nor model/run.sh"; exit 1; }
	model/run.sh
endif

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants: check-rtl
	dv/mutants/run.sh --table $(MUTANT_TABLE) --units '$(MUTANT_UNITS)' \
	    --out $(BUILD)/mutants --jobs $(JOBS) --limit $(MUTANT_LIMIT) \
	    $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)')

mutants-draw: check-rtl
	dv/mutants/draw.sh --table $(MUTANT_TABLE) --list $(TEST_LIST) \
	    --check '$(VERILATOR_LINT) -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) $(call gparams,$(MUTANT_CHECK_BUILD)) -f $(RTL_F)' \
	    $(if $(ADD),--add $(ADD)) $(if $(SEED),--seed $(SEED)) \
	    $(if $(SINCE),--since $(SINCE)) $(if $(MUTANT_NAMES),--names '$(MUTANT_NAMES)')

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
synth: synth-$(SYN_BUILD)

synth-corners: $(addprefix synth-,$(SYN_CORNER_BUILDS))

$(BUILD)/synth/rtl.f: check-rtl $(RTL_F) | $(BUILD)/synth
	$(if $(MACRO_MODELS),grep -v -F $(addprefix -e ,$(MACRO_MODELS)),cat) $(RTL_F) > $@

synth-%: $(BUILD)/synth/rtl.f
	@test -f $(SYN_SDC) || { echo "$(SYN_SDC) not found"; exit 1; }
	@test -n "$(PARAMS_$*)" || { echo "no build named $*"; exit 1; }
	SYN_TOP=$(TOP) SYN_FLIST=$(BUILD)/synth/rtl.f SYN_PARAMS='$(PARAMS_$*)' \
	SYN_SDC=$(SYN_SDC) SYN_LIBS='$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)' \
	SYN_DONT_USE='$(DONT_USE_CELLS)' SYN_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
	SYN_RESETS='$(SYN_RESETS)' LCLK_PERIOD_PS=$(call lclk_ps,$*) \
	SYN_OUT=$(BUILD)/synth/$* \
	    $(call syn_script,$(BUILD)/synth/$*.run.json) \
	    2>&1 | tee $(BUILD)/synth/$*.log

# ----------------------------------------------------------------------------
# Place and route
# ----------------------------------------------------------------------------
.PHONY: pnr pnr-wide

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-wide: $(addprefix pnr-wide-,$(PNR_WIDE_UNITS))

# One unit: $(1) unit, $(2) its parameters, $(3) its folder, $(4) the clock
# period in ps
define pnr_unit
	@test -n "$(2)" || { echo "no unit named $(1)"; exit 1; }
	@test -f $(PNR_CONFIG) -a -f $(PNR_SDC) || { echo "$(PNR_CONFIG) or $(PNR_SDC) not found"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "$(PNR) not found"; exit 1; }
	@mkdir -p $(3)/synth
	@date +%s > $(3)/time.start
	$(call pnr_synth,bkd_$(1),$(2),$(3),$(4)) 2>&1 | tee $(3)/synth.log
	$(call pnr_ref,bkd_$(1),$(2),$(3)) 2>&1 | tee $(3)/ref.log
	$(call pnr_flow,bkd_$(1),$(2),$(3),$(4)) 2>&1 | tee $(3)/flow.log
	python3 tools/pnr_check.py --flow $(3)/flow --design bkd_$(1) \
	    --synth-log $(3)/synth.log --out $(3)/check.json
	$(call pnr_eq,bkd_$(1),$(2),$(3)) 2>&1 | tee $(3)/eq.log
	@date +%s > $(3)/time.end
	@echo "$@: routed, checked and equivalent in $$(( $$(cat $(3)/time.end) - $$(cat $(3)/time.start) )) s"
endef

pnr-%: $(BUILD)/synth/rtl.f
	$(call pnr_unit,$*,$(PNR_PARAMS_$*),$(BUILD)/pnr/$*,$(LCLK_PS))

pnr-wide-%: $(BUILD)/synth/rtl.f
	$(call pnr_unit,$*,$(PNR_WIDE_PARAMS_$*),$(BUILD)/pnr-wide/$*,$(call lclk_ps,wide))

# ----------------------------------------------------------------------------
# Gate level: the dual netlist in simulation and equivalence
# ----------------------------------------------------------------------------
include tools/gl.mk

# ----------------------------------------------------------------------------
# Sign-off
# ----------------------------------------------------------------------------
# Every step runs, in this order, even after one fails. Corner builds and
# units are steps of their own, so that one failure leaves the rest to run.
SIGNOFF_STEPS := synth $(addprefix synth-,$(SYN_CORNER_BUILDS)) synth-wide \
                 $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-wide-,$(PNR_WIDE_UNITS)) \
                 gl gl-reset reset-tree eqcheck

.PHONY: signoff

signoff:
	MAKE='$(MAKE)' scripts/signoff.sh $(BUILD)/signoff $(SIGNOFF_STEPS)

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)
