# line, branch and cover point coverage, measured by Verilator because the simulator counts none

VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_COVER_FILE := dv/sva/alt_me_cover.sv
COV_GOAL := 90
COV_JOBS ?= $(SIM_JOBS)

# Every model keeps its assertions and random start values. The C++ harnesses save their
# coverage from a final block bound into their top.
COV_FLAGS := --assert -Wno-fatal --x-assign unique --x-initial unique --coverage-line \
	--coverage-user
COV_WRITER := dv/coverage/coverage_write.sv $(ROOT)/dv/coverage/coverage_write.cpp

# Only the run-time code of the top level is built at -O2. Its constructors, which register
# the coverage points and are a large share of the code, are built without optimization, and
# long functions are split, to keep the build within minutes.
COV_TOP_FLAGS := --cc --exe --build -j $(COV_JOBS) $(COV_FLAGS) --output-split-cfuncs 2000 \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

# Unit testbenches run for seconds, so they are built without optimization. They build and run
# at a lower priority, to leave the processors to the top level, which takes longest.
COV_UNIT_FLAGS := -j 2 $(COV_FLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O1"
COV_UNIT_NICE := nice -n 10

# tests, as the test fragments declare them
COV_ALL_TESTS := $(patsubst test-%,%,$(TEST_TARGETS))
COV_TOP_TESTS := $(TOP_TESTS)
COV_FETCH_TESTS := $(filter fetch_%,$(COV_ALL_TESTS))
COV_FME_SIZES := $(patsubst fme_n%,%,$(filter fme_n%,$(COV_ALL_TESTS)))
COV_SV_TESTS := $(foreach test,$(COV_ALL_TESTS),$(if $($(test)_TOP),$(test)))
COV_RUNS := $(COV_TOP_TESTS) $(COV_FETCH_TESTS) $(addprefix fme_n,$(COV_FME_SIZES)) \
	$(COV_SV_TESTS)

# $(call cov_build,NAME,VERILATOR ARGUMENTS) builds $(COV_DIR)/NAME/sim. Verilator skips a
# model whose sources did not change. A model that does not build is deleted.
define cov_build
.PHONY: $(COV_DIR)/$(1)/sim
$(COV_DIR)/$(1)/sim:
	@mkdir -p $(COV_DIR)/$(1)
	@echo "coverage model $(1)"
	@if ! $(if $(filter-out top,$(1)),$(COV_UNIT_NICE)) $(VERILATOR) $(2) --Mdir $(COV_DIR)/$(1) \
		-o sim > $(COV_DIR)/$(1)/build.log 2>&1; then \
		rm -f $$@; echo "coverage model $(1) did not build"; tail -n 20 $(COV_DIR)/$(1)/build.log; fi
endef

# $(call cov_run,TEST,MODEL,ARGUMENTS) runs a model into $(COV_DATA)/TEST.dat and records
# PASS or FAIL in $(COV_DATA)/TEST.result
define cov_run
COV_RESULTS += $(COV_DATA)/$(1).result
$(COV_DATA)/$(1).result: $(COV_DIR)/$(2)/sim $(if $(filter top,$(2)),| $(TOP_CLIPS))
	@mkdir -p $(COV_DATA) $(COV_DIR)/logs
	@rm -f $(COV_DATA)/$(1).dat
	@if TEST_DIR=$(COV_DIR)/logs $(if $(filter-out top,$(2)),$(COV_UNIT_NICE)) \
		timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) $(COV_DIR)/$(2)/sim \
		$(3) +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_DIR)/logs/$(1).log 2>&1 \
		&& test -s $(COV_DATA)/$(1).dat; \
	then echo PASS > $$@; else echo FAIL > $$@; echo "coverage run $(1) failed"; fi
endef

COV_RESULTS :=

# top level
$(eval $(call cov_build,top,$(COV_TOP_FLAGS) --top-module $(top_TOP) \
	$(addprefix -CFLAGS ,$(top_CFLAGS)) +define+ALT_COVERAGE_TOP=$(top_TOP) \
	$(top_SOURCES) $(COV_WRITER) $(top_HARNESS)))
$(foreach test,$(COV_TOP_TESTS),$(eval $(call cov_run,$(test),top,$$($(test)_ARGS) \
	$$(call SIM_RANDOM_START,$$(or $$($(test)_SEED),1)))))

# fetcher
$(eval $(call cov_build,fetch,--binary --timing $(COV_UNIT_FLAGS) --top-module $(fetch_TOP) \
	$(fetch_SOURCES)))
$(foreach test,$(COV_FETCH_TESTS),$(eval $(call cov_run,$(test),fetch,$$($(test)_ARGS) \
	$$(call SIM_RANDOM_START,$$(or $$($(test)_SEED),1)))))

# fractional refinement, one model a size
$(foreach size,$(COV_FME_SIZES),$(eval $(call cov_build,fme_n$(size),--cc --exe --build \
	$(COV_UNIT_FLAGS) -GN=$(size) --top-module tb_fme \
	$(addprefix -CFLAGS ,$(fme_CFLAGS) -DFME_N=$(size)) +define+ALT_COVERAGE_TOP=tb_fme \
	$(fme_SOURCES) $(COV_WRITER) $(abspath $(fme_HARNESS)))))
$(foreach size,$(COV_FME_SIZES),$(eval $(call cov_run,fme_n$(size),fme_n$(size), \
	$$(fme_n$(size)_ARGS) $$(call SIM_RANDOM_START,1))))

# SystemVerilog testbenches, whose -G arguments are build options
$(foreach test,$(COV_SV_TESTS),$(eval $(call cov_build,$(test),--binary --timing \
	$(COV_UNIT_FLAGS) --top-module $$($(test)_TOP) \
	$$(filter -G%,$$(subst -G ,-G,$$($(test)_ARGS))) $$($(test)_SOURCES))))
$(foreach test,$(COV_SV_TESTS),$(eval $(call cov_run,$(test),$(test), \
	$$(filter-out -G%,$$(subst -G ,-G,$$($(test)_ARGS))) \
	$$(call SIM_RANDOM_START,$$(or $$($(test)_SEED),1)))))

# The top level builds first, because it takes longest. A run that fails gives no coverage if
# it stops before its end, and fails the target unless the known issues list it.
.PHONY: coverage-runs
coverage-runs: $(COV_DIR)/top/sim $(COV_RESULTS)

coverage: | $(TOP_CLIPS)
	@test -f $(COV_EXCLUSIONS) || { echo "coverage: $(COV_EXCLUSIONS) not found" >&2; exit 1; }
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -j $(COV_JOBS) coverage-runs || status=1; \
	failed=; known=; \
	for run in $(COV_RUNS); do \
		if grep -q PASS $(COV_DATA)/$$run.result 2>/dev/null; then continue; fi; \
		if grep -q "^$$run[[:space:]]" $(KNOWN_ISSUES); then known="$$known $$run"; \
		else failed="$$failed $$run"; fi; \
	done; \
	if [ -n "$$known" ]; then echo "coverage: known issues that failed:$$known"; fi; \
	if [ -n "$$failed" ]; then \
		status=1; echo "coverage: runs that failed or did not run:$$failed"; fi; \
	merged=$$(ls $(COV_DATA)/*.dat 2>/dev/null | wc -l); \
	echo "coverage: merging $$merged of $(words $(COV_RUNS)) runs"; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATA)/*.dat || status=1; \
	python3 dv/coverage/summary.py $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
		--cover-file $(COV_COVER_FILE) --goal $(COV_GOAL) --uncovered $(COV_DIR)/uncovered.txt \
		| tee $(COV_DIR)/summary.txt || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status
