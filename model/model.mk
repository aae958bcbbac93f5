# ============================================================================
# model.mk : make model, the Murphi runs
# ============================================================================

MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= $(or $(BUILD),build)/model

.PHONY: model
model:
	MODEL_BUILD=$(abspath $(MODEL_BUILD)) $(MODEL_DIR)/run.sh
