# coder top-level testbench and tests

cabac_top_TOP := alt_cabac_top
cabac_top_SOURCES := -F rtl/alt_cabac.f $(sort $(wildcard dv/cabac/sva/*.sv)) \
	dv/sva/alt_common_binds.sv dv/sva/alt_fifo_sva.sv dv/sva/alt_ram_1r1w_sva.sv \
	dv/sva/alt_reset_armed.sv
cabac_top_HARNESS := $(abspath $(wildcard dv/cabac/tb/*.cpp)) $(CABAC_MODEL_SOURCES)
cabac_top_CFLAGS := -I$(ROOT)/dv/cabac/tb -I$(ROOT)/dv/cabac/model
$(eval $(call sim_model,cabac_top))

CABAC_TRAFFIC := --rec-idle 30 --out-ready 60 --out-stall 2 --rep-ready 50 --rep-stall 2

# registers, control and reset
cabac_regs_ARGS := --test regs
cabac_control_ARGS := --test control $(CABAC_TRAFFIC)
cabac_reset_ARGS := --test reset $(CABAC_TRAFFIC)
cabac_reset_SEED := 3

# first end-to-end check, then random syntax
cabac_first_intra_ARGS := --test first_intra --rec-idle 0 --out-ready 100 --out-stall 0 \
	--rep-ready 100 --rep-stall 0
cabac_random_i_ARGS := --test random --slice-type 2 --slices 4 $(CABAC_TRAFFIC)
cabac_random_p_ARGS := --test random --slice-type 1 --slices 4 $(CABAC_TRAFFIC)
cabac_random_b_ARGS := --test random --slice-type 0 --slices 4 $(CABAC_TRAFFIC)
cabac_random_ctb16_ARGS := --test random --ctb 4 --slices 5 --requests 20 $(CABAC_TRAFFIC)
cabac_random_ctb32_ARGS := --test random --ctb 5 --slices 4 --requests 20 $(CABAC_TRAFFIC)
cabac_random_ctb64_ARGS := --test random --ctb 6 --slices 3 --requests 20 $(CABAC_TRAFFIC)
cabac_random_ctb64_SEED := 7

# corner cases
cabac_all_skip_ARGS := --test all_skip $(CABAC_TRAFFIC)
cabac_max_levels_ARGS := --test max_levels $(CABAC_TRAFFIC)
cabac_pcm_ARGS := --test pcm $(CABAC_TRAFFIC)
cabac_wpp_narrow_ARGS := --test wpp_narrow $(CABAC_TRAFFIC)
cabac_tiles_ARGS := --test tiles $(CABAC_TRAFFIC)
cabac_dependent_ARGS := --test dependent $(CABAC_TRAFFIC)
cabac_mid_row_ARGS := --test mid_row $(CABAC_TRAFFIC)
cabac_qp_extremes_ARGS := --test qp_extremes $(CABAC_TRAFFIC)
cabac_min_cu_ARGS := --test min_cu $(CABAC_TRAFFIC)
cabac_deep_inter_ARGS := --test deep_inter $(CABAC_TRAFFIC)

# review cases
cabac_c1_last_leaf_ARGS := --test last_leaf --rec-idle 10 --idle-limit 50000
cabac_errors_ARGS := --test errors $(CABAC_TRAFFIC)
cabac_record_kinds_ARGS := --test record_kinds --slices 6 $(CABAC_TRAFFIC)
cabac_c3_parity_last_ARGS := --test parity_last
cabac_c4_abort_ARGS := --test abort --slices 8 $(CABAC_TRAFFIC)

# limits and timing that the interface states
cabac_wide_picture_ARGS := --test wide_picture --rec-idle 10 --out-ready 80 --out-stall 0 \
	--rep-ready 80 --rep-stall 0
cabac_error_ctu_address_ARGS := --test error_ctu_address $(CABAC_TRAFFIC)
cabac_abort_capture_ARGS := --test abort_capture

# clears that meet the events they clear
cabac_counter_clear_ARGS := --test counter_clear --slices 4 $(CABAC_TRAFFIC)
cabac_error_clear_ARGS := --test error_clear --slices 8 $(CABAC_TRAFFIC)

# estimator
cabac_est_random_ARGS := --test estimate_random --requests 150 --est-idle 20 --res-ready 60
cabac_est_snapshot_ARGS := --test estimate_snapshot $(CABAC_TRAFFIC) --est-idle 10
cabac_est_errors_ARGS := --test estimate_errors --res-ready 50
cabac_est_throughput_ARGS := --test estimate_throughput --target 1.0
cabac_est_corners_ARGS := --test estimate_corners --est-idle 10 --res-ready 60

# record files, with expected substreams
cabac_file_intra_ARGS := --test file --records dv/tests/cases/cabac_intra.rec $(CABAC_TRAFFIC)
cabac_case_p_greater1_ARGS := --test file --records dv/tests/cases/cabac_p_greater1.rec
cabac_case_min_cu_2nx2n_ARGS := --test file --records dv/tests/cases/cabac_min_cu_2nx2n.rec
cabac_case_min_cu_nxn_ARGS := --test file --records dv/tests/cases/cabac_min_cu_nxn.rec
cabac_case_wpp_dependent_ARGS := --test file --records dv/tests/cases/cabac_wpp_dependent.rec \
	--idle-limit 20000

# coding throughput on high-rate streams
cabac_throughput_ARGS := --test throughput --target 1.5 --out-stall 0 --rep-stall 0

CABAC_TESTS := cabac_regs cabac_control cabac_reset cabac_first_intra cabac_random_i \
	cabac_random_p cabac_random_b cabac_random_ctb16 cabac_random_ctb32 cabac_random_ctb64 \
	cabac_all_skip cabac_max_levels cabac_pcm cabac_wpp_narrow cabac_tiles cabac_dependent \
	cabac_mid_row cabac_qp_extremes cabac_min_cu cabac_deep_inter cabac_c1_last_leaf \
	cabac_errors cabac_c3_parity_last cabac_c4_abort cabac_est_random cabac_est_snapshot cabac_est_errors \
	cabac_est_throughput cabac_est_corners cabac_counter_clear cabac_error_clear \
	cabac_record_kinds cabac_file_intra cabac_case_p_greater1 cabac_case_min_cu_2nx2n \
	cabac_case_min_cu_nxn cabac_case_wpp_dependent cabac_throughput cabac_wide_picture \
	cabac_error_ctu_address cabac_abort_capture

$(foreach test,$(CABAC_TESTS),$(eval $(test)_ARGS += --name $(test) \
	--seed $$(or $$($(test)_SEED),1)))
$(foreach test,$(CABAC_TESTS),$(eval $(call sim_test,$(test),cabac_top)))

# Reference encoder streams, from the record files that the stream tests leave. The parser
# then decodes the design's bytes back and compares them with the records.
define cabac_top_stream
TEST_TARGETS += test-cabac_top_stream_$(1)
.PHONY: test-cabac_top_stream_$(1)
test-cabac_top_stream_$(1): $(BUILD)/cabac_top/cabac_top test-cabac_stream_$(1) | test-start
	@$$(call run_test,cabac_top_stream_$(1),sh -c '$(BUILD)/cabac_top/cabac_top --test file \
		--name cabac_top_stream_$(1) --records $(call cabac_stream_records,$(1)) $(CABAC_TRAFFIC) \
		--output $(BUILD)/tests/cabac_top_stream_$(1)/output.txt $(call SIM_RANDOM_START,1) && \
		$(CABAC_DECODE_BACK) $(call cabac_stream_records,$(1)) \
		$(BUILD)/tests/cabac_top_stream_$(1)/output.txt')
endef
$(foreach stream,$(CABAC_CI_STREAMS),$(eval $(call cabac_top_stream,$(stream))))

# Coding throughput on the reference encoder streams at QP 22 and below, one test a stream.
# x265_pb10_amp_tskip is left out, because its rate control (crf 24) gives slice QPs of 29 and 32.
CABAC_TARGET_STREAMS := x265_i_wpp_qp22 x265_slices_wpp_qp18 x265_noise_lossless hm_pcm_patch \
	hm_b_cabac_init

define cabac_target_throughput
TEST_TARGETS += test-cabac_target_throughput_$(1)
.PHONY: test-cabac_target_throughput_$(1)
test-cabac_target_throughput_$(1): $(BUILD)/cabac_top/cabac_top test-cabac_stream_$(1) | test-start
	@$$(call run_test,cabac_target_throughput_$(1),$(BUILD)/cabac_top/cabac_top \
		--test stream_throughput --name cabac_target_throughput_$(1) --target 1.5 \
		--records $(call cabac_stream_records,$(1)) $(call SIM_RANDOM_START,1))
endef
$(foreach stream,$(CABAC_TARGET_STREAMS),$(eval $(call cabac_target_throughput,$(stream))))

# The same on the streams of the long set whose encoder settings give QP 22 and below, with
# CI's, outside CI. One line a stream, with its figures.
CABAC_TARGET_LONG_STREAMS := x265_i_ctu16_qp12 x265_grain10_qp8 x265_lossless10 x265_plain \
	x265_b_tools hm_tiles_uniform hm_pcm32_main10 hm_qp_minus12 hm_b_two_refs
CABAC_TARGET_LONG_RESULTS := $(BUILD)/results-cabac-target-long.txt

.PHONY: test-cabac-target-throughput-long
test-cabac-target-throughput-long: $(BUILD)/cabac_top/cabac_top $(CABAC_PARSER) $(CABAC_CLIPS)
	@rm -f $(CABAC_TARGET_LONG_RESULTS); mkdir -p $(CABAC_STREAM_DIR)
	@for stream in $(CABAC_TARGET_STREAMS) $(CABAC_TARGET_LONG_STREAMS); do \
		dir=$(BUILD)/tests/cabac_target_throughput_$$stream; mkdir -p $$dir; \
		if $(call cabac_stream_command,$$stream) > $$dir/parse.log 2>&1 && \
			$(BUILD)/cabac_top/cabac_top --test stream_throughput \
			--name cabac_target_throughput_$$stream --target 1.5 \
			--records $(CABAC_STREAM_DIR)/$$stream.records $(call SIM_RANDOM_START,1) \
			> $$dir/log 2>&1; \
		then result=PASS; else result=FAIL; fi; \
		figures=$$(grep -h -m1 'bins per cycle (' $$dir/log || echo "cabac_target_throughput_$$stream"); \
		echo "$$result $$figures" | tee -a $(CABAC_TARGET_LONG_RESULTS); \
		if [ $$result = FAIL ]; then tail -n 5 $$dir/log | sed 's/^/    /'; fi; \
	done; \
	passed=$$(grep -c '^PASS ' $(CABAC_TARGET_LONG_RESULTS) || true); \
	failed=$$(grep -c '^FAIL ' $(CABAC_TARGET_LONG_RESULTS) || true); \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Every stream of the list, CI's and the long set, through the design, outside CI. Each stream
# is parsed into records first, then run and decoded back as in CI.
CABAC_TOP_LONG_RESULTS := $(BUILD)/results-cabac-top-long.txt

.PHONY: test-cabac-top-streams-long
test-cabac-top-streams-long: $(BUILD)/cabac_top/cabac_top $(CABAC_PARSER) $(CABAC_CLIPS)
	@rm -f $(CABAC_TOP_LONG_RESULTS); mkdir -p $(CABAC_STREAM_DIR)
	@for stream in $(CABAC_CI_STREAMS) $(CABAC_LONG_STREAMS); do \
		dir=$(BUILD)/tests/cabac_top_stream_$$stream; mkdir -p $$dir; \
		if $(call cabac_stream_command,$$stream) > $$dir/parse.log 2>&1 && \
			$(BUILD)/cabac_top/cabac_top --test file --name cabac_top_stream_$$stream \
			--records $(CABAC_STREAM_DIR)/$$stream.records $(CABAC_TRAFFIC) \
			--output $$dir/output.txt $(call SIM_RANDOM_START,1) > $$dir/log 2>&1 && \
			$(CABAC_DECODE_BACK) $(CABAC_STREAM_DIR)/$$stream.records $$dir/output.txt \
			>> $$dir/log 2>&1; \
		then result=PASS; else result=FAIL; fi; \
		echo "$$result cabac_top_stream_$$stream" | tee -a $(CABAC_TOP_LONG_RESULTS); \
		if [ $$result = FAIL ]; then tail -n 5 $$dir/log | sed 's/^/    /'; fi; \
	done; \
	passed=$$(grep -c '^PASS ' $(CABAC_TOP_LONG_RESULTS) || true); \
	failed=$$(grep -c '^FAIL ' $(CABAC_TOP_LONG_RESULTS) || true); \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
