# Ordering model check

MODEL_DIR ?= build/model
MODEL_THREADS ?= 2
MODEL_SCRIPT := $(dir $(lastword $(MAKEFILE_LIST)))run_models.sh

.PHONY: model
model:
	MODEL_DIR=$(MODEL_DIR) MODEL_THREADS=$(MODEL_THREADS) sh $(MODEL_SCRIPT)
