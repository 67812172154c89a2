# simulator
SIM_VERILATE := poppy verilate
SIM_SV := poppy sim
SIM_JOBS ?= $(shell nproc)

# verilated models keep every assertion, build at -O2 and start from random register values
SIM_MODEL_FLAGS := --cc --exe --build -j $(SIM_JOBS) --assert -Wno-fatal \
	--x-assign unique --x-initial unique -CFLAGS -O2
SIM_RANDOM_START = +verilator+rand+reset+2 +verilator+seed+$(1)
SIM_SV_FLAGS := --cache $(BUILD)/sim-cache

# $(call sim_model,MODEL) builds $(BUILD)/MODEL/MODEL from MODEL_TOP, MODEL_SOURCES,
# MODEL_HARNESS, MODEL_CFLAGS, MODEL_LDFLAGS and MODEL_FLAGS. The target is always run,
# because the simulator itself skips a model whose inputs did not change. A model that
# does not build is deleted, so every test that runs it fails.
define sim_model
.PHONY: $(BUILD)/$(1)/$(1)
$(BUILD)/$(1)/$(1):
	@mkdir -p $(BUILD)/$(1)
	@echo "model $(1)"
	@if ! $(SIM_VERILATE) $(SIM_MODEL_FLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TOP) \
		--Mdir $(BUILD)/$(1) -o $(1) $$(addprefix -CFLAGS ,$$($(1)_CFLAGS)) \
		$$(addprefix -LDFLAGS ,$$($(1)_LDFLAGS)) $$($(1)_SOURCES) $$($(1)_HARNESS) \
		> $(BUILD)/$(1)/build.log 2>&1; then \
		rm -f $$@; echo "model $(1) did not build"; tail -n 40 $(BUILD)/$(1)/build.log; fi
endef

# $(call sim_test,TEST,MODEL) runs the model with TEST_ARGS, and TEST_SEED (default 1) seeds
# the random register values
define sim_test
TEST_TARGETS += test-$(1)
.PHONY: test-$(1)
test-$(1): $(BUILD)/$(2)/$(2) | test-start
	@$$(call run_test,$(1),$(BUILD)/$(2)/$(2) $$($(1)_ARGS) $$(call SIM_RANDOM_START,$$(or $$($(1)_SEED),1)))
endef

# $(call sim_sv_test,TEST) compiles and runs TEST_SOURCES with top TEST_TOP, TEST_ARGS and
# TEST_SEED (default 1)
define sim_sv_test
TEST_TARGETS += test-$(1)
.PHONY: test-$(1)
test-$(1): | test-start
	@$$(call run_test,$(1),$(SIM_SV) $(SIM_SV_FLAGS) --top $$($(1)_TOP) --seed $$(or $$($(1)_SEED),1) $$($(1)_SOURCES) $$($(1)_ARGS))
endef

# elaboration check
ELAB_CMD = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
	--blackbox $(CLOCK_GATE_MODULE) -F $(ELAB_LIST)

# Synthesis takes its libraries and unused cells from the layout config, so both see the same
# slow corner with the memory macros last. The clock gate cell is instantiated by hand, so it
# is left usable.
SYNTH_DIR := $(BUILD)/synth
SYNTH_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v
LAYOUT_FLOW = env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(ROOT)/$(LAYOUT_CONFIG) DESIGN_NAME=$(SYNTH_TOP) WORK_HOME=$(ROOT)/$(PNR_DIR)
layout_variable = $$($(LAYOUT_FLOW) print-$(1) | sed -n 's/^$(1): //p')
SYNTH_FLAGS = --top $(SYNTH_TOP) --reset $(SYNTH_RESET) -D $(SYNTH_DEFINE) --same-polarity \
	--threads $(SIM_JOBS) --sdc $(SYNTH_SDC) -F $(SYNTH_LIST)

# synthesize, then fail if the estimate misses the clock
define SYNTH_RECIPE
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) not found" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@set -f; libs=$(call layout_variable,WC_LIB_FILES); \
	dont_use=$(call layout_variable,DONT_USE_CELLS); \
	test -n "$$libs" || { echo "synth: the layout config gives no libraries" >&2; exit 1; }; \
	gatesyn $(SYNTH_FLAGS) $$(printf -- '--lib %s ' $$libs) \
		$$(for cell in $$dont_use; do [ "$$cell" = 'ICG*' ] || printf -- '--dont-use %s ' "$$cell"; done) \
		--stages $(SYNTH_DIR)/stages --stat $(SYNTH_DIR)/cells.txt -o $(SYNTH_NETLIST) \
		2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -q 'FLOW-040.* is met' $(SYNTH_DIR)/synth.log || { echo "synth: the clock is not met" >&2; exit 1; }
endef

# Layout runs the stock flow on the placer and router, from the synthesized netlist. The flow
# is given that netlist and the constraints as its synthesis results, so it starts at the
# floorplan.
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(LAYOUT_NAME)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(LAYOUT_NAME)/base

define PNR_RECIPE
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_RESULTS)
	@cp $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(LAYOUT_FLOW) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$$(nproc) \
		SYNTH_NETLIST_FILES=$(ROOT)/$(SYNTH_NETLIST) \
		-o $(ROOT)/$(PNR_RESULTS)/1_2_yosys.v -o $(ROOT)/$(PNR_RESULTS)/1_2_yosys.sdc finish
	@python3 -c 'import json, sys; \
		route = json.load(open("$(PNR_LOGS)/5_2_route.json")); \
		final = json.load(open("$(PNR_LOGS)/6_report.json")); \
		checks = {"router drc errors": route["detailedroute__route__drc_errors"] == 0, \
			"setup slack": final["finish__timing__setup__ws"] >= 0, \
			"hold slack": final["finish__timing__hold__ws"] >= 0, \
			"setup violations": final["finish__timing__drv__setup_violation_count"] == 0, \
			"hold violations": final["finish__timing__drv__hold_violation_count"] == 0}; \
		[print("pnr:", name, "ok" if good else "FAILED") for name, good in checks.items()]; \
		sys.exit(0 if all(checks.values()) else 1)'
	$(call EQ_RECIPE,$(PNR_RESULTS)/6_final.v)
endef

# Equivalence of a netlist with the RTL, register by register. The checker refuses inputs in
# its working folder, so they are copied one folder below it.
EQ_DIR := $(BUILD)/eq
define EQ_RECIPE
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@cp $(1) $(EQ_DIR)/in/netlist.v
	@cp -r $(SYNTH_DIR)/stages $(EQ_DIR)/in/stages
	@set -f; libs=$(call layout_variable,WC_LIB_FILES); \
	gatesyn ref --top $(SYNTH_TOP) -D $(SYNTH_DEFINE) -F $(SYNTH_LIST) $$(printf -- '--lib %s ' $$libs) \
		-o $(EQ_DIR)/in/reference.v --findings $(EQ_DIR)/reference.found; \
	{ echo "input_paths:"; \
	echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
	echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	echo "liberty_files: [$$(printf "'%s', " $$libs | sed 's/, $$//')]"; \
	echo "mode: strict"; \
	echo "registers: paired"; \
	echo "polarity: either"; \
	echo "controls: plain"; \
	echo "golden_x: free"; \
	echo "coarse_cells: true"; \
	echo "clock: ['clk']"; \
	echo "hints: ['in/stages']"; \
	echo "budget_wall_s: 3600"; } > $(EQ_DIR)/job.yaml
	cd $$(realpath $(EQ_DIR)) && eqcheck --config job.yaml
endef
