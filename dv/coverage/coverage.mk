# line, branch and functional coverage, measured by Verilator because the simulator counts none

VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_COVER_FILE := dv/sva/alt_me_cover.sv
COV_CABAC_PLAN := dv/coverage/cabac_cover_points.txt
COV_GOAL := 90
COV_JOBS ?= $(SIM_JOBS)

# Every model keeps its assertions and random start values. The C++ harnesses save their
# coverage from a final block bound into their top.
COV_FLAGS := --assert -Wno-fatal --x-assign unique --x-initial unique --coverage-line \
	--coverage-user
COV_WRITER := dv/coverage/coverage_write.sv $(ROOT)/dv/coverage/coverage_write.cpp

# Modules are not inlined, so the engines and banks of one size share their code, which halves
# the code to compile. The build takes far longer than the runs, so the run-time code is built
# at -O1 and the constructors, which register the coverage points, without optimization. Long
# functions are split.
COV_TOP_FLAGS := --cc --exe --build -j $(COV_JOBS) $(COV_FLAGS) -fno-inline \
	--output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

# Unit testbenches run for seconds, so they are built without optimization. They build and run
# at a lower priority, to leave the processors to the top level, which takes longest.
COV_UNIT_FLAGS := -j 2 $(COV_FLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O1"
COV_UNIT_NICE := nice -n 10
COV_TOP_MODELS := top cabac_top

# tests, as the test fragments declare them
COV_ALL_TESTS := $(patsubst test-%,%,$(TEST_TARGETS))
COV_TOP_TESTS := $(TOP_TESTS)
COV_FETCH_TESTS := $(filter fetch_%,$(COV_ALL_TESTS))
COV_FME_SIZES := $(patsubst fme_n%,%,$(filter fme_n%,$(COV_ALL_TESTS)))
COV_SV_TESTS := $(foreach test,$(COV_ALL_TESTS),$(if $($(test)_TOP),$(test)))
COV_CABAC_TESTS := $(CABAC_TESTS)
COV_CABAC_SV_TESTS := $(filter cabac_%,$(COV_SV_TESTS))
COV_CABAC_ALL_RUNS := $(COV_CABAC_TESTS) $(COV_CABAC_SV_TESTS)
COV_ALL_RUNS := $(COV_TOP_TESTS) $(COV_FETCH_TESTS) $(addprefix fme_n,$(COV_FME_SIZES)) \
	$(filter-out $(COV_CABAC_SV_TESTS),$(COV_SV_TESTS)) $(COV_CABAC_ALL_RUNS)

# The runs of make coverage reach every line, branch, cover point and bin that make
# coverage-all reaches with every test. They were chosen from the data of each run of make
# coverage-all, taking first the run that adds the most points a second of run time, and the
# cover tests and the directed tests of c_push_with_pop and c_tie_64 are always run.
COV_RUNS := top_caps top_partial_w200 top_partial_w216 top_queue_full top_r4_edge_walk \
	top_random_modes top_reset_traffic top_shadow top_sizes_walk10_a top_sizes_walk8_b \
	top_tiny_picture ctu_ctrl_one_engine partition_16 $(COVER_TESTS) top_push_pop top_tie_64

# The coder's runs were chosen in the same way from its top-level tests and the unit tests of
# the arithmetic coder, the residual binarizer and the merge stage, before the unit tests of the
# estimator, the syntax unit and the context unit ran in Verilator, and those are all run. The
# arithmetic coder's unit run is the only one that reaches the empty default of the low stage,
# from its power-up state. The two clear tests, the estimator's corner requests and the record
# kinds test are always run, because they alone reach the register unit's two cover points, the
# 32x32 chroma estimate, the estimator's syntax field checks and the syntax unit's checks of
# record kinds in every phase.
COV_CABAC_RUNS := cabac_est_errors cabac_bac_reset cabac_regs cabac_dependent cabac_reset \
	cabac_errors cabac_wpp_narrow cabac_pcm cabac_c3_parity_last cabac_est_snapshot \
	cabac_random_p cabac_max_levels cabac_counter_clear cabac_error_clear cabac_est_corners \
	cabac_record_kinds $(CABAC_ESTIMATE_TESTS) $(CABAC_SYNTAX_TESTS) $(CABAC_CONTEXT_TESTS)

# Each block is held to the goal on its own files. The shared common units count with the
# motion estimation block, whose runs reach them all.
COV_ME_OPTIONS := --rtl-skip 'rtl/alt_cabac_*' --cover-file $(COV_COVER_FILE) \
	--bin-file $(COV_COVER_FILE)
COV_CABAC_OPTIONS := --rtl 'rtl/alt_cabac_*' --cover-file 'dv/cabac/sva/*' \
	--cover-plan $(COV_CABAC_PLAN)

COV_EMPTY :=
COV_SPACE := $(COV_EMPTY) $(COV_EMPTY)

# $(call cov_build,NAME,VERILATOR ARGUMENTS) builds $(COV_DIR)/NAME/sim. Verilator skips a
# model whose sources did not change. A model that does not build is deleted.
define cov_build
.PHONY: $(COV_DIR)/$(1)/sim
$(COV_DIR)/$(1)/sim:
	@mkdir -p $(COV_DIR)/$(1)
	@echo "coverage model $(1)"
	@start=$$$$(date +%s); \
	if ! $(if $(filter-out $(COV_TOP_MODELS),$(1)),$(COV_UNIT_NICE)) $(VERILATOR) $(2) --Mdir $(COV_DIR)/$(1) \
		-o sim > $(COV_DIR)/$(1)/build.log 2>&1; then \
		rm -f $$@; echo "coverage model $(1) did not build"; tail -n 20 $(COV_DIR)/$(1)/build.log; \
	else echo "coverage model $(1) took $$$$(( $$$$(date +%s) - start )) s"; fi
endef

# $(call cov_run,TEST,MODEL,ARGUMENTS) runs a model into $(COV_DATA)/TEST.dat and records
# PASS or FAIL in $(COV_DATA)/TEST.result
define cov_run
$(COV_DATA)/$(1).result: $(COV_DIR)/$(2)/sim $(if $(filter top,$(2)),| $(TOP_CLIPS))
	@mkdir -p $(COV_DATA) $(COV_DIR)/logs
	@rm -f $(COV_DATA)/$(1).dat
	@TIMEFORMAT='%1R s, %1U s user'; \
	if { time TEST_DIR=$(COV_DIR)/logs $(if $(filter-out $(COV_TOP_MODELS),$(2)),$(COV_UNIT_NICE)) \
		timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) $(COV_DIR)/$(2)/sim \
		$(3) +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_DIR)/logs/$(1).log 2>&1; } \
		2> $(COV_DATA)/$(1).time && test -s $(COV_DATA)/$(1).dat; \
	then echo "PASS $$$$(cat $(COV_DATA)/$(1).time)" > $$@; \
	else echo "FAIL $$$$(cat $(COV_DATA)/$(1).time)" > $$@; echo "coverage run $(1) failed"; fi
endef

# top level
$(eval $(call cov_build,top,$(COV_TOP_FLAGS) --top-module $(top_TOP) \
	$(addprefix -CFLAGS ,$(top_CFLAGS)) +define+ALT_COVERAGE_TOP=$(top_TOP) \
	$(top_SOURCES) $(COV_WRITER) $(top_HARNESS)))
$(foreach test,$(COV_TOP_TESTS),$(eval $(call cov_run,$(test),top,$$($(test)_ARGS) \
	$$(call SIM_RANDOM_START,$$(or $$($(test)_SEED),1)))))

# coder top level
$(eval $(call cov_build,cabac_top,$(COV_TOP_FLAGS) --top-module $(cabac_top_TOP) \
	$(addprefix -CFLAGS ,$(cabac_top_CFLAGS)) +define+ALT_COVERAGE_TOP=$(cabac_top_TOP) \
	$(cabac_top_SOURCES) $(COV_WRITER) $(cabac_top_HARNESS)))
$(foreach test,$(COV_CABAC_TESTS),$(eval $(call cov_run,$(test),cabac_top,$$($(test)_ARGS) \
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

# SystemVerilog testbenches, whose -G arguments are build options. Tests that differ only in
# their seed share one model.
cov_sv_model = sv_$(subst $(COV_SPACE),_,$(subst =,-,$(subst ',,$(subst ",,$(strip $($(1)_TOP) \
	$(patsubst -G%,%,$(filter -G%,$(subst -G ,-G,$($(1)_ARGS)))))))))
$(foreach test,$(COV_SV_TESTS),$(eval COV_MODEL_TEST_$(call cov_sv_model,$(test)) ?= $(test)))
$(foreach model,$(sort $(foreach test,$(COV_SV_TESTS),$(call cov_sv_model,$(test)))), \
	$(eval $(call cov_build,$(model),--binary --timing $(COV_UNIT_FLAGS) \
	--top-module $$($$(COV_MODEL_TEST_$(model))_TOP) \
	$$(filter -G%,$$(subst -G ,-G,$$($$(COV_MODEL_TEST_$(model))_ARGS))) \
	$$($$(COV_MODEL_TEST_$(model))_SOURCES))))
$(foreach test,$(COV_SV_TESTS),$(eval $(call cov_run,$(test),$(call cov_sv_model,$(test)), \
	$$(filter-out -G%,$$(subst -G ,-G,$$($(test)_ARGS))) \
	$$(call SIM_RANDOM_START,$$(or $$($(test)_SEED),1)))))

# $(call cov_block,BLOCK,PREFIX,RUNS,OPTIONS) merges the data of the runs of one block into
# $(COV_DIR)/PREFIXmerged.dat and writes its summary and uncovered points beside it
define cov_block
	if [ -n "$(strip $(3))" ]; then \
		data=$$(for run in $(3); do test ! -s $(COV_DATA)/$$run.dat || echo $(COV_DATA)/$$run.dat; done); \
		echo "coverage: $(1), $$(echo $$data | wc -w) of $(words $(3)) runs"; \
		if [ -z "$$data" ] || ! $(VERILATOR_COVERAGE) --write $(COV_DIR)/$(2)merged.dat $$data; \
		then status=1; fi; \
		python3 dv/coverage/summary.py $(COV_DIR)/$(2)merged.dat --exclusions $(COV_EXCLUSIONS) \
			--goal $(COV_GOAL) --uncovered $(COV_DIR)/$(2)uncovered.txt $(4) \
			> $(COV_DIR)/$(2)summary.txt || status=1; \
		grep '^  MISS ' $(COV_DIR)/$(2)summary.txt || true; \
		sed -n '/^figures$$/,$$p' $(COV_DIR)/$(2)summary.txt; \
		grep -q '^  branches ' $(COV_DIR)/$(2)summary.txt || \
			{ echo "coverage: the summary of the $(1) has no figures" >&2; status=1; }; \
	fi
endef

# $(call cov_report,RUNS) runs RUNS, the top levels first because they take longest, then
# writes the summary of each block. A run that fails gives no coverage if it stops before its
# end, and fails the target unless the known issues list it.
define cov_report
	@test -f $(COV_EXCLUSIONS) || { echo "coverage: $(COV_EXCLUSIONS) not found" >&2; exit 1; }
	@unknown=$$(for run in $(1); do case " $(COV_ALL_RUNS) " in *" $$run "*) ;; \
		*) printf ' %s' $$run;; esac; done); \
	if [ -n "$$unknown" ]; then echo "coverage: runs that are no test:$$unknown" >&2; exit 1; fi
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -j $(COV_JOBS) \
		$(if $(filter $(COV_TOP_TESTS),$(1)),$(COV_DIR)/top/sim) \
		$(if $(filter $(COV_CABAC_TESTS),$(1)),$(COV_DIR)/cabac_top/sim) \
		$(patsubst %,$(COV_DATA)/%.result,$(1)) || status=1; \
	failed=; known=; \
	for run in $(1); do \
		if grep -q PASS $(COV_DATA)/$$run.result 2>/dev/null; then continue; fi; \
		if grep -q "^$$run[[:space:]]" $(KNOWN_ISSUES); then known="$$known $$run"; \
		else failed="$$failed $$run"; fi; \
	done; \
	if [ -n "$$known" ]; then echo "coverage: known issues that failed:$$known"; fi; \
	if [ -n "$$failed" ]; then \
		status=1; echo "coverage: runs that failed or did not run:$$failed"; fi; \
	$(call cov_block,motion estimation block,,$(filter-out $(COV_CABAC_ALL_RUNS),$(1)),$(COV_ME_OPTIONS)); \
	$(call cov_block,coder,cabac_,$(filter $(COV_CABAC_ALL_RUNS),$(1)),$(COV_CABAC_OPTIONS) \
		--cover-log $(patsubst %,$(COV_DIR)/logs/%.log,$(filter $(COV_CABAC_TESTS),$(1)))); \
	echo "coverage: $$(( $$(date +%s) - start )) s, summaries in $(COV_DIR)"; \
	exit $$status
endef

.PHONY: coverage coverage-all coverage-cabac
coverage: | $(TOP_CLIPS)
	$(call cov_report,$(COV_RUNS) $(COV_CABAC_RUNS))

# the coder's share alone, for work on that block
coverage-cabac:
	$(call cov_report,$(COV_CABAC_RUNS))

# every test, outside CI, to choose the runs of make coverage
coverage-all: | $(TOP_CLIPS)
	$(call cov_report,$(COV_ALL_RUNS))
