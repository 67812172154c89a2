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

# reduced cost units, as laid out, with each pass sent once a lane group
fme_lanes3_n8_ARGS := +jobs=60 +seed=5 +reset_after=30
fme_lanes1_n64_ARGS := +jobs=24 +seed=6 +reset_after=12

# $(call fme_model,NAME,N,LANES) builds build/fme/NAME/fme and adds the test fme_NAME
define fme_model
.PHONY: $(BUILD)/fme/$(1)/fme
$(BUILD)/fme/$(1)/fme:
	@mkdir -p $(BUILD)/fme/$(1)
	@echo "model fme at N = $(2)$(if $(filter-out 7,$(3)), with $(3) lanes)"
	@if ! $(SIM_VERILATE) $(SIM_MODEL_FLAGS) -GN=$(2) -GLANES=$(3) --top-module tb_fme \
		--Mdir $(BUILD)/fme/$(1) -o fme \
		$(addprefix -CFLAGS ,$(fme_CFLAGS) -DFME_N=$(2) -DFME_LANES=$(3)) \
		$(fme_SOURCES) $(fme_HARNESS) > $(BUILD)/fme/$(1)/build.log 2>&1; then \
		rm -f $$@; echo "model fme at N = $(2) did not build"; \
		tail -n 40 $(BUILD)/fme/$(1)/build.log; fi

TEST_TARGETS += test-fme_$(1)
.PHONY: test-fme_$(1)
test-fme_$(1): $(BUILD)/fme/$(1)/fme | test-start
	@$$(call run_test,fme_$(1),$(BUILD)/fme/$(1)/fme $$(fme_$(1)_ARGS) \
		$$(call SIM_RANDOM_START,1))
endef

$(foreach size,8 16 32 64,$(eval $(call fme_model,n$(size),$(size),7)))
$(eval $(call fme_model,lanes3_n8,8,3))
$(eval $(call fme_model,lanes1_n64,64,1))
