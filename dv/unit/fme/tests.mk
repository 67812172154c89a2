# fractional refinement, the interpolator and the cost unit together, one model a pu size
fme_SOURCES := rtl/alt_me_pkg.sv rtl/alt_me_fme_pkg.sv rtl/common/alt_ram_pkg.sv \
	rtl/common/alt_ram_1r1w.sv \
	rtl/alt_me_interp_horz.sv rtl/alt_me_interp_column.sv rtl/alt_me_interp_vert.sv \
	rtl/alt_me_interp.sv rtl/alt_me_fme_tree.sv rtl/alt_me_fme_lane.sv rtl/alt_me_fme_rate.sv \
	rtl/alt_me_fme_select.sv rtl/alt_me_fme_cost.sv dv/sva/alt_me_fme_sva.sv \
	dv/sva/alt_common_binds.sv dv/sva/alt_ram_1r1w_sva.sv dv/sva/alt_reset_armed.sv \
	dv/unit/fme/tb_fme.sv
fme_REFERENCE_MODEL := $(wildcard dv/model/alt_me_model.cpp)
fme_HARNESS := dv/unit/fme/fme_harness.cpp dv/unit/fme/fme_reference.cpp $(fme_REFERENCE_MODEL)
fme_CFLAGS := -I$(ROOT)/dv/unit/fme -I$(ROOT)/dv/model \
	$(if $(fme_REFERENCE_MODEL),-DFME_WITH_MODEL)

# random pus at 8 and 10 bits in both metrics and modes, with a reset in mid-traffic
fme_n16_ARGS := +jobs=240 +seed=1 +reset_after=120
fme_n8_ARGS := +jobs=200 +seed=2 +reset_after=100
fme_n32_ARGS := +jobs=60 +seed=3 +reset_after=30
fme_n64_ARGS := +jobs=30 +seed=4 +reset_after=15

# $(call fme_size,N) builds build/fme/nN/fme and adds the test fme_nN
define fme_size
.PHONY: $(BUILD)/fme/n$(1)/fme
$(BUILD)/fme/n$(1)/fme:
	@mkdir -p $(BUILD)/fme/n$(1)
	@echo "model fme at N = $(1)"
	@if ! $(SIM_VERILATE) $(SIM_MODEL_FLAGS) -GN=$(1) --top-module tb_fme \
		--Mdir $(BUILD)/fme/n$(1) -o fme $(addprefix -CFLAGS ,$(fme_CFLAGS) -DFME_N=$(1)) \
		$(fme_SOURCES) $(fme_HARNESS) > $(BUILD)/fme/n$(1)/build.log 2>&1; then \
		rm -f $$@; echo "model fme at N = $(1) did not build"; \
		tail -n 40 $(BUILD)/fme/n$(1)/build.log; fi

TEST_TARGETS += test-fme_n$(1)
.PHONY: test-fme_n$(1)
test-fme_n$(1): $(BUILD)/fme/n$(1)/fme | test-start
	@$$(call run_test,fme_n$(1),$(BUILD)/fme/n$(1)/fme $$(fme_n$(1)_ARGS) \
		$$(call SIM_RANDOM_START,1))
endef

$(foreach size,8 16 32 64,$(eval $(call fme_size,$(size))))
