SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:

ROOT := $(CURDIR)
BUILD := build
RESULTS := $(BUILD)/results.txt
KNOWN_ISSUES := dv/known_issues.txt
TEST_TIMEOUT ?= 600
CLOCK_GATE_MODULE := alt_clock_gate

# shipped builds, as file list and top
LINT_BUILDS := $(addprefix rtl/common.f:,alt_reset_sync alt_clock_gate alt_fifo alt_ram_1r1w)
ifneq ($(wildcard rtl/alt_me.f),)
LINT_BUILDS += rtl/alt_me.f:alt_me_top
endif
LINT_BUILDS += rtl/alt_cabac.f:alt_cabac_top
ELAB_BUILDS := rtl/alt_me.f:alt_me_top rtl/alt_cabac.f:alt_cabac_top

# synthesis and layout, unit by unit
SYNTH_TOP ?= alt_me_top
SYNTH_LIST ?= rtl/alt_me.f
SYNTH_RESET ?= rst_n
SYNTH_DEFINE := ALT_SYNTH_MACROS
SYNTH_SDC := syn/alt_me.sdc
LAYOUT_CONFIG := syn/config.mk
LAYOUT_NAME := alt_me
PNR_DIR := $(BUILD)/pnr
AREA_DIR := $(BUILD)/area

include tools/tools.mk

# open tools
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
LINT_WAIVERS := rtl/lint_waivers.vlt
SLANG_FLAGS := -q -Wextra -Werror
FORMAT_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.v'))

.PHONY: all lint format elab test test-cabac test-start test-summary coverage formal mutants synth pnr area timing-top clean

all: lint test elab

# lint
lint:
	@test -n "$(LINT_BUILDS)" || { echo "lint: no build to lint" >&2; exit 1; }
	@status=0; \
	for build in $(LINT_BUILDS); do \
		list=$${build%%:*}; top=$${build##*:}; \
		echo "lint $$top from $$list"; \
		test -f "$$list" || { echo "lint: $$list not found" >&2; status=1; continue; }; \
		$(VERILATOR) --lint-only -Wall --quiet-stats --top-module $$top $(LINT_WAIVERS) -F $$list || status=1; \
		$(SLANG) $(SLANG_FLAGS) --top $$top -F $$list || status=1; \
	done; \
	echo "format check"; \
	if ! said=$$($(VERIBLE_FORMAT) --verify --inplace $(FORMAT_FILES) 2>&1 > /dev/null) || [ -n "$$said" ]; then \
		echo "$$said" >&2; echo "lint: files that do not parse or need make format" >&2; status=1; \
	fi; \
	exit $$status

format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FILES)

# elaboration, one run for each block
ELAB_TARGETS := $(foreach build,$(ELAB_BUILDS),elab-$(lastword $(subst :, ,$(build))))
elab: $(ELAB_TARGETS)

define elab_build
.PHONY: elab-$(2)
elab-$(2): ELAB_LIST := $(1)
elab-$(2): ELAB_TOP := $(2)
elab-$(2):
	@test -f $(1) || { echo "elab: $(1) not found" >&2; exit 1; }
	$$(ELAB_CMD)
endef
$(foreach build,$(ELAB_BUILDS),$(eval $(call elab_build,$(firstword $(subst :, ,$(build))),$(lastword $(subst :, ,$(build))))))

# tests
TEST_TARGETS :=
include $(sort $(shell find dv -name tests.mk))
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# $(call run_test,NAME,COMMAND) runs one test from the top folder with TEST_DIR as its own
# folder and appends PASS, FAIL or XFAIL to the results. A test in the known issues list that
# fails is recorded as XFAIL.
define run_test
mkdir -p $(BUILD)/tests/$(1); \
log=$(BUILD)/tests/$(1)/log; \
if TEST_DIR=$(BUILD)/tests/$(1) timeout $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)) $(2) > $$log 2>&1; \
then result=PASS; else result=FAIL; fi; \
if [ $$result = FAIL ] && grep -q '^$(1)[[:space:]]' $(KNOWN_ISSUES); then result=XFAIL; fi; \
echo "$$result $(1)" >> $(RESULTS); \
echo "$$result $(1)"; \
if [ $$result != PASS ]; then tail -n 20 $$log | sed 's/^/    /'; fi
endef

test-start:
	@test -f $(KNOWN_ISSUES) || { echo "test: $(KNOWN_ISSUES) not found" >&2; exit 1; }
	@mkdir -p $(BUILD)
	@rm -f $(RESULTS)
	@touch $(RESULTS)

test: $(TEST_TARGETS) | test-start
	@recorded=$$(wc -l < $(RESULTS)); status=0; \
	if [ $$recorded -ne $(words $(TEST_TARGETS)) ]; then \
		echo "test: $(words $(TEST_TARGETS)) tests but $$recorded results" >&2; status=1; fi; \
	$(MAKE) --no-print-directory test-summary || status=1; \
	exit $$status

# the coder's own tests, for work on that block alone
test-cabac: $(filter test-cabac_%,$(TEST_TARGETS)) | test-start
	@$(MAKE) --no-print-directory test-summary

test-summary:
	@test -f $(RESULTS) || { echo "test: no results, run make test" >&2; exit 1; }
	@passed=$$(grep -c '^PASS ' $(RESULTS) || true); \
	failed=$$(grep -c '^FAIL ' $(RESULTS) || true); \
	expected=$$(grep -c '^XFAIL ' $(RESULTS) || true); \
	if [ $$expected -gt 0 ]; then echo "$$expected known issues failed as listed"; fi; \
	echo "$$passed passed, $$failed failed"; \
	if [ $$((passed + failed + expected)) -eq 0 ]; then echo "test: no test ran" >&2; exit 1; fi; \
	[ $$failed -eq 0 ]

# synthesis and layout
synth:
	$(SYNTH_RECIPE)

pnr:
	$(PNR_RECIPE)

# paths between laid-out units, timed at the top from each unit's timing model
timing-top:
	$(TIMING_TOP_RECIPE)

# cells, registers and area by submodule of the clusters' parts, each kept as a module
AREA_UNITS ?= $(shell awk '$$NF ~ /^part:/ { print $$1 }' $(SYNTH_UNIT_TABLE))
area:
	@$(MAKE) --no-print-directory SYNTH_DIR=$(AREA_DIR) SYNTH_HIERARCHY=1 \
		$(addprefix synth-,$(AREA_UNITS))
	python3 syn/area_report.py $(addprefix $(AREA_DIR)/,$(AREA_UNITS)) | tee $(AREA_DIR)/summary.txt

clean:
	rm -rf $(BUILD)
