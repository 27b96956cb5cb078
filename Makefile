SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
BUILDS := syn/builds.txt
TESTARGS ?=
MODEL_TIMEOUT := 300
MODEL_THREADS := 2

.PHONY: all lint test elab model clean

all: lint test elab

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	@grep -v -e '^\s*#' -e '^\s*$$' $(BUILDS) | while read -r name filelist top params; do \
	  echo "lint $$name"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $$filelist --top-module $$top $$params \
	    > $(BUILD)/lint/$$name.verilator.log 2>&1 \
	    || { cat $(BUILD)/lint/$$name.verilator.log; exit 1; }; \
	  slang -q -Werror -Wunassigned-variable -f $$filelist --top $$top $$params \
	    > $(BUILD)/lint/$$name.slang.log 2>&1 \
	    || { cat $(BUILD)/lint/$$name.slang.log; exit 1; }; \
	done
	@echo "lint clean"

# TEST
test:
	python3 scripts/run_tests.py --build $(BUILD)/test $(TESTARGS)

# ELAB
elab:
	@mkdir -p $(BUILD)/elab
	@grep -v -e '^\s*#' -e '^\s*$$' $(BUILDS) | while read -r name filelist top params; do \
	  echo "elab $$name"; \
	  ELAB_FILELIST=$$filelist ELAB_TOP=$$top ELAB_PARAMS="$$params" \
	    ELAB_DUMP=$(BUILD)/elab/$$name.il \
	    yosys -q -l $(BUILD)/elab/$$name.log -c syn/elab.tcl > /dev/null \
	    || { grep -i -e error -e warning $(BUILD)/elab/$$name.log; exit 1; }; \
	done
	@echo "elab clean"

# MODEL
model:
	@mkdir -p $(BUILD)/model
	@models=$$(ls dv/murphi/*.m 2>/dev/null || true); \
	if [ -z "$$models" ]; then echo "no Murphi models in dv/murphi"; exit 1; fi; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "model $$name"; \
	  rumur --threads $(MODEL_THREADS) --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -pthread -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c; \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 \
	    || { tail -40 $(BUILD)/model/$$name.log; echo "model $$name failed or timed out"; exit 1; }; \
	  tail -3 $(BUILD)/model/$$name.log; \
	done

clean:
	rm -rf $(BUILD) obj_dir
