# Pungwe-CBT build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD_DIR := build
BUILDS := large small
JOBS ?= $(shell nproc)
MODEL_SELFTESTS := $(wildcard dv/model/*selftest.c)
MODEL_SOURCES := $(filter-out $(MODEL_SELFTESTS),$(wildcard dv/model/*.c))
GLS_TEST ?= tb_cbt_2d_sp0_s14_small

ifneq ($(CURDIR),$(ROOT))
$(error run make in $(ROOT), for example make -C $(ROOT))
endif

include $(ROOT)/tools/flow.mk

.PHONY: help lint lint-waivers test regress test-model elab synth pnr equiv gls mutants mutants-ci coverage formal versions clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))
.PHONY: $(addprefix pnr-,$(BUILDS)) $(addprefix equiv-,$(BUILDS))

help:
	@echo "Targets:"
	@echo "  lint        Verilator -Wall and slang on the large and small builds"
	@echo "  elab        synthesis lint of the whole design, both builds"
	@echo "  synth       synthesis and timing of the large and small builds (synth-BUILD for one)"
	@echo "  pnr         synthesis and layout of the small and large builds (pnr-BUILD for one), not in CI"
	@echo "  equiv       equivalence of each routed netlist and its RTL (equiv-BUILD for one), after pnr"
	@echo "  gls         netlist simulation of the small build's synthesized netlist (GLS_TEST=$(GLS_TEST))"
	@echo "  test        the CI set of dv/tests/tests.txt, every row not marked regress (JOBS=$(JOBS))"
	@echo "  regress     every row of dv/tests/tests.txt, the regression-only rows included"
	@echo "  mutants     every planted fault of dv/mutants/mutants.tsv"
	@echo "  mutants-ci  the planted faults of the units in dv/mutants/units_ci.txt"
	@echo "  coverage    line, branch and cover point coverage of the rows in dv/tests/coverage.txt"
	@echo "  formal      SymbiYosys proofs of dv/formal/proofs.txt at small sizes"
	@echo "  versions    versions of the tools"
	@echo "  clean       remove build/lint, build/elab, build/synth, build/test, build/regress, build/mutants,"
	@echo "              build/coverage, build/verilator, build/pnr, build/equiv and build/gls"

lint: lint-waivers $(addprefix lint-,$(BUILDS))

lint-waivers:
	$(call flow_lint_waivers)

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call flow_lint,$*)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call flow_elab,$*)

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	$(call flow_synth,$*)

pnr: pnr-small pnr-large

$(addprefix pnr-,$(BUILDS)): pnr-%:
	$(call flow_pnr,$*)

equiv: equiv-small equiv-large

$(addprefix equiv-,$(BUILDS)): equiv-%:
	$(call flow_equiv,$*)

gls:
	$(call flow_gls,$(GLS_TEST))

# Start the longest rows first, by the times of the last run when there is one
TEST_TIMES = $(wildcard $(BUILD_DIR)/test/results.tsv $(BUILD_DIR)/regress/results.tsv)

test: test-model
	python3 dv/run_tests.py -j $(JOBS) --out $(BUILD_DIR)/test $(addprefix --times ,$(TEST_TIMES))

regress: test-model
	python3 dv/run_tests.py -j $(JOBS) --regress --out $(BUILD_DIR)/regress $(addprefix --times ,$(TEST_TIMES))

test-model:
	@mkdir -p $(BUILD_DIR)/model
	@for selftest in $(MODEL_SELFTESTS); do \
	  name=$$(basename $$selftest .c); \
	  echo "test: reference model $$name"; \
	  gcc -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD_DIR)/model/$$name $$selftest $(MODEL_SOURCES) -lm; \
	  $(BUILD_DIR)/model/$$name; \
	done

mutants:
	python3 dv/mutants/run.py -j $(JOBS)

mutants-ci:
	python3 dv/mutants/run.py -j $(JOBS) --units dv/mutants/units_ci.txt --skip-accepted \
	  --baseline $(BUILD_DIR)/test

coverage:
	python3 dv/coverage.py -j $(JOBS) --out $(BUILD_DIR)/coverage --reuse $(BUILD_DIR)/test

formal:
	python3 dv/formal/run.py -j $(JOBS) --out $(BUILD_DIR)/formal

versions:
	$(call flow_versions)

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/synth $(BUILD_DIR)/test $(BUILD_DIR)/regress \
	  $(BUILD_DIR)/mutants $(BUILD_DIR)/coverage $(BUILD_DIR)/verilator
	rm -rf $(BUILD_DIR)/pnr $(BUILD_DIR)/equiv $(BUILD_DIR)/gls
