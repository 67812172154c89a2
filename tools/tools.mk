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

# Synthesis runs once for each unit of syn/units.txt (unit, top module, parameters, black
# boxes, and the file list and constraints where a row gives its own), or for those named in
# SYNTH_UNITS, from one config.
# Libraries, unused cells and the memory limit come from the layout config, so synthesis sees
# the same slow corner with the memory macros last. The clock gate cell is instantiated by hand,
# so it is left usable.
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_HIERARCHY ?= 0
SYNTH_UNIT_TABLE := syn/units.txt
comma := ,
SYNTH_UNIT_ROWS := $(shell sed 's/\#.*//' $(SYNTH_UNIT_TABLE) | \
	awk 'NF { $$1 = $$1; gsub(/ /, ","); print }')
synth_unit_row = $(subst $(comma), ,$(filter $(1)$(comma)%,$(SYNTH_UNIT_ROWS)))
synth_unit_parameters = $(foreach word,$(wordlist 3,99,$(call synth_unit_row,$(1))),$\
	$(if $(findstring =,$(word)),$(word)))
synth_unit_boxes = $(patsubst blackbox:%,%,$(filter blackbox:%,$(call synth_unit_row,$(1))))
synth_unit_marker = $(patsubst $(2):%,%,$(filter $(2):%,$(call synth_unit_row,$(1))))
synth_unit_list = $(or $(call synth_unit_marker,$(1),list),$(SYNTH_LIST))
synth_unit_sdc = $(or $(call synth_unit_marker,$(1),sdc),$(SYNTH_SDC))
synth_unit_name = $(firstword $(subst $(comma), ,$(1)))
SYNTH_ALL_UNITS := $(foreach row,$(SYNTH_UNIT_ROWS),$(call synth_unit_name,$(row)))
SYNTH_UNITS ?= $(foreach row,$(SYNTH_UNIT_ROWS),$\
	$(if $(findstring $(comma)part:,$(row)),,$(call synth_unit_name,$(row))))
LAYOUT_FLOW = env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(ROOT)/$(LAYOUT_CONFIG) DESIGN_NAME=$(SYNTH_TOP) WORK_HOME=$(ROOT)/$(PNR_DIR)
layout_variable = $$($(LAYOUT_FLOW) print-$(1) | sed -n 's/^$(1): //p')

.PHONY: synth-settings
synth-settings:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(SYNTH_LIST) || { echo "synth: $(SYNTH_LIST) not found" >&2; exit 1; }
	@test -n "$(SYNTH_UNITS)" || { echo "synth: no unit in $(SYNTH_UNIT_TABLE)" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@set -f; libs=$(call layout_variable,WC_LIB_FILES); \
	dont_use=$(call layout_variable,DONT_USE_CELLS); \
	memory_bits=$(call layout_variable,SYNTH_MEMORY_MAX_BITS); \
	test -n "$$libs" || { echo "synth: the layout config gives no libraries" >&2; exit 1; }; \
	test -n "$$memory_bits" || { echo "synth: the layout config gives no memory limit" >&2; exit 1; }; \
	{ echo "libs=$$libs"; \
	echo "dont_use=$$(for cell in $$dont_use; do [ "$$cell" = 'ICG*' ] || printf '%s ' "$$cell"; done)"; \
	echo "memory_bits=$$memory_bits"; } > $(SYNTH_DIR)/settings.txt

# $(call synth_unit,UNIT) synthesizes one unit into $(SYNTH_DIR)/UNIT and keeps the layout
# estimate's verdict and the speed-first estimate beside the reports
define synth_unit
.PHONY: synth-$(1)
synth-$(1): synth-settings
	@test -n "$(word 2,$(call synth_unit_row,$(1)))" || \
		{ echo "synth: unit $(1) is not in $(SYNTH_UNIT_TABLE)" >&2; exit 1; }
	@test -f $(call synth_unit_list,$(1)) || \
		{ echo "synth: $(call synth_unit_list,$(1)) not found" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR)/$(1) && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth $(1)"
	@mapfile -t settings < $(SYNTH_DIR)/settings.txt; \
	if ! gatesyn tools/synth.tcl top=$(word 2,$(call synth_unit_row,$(1))) \
		"parameters=$(call synth_unit_parameters,$(1))" "blackboxes=$(call synth_unit_boxes,$(1))" \
		list=$(call synth_unit_list,$(1)) \
		define=$(SYNTH_DEFINE) sdc=$(call synth_unit_sdc,$(1)) reset=$(SYNTH_RESET) out=$(SYNTH_DIR)/$(1) \
		threads=$(SIM_JOBS) hierarchy=$(SYNTH_HIERARCHY) "$$$${settings[@]}" > $(SYNTH_DIR)/$(1)/synth.log 2>&1; then \
		grep -v '^Warning' $(SYNTH_DIR)/$(1)/synth.log | tail -n 20 >&2; \
		echo "synth: $(1) did not synthesize" >&2; exit 1; fi
	@log=$(SYNTH_DIR)/$(1)/synth.log; \
	grep -h '\[FLOW-04[012]\]' $$$$log > $(SYNTH_DIR)/$(1)/clock.txt || true; \
	speed=$$$$(sed -n 's/.*\[FLOW-041\].* a build for speed would have some \([0-9]*\) ps .*/\1/p' \
		$$$$log); \
	echo "speed first slack $$$${speed:-none}" > $(SYNTH_DIR)/$(1)/speed.rpt
endef
$(foreach unit,$(SYNTH_ALL_UNITS),$(eval $(call synth_unit,$(unit))))

synth: $(addprefix synth-,$(SYNTH_UNITS))

# the summary fails on negative slack, and each unit must also meet the clock by the note
define SYNTH_RECIPE
	@status=0; \
	python3 syn/timing_report.py $(addprefix $(SYNTH_DIR)/,$(SYNTH_UNITS)) | \
		tee $(SYNTH_DIR)/summary.txt || status=1; \
	for unit in $(SYNTH_UNITS); do \
		grep -q 'FLOW-040.* is met' $(SYNTH_DIR)/$$unit/clock.txt || \
			{ echo "synth: $$unit does not meet the clock" >&2; status=1; }; \
	done; \
	exit $$status
endef

# Layout runs the stock flow on the placer and router, one unit at a time, from that unit's
# synthesized netlist. The flow is given the netlist and the constraints as its synthesis
# results, so it starts at the floorplan. Every unit is laid out in table order but those with
# a layout marker: the clusters marked layout:parts, which are laid out as the rows that name
# them in part:, and the unit rows marked layout:block, whose block is laid out whole.
PNR_UNITS ?= $(foreach row,$(SYNTH_UNIT_ROWS),$\
	$(if $(findstring $(comma)layout:,$(row)),,$(call synth_unit_name,$(row))))
PNR_JOBS ?= $(SIM_JOBS)
EQ_WALL_S ?= 3600
pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(LAYOUT_NAME)/base
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(ROOT)/$(LAYOUT_CONFIG) DESIGN_NAME=$(word 2,$(call synth_unit_row,$(1))) \
	WORK_HOME=$(ROOT)/$(PNR_DIR)/$(1) SDC_FILE=$(ROOT)/$(call synth_unit_sdc,$(1)) \
	OPENROAD_EXE=$$(command -v laypnr)
pnr_usage = /usr/bin/time -a -o $(PNR_DIR)/$(1)/usage.txt -f "$(2) %e s %M KB"

# A unit with black boxes is laid out as its own logic, in which every net between that logic
# and a box is a port, and its routed logic is put back among the boxes for the equivalence
# check. The reference's box file gives the boxes' pins.
pnr_netlist = $(if $(call synth_unit_boxes,$(1)),$(PNR_DIR)/$(1)/logic/netlist.v,$(SYNTH_DIR)/$(1)/netlist.v)

# $(call box_split,UNIT,NETLIST,BOXES,LOGIC,MAP) takes UNIT's black boxes out of NETLIST, with
# their pins from the box file BOXES, into LOGIC and the map MAP
box_split = python3 syn/shell_netlist.py split --netlist $(2) --boxes $(3) \
	$(addprefix --box ,$(call synth_unit_boxes,$(1))) --logic $(4) --map $(5)

# $(call pnr_reference,UNIT,FOLDER) writes the reference of the equivalence check into FOLDER
define pnr_reference
set -f; libs=$$(call layout_variable,WC_LIB_FILES); \
	gatesyn ref --top $(word 2,$(call synth_unit_row,$(1))) -D $(SYNTH_DEFINE) \
		$(addprefix -G ,$(call synth_unit_parameters,$(1))) \
		$(addprefix --blackbox ,$(call synth_unit_boxes,$(1))) $$(REFERENCE_FLAGS) \
		-F $(call synth_unit_list,$(1)) $$$$(printf -- '--lib %s ' $$$$libs) \
		-o $(2)/reference.v --findings $(2)/reference.found
endef

# $(call pnr_unit,UNIT) synthesizes one unit, lays it out, checks the routed layout at both
# corners and proves the routed netlist equal to the RTL. Each step that fails is noted and the
# next one still runs, and the summary at the end fails on a missing or failing report.
define pnr_unit
.PHONY: pnr-$(1)
pnr-$(1):
	@rm -rf $(PNR_DIR)/$(1) && mkdir -p $(call pnr_results,$(1))
	@$(call pnr_usage,$(1),synthesis) $(MAKE) --no-print-directory synth-$(1) || \
		echo "synthesis failed" >> $(PNR_DIR)/$(1)/failed.txt
	@echo "pnr $(1)"
	$(if $(call synth_unit_boxes,$(1)),@mkdir -p $(PNR_DIR)/$(1)/logic && \
		{ $(call pnr_reference,$(1),$(PNR_DIR)/$(1)/logic) > $(PNR_DIR)/$(1)/logic/split.log 2>&1 && \
		$(call box_split,$(1),$(SYNTH_DIR)/$(1)/netlist.v,$(PNR_DIR)/$(1)/logic/reference.v.boxes,$\
			$(PNR_DIR)/$(1)/logic/netlist.v,$(PNR_DIR)/$(1)/logic/boxes.json) \
			>> $(PNR_DIR)/$(1)/logic/split.log 2>&1 || \
		{ echo "box split failed" >> $(PNR_DIR)/$(1)/failed.txt; tail -n 5 $(PNR_DIR)/$(1)/logic/split.log; }; })
	@cp $(call pnr_netlist,$(1)) $(call pnr_results,$(1))/1_2_yosys.v || true
	@cp $(call synth_unit_sdc,$(1)) $(call pnr_results,$(1))/1_2_yosys.sdc
	@$(call pnr_usage,$(1),layout) $$(call pnr_flow,$(1)) NUM_CORES=$(PNR_JOBS) \
		SYNTH_NETLIST_FILES=$(ROOT)/$(call pnr_netlist,$(1)) \
		-o $(ROOT)/$(call pnr_results,$(1))/1_2_yosys.v \
		-o $(ROOT)/$(call pnr_results,$(1))/1_2_yosys.sdc finish > $(PNR_DIR)/$(1)/layout.log 2>&1 || \
		{ echo "layout failed" >> $(PNR_DIR)/$(1)/failed.txt; tail -n 20 $(PNR_DIR)/$(1)/layout.log; }
	@$(call pnr_usage,$(1),check) $$(call pnr_flow,$(1)) run RUN_SCRIPT=$(ROOT)/syn/layout_check.tcl \
		RUN_LOG_NAME_STEM=7_layout_check > $(PNR_DIR)/$(1)/check.log 2>&1 || \
		echo "layout check failed" >> $(PNR_DIR)/$(1)/failed.txt
	@$(call pnr_usage,$(1),equivalence) $(MAKE) --no-print-directory eq-$(1) \
		> $(PNR_DIR)/$(1)/equivalence.log 2>&1 || \
		{ echo "equivalence failed" >> $(PNR_DIR)/$(1)/failed.txt; tail -n 20 $(PNR_DIR)/$(1)/equivalence.log; }
	@python3 syn/pnr_report.py $(PNR_DIR)/$(1)

# the reference alone, for the top-level timing
.PHONY: reference-$(1)
reference-$(1):
	@mkdir -p $$(REFERENCE_DIR)
	@$(call pnr_reference,$(1),$$(REFERENCE_DIR))

# Equivalence of the routed netlist with the RTL from a reset of four clocks. Registers are not
# paired one to one, because synthesis removes those that the reset leaves constant (unwritable
# mode bits). The check proves that every run of the netlist from reset is a run of the RTL,
# whose registers without reset may power up as suits, because synthesis replaces such a
# register by a constant where that constant is all it is ever loaded with. The checker refuses
# inputs in its working folder, so they are copied one folder below it. Only a proof writes the
# verdict file. A row marked x:any lets an unknown value of the RTL stand for any value, which
# a read past the end of an array gives. A row marked pulses:timed drops the guard against
# pulses on clocks and resets, which cannot pair the register of a reset synchronizer.
.PHONY: eq-$(1)
eq-$(1):
	@rm -rf $(PNR_DIR)/$(1)/eq && mkdir -p $(PNR_DIR)/$(1)/eq/in
	$(if $(call synth_unit_boxes,$(1)),@python3 syn/shell_netlist.py join \
		--routed $(call pnr_results,$(1))/6_final.v --map $(PNR_DIR)/$(1)/logic/boxes.json \
		--output $(PNR_DIR)/$(1)/eq/in/netlist.v,@cp $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/$(1)/eq/in/netlist.v)
	@cp -r $(SYNTH_DIR)/$(1)/stages $(PNR_DIR)/$(1)/eq/in/stages
	@$(call pnr_reference,$(1),$(PNR_DIR)/$(1)/eq/in); \
	mv $(PNR_DIR)/$(1)/eq/in/reference.found $(PNR_DIR)/$(1)/eq/reference.found; \
	{ echo "input_paths:"; \
	echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
	echo "verilog_design1_top: '$(word 2,$(call synth_unit_row,$(1)))'"; \
	echo "verilog_design2_top: '$(word 2,$(call synth_unit_row,$(1)))'"; \
	echo "liberty_files: [$$$$(printf "'%s', " $$$$libs | sed 's/, $$$$//')]"; \
	echo "mode: replace"; \
	echo "registers: free"; \
	echo "reset: {$(SYNTH_RESET): 0}"; \
	echo "reset_cycles: 4"; \
	echo "controls: plain"; \
	echo "golden_x: $(if $(filter any,$(call synth_unit_marker,$(1),x)),dont_care,free)"; \
	echo "coarse_cells: true"; \
	echo "clock: ['clk']"; \
	echo "hints: ['in/stages']"; \
	$(if $(filter timed,$(call synth_unit_marker,$(1),pulses)),echo "control_rule: off";) \
	echo "threads: $(PNR_JOBS)"; \
	echo "budget_wall_s: $(EQ_WALL_S)"; } > $(PNR_DIR)/$(1)/eq/job.yaml
	@cd $$$$(realpath $(PNR_DIR)/$(1)/eq) && eqcheck --config job.yaml
	@echo "equivalence proved" > $(PNR_DIR)/$(1)/equivalence.txt
endef
$(foreach unit,$(SYNTH_ALL_UNITS),$(eval $(call pnr_unit,$(unit))))

# Top-level timing. Each unit of TIMING_UNITS that has a layout under TIMING_LAYOUTS is written
# as a timing model and an abstract at both corners, under the names of the shell's black boxes
# that it stands for (every box of its module and size). The shell's netlist, from its layout in
# TIMING_SHELL_LAYOUT or with TIMING_SHELL_FROM=synthesis from its synthesis, is timed with the
# boxes in place, and a box without a model is left out. The layouts are copied, because the flow
# writes beside them. TIMING_WHOLE names a layout of the whole block, which is then timed the
# same way, with the registers under each box's instance name as that unit.
TIMING_DIR ?= $(BUILD)/timing
TIMING_SHELL ?= shell
TIMING_SHELL_FROM ?= layout
TIMING_LAYOUTS ?= $(PNR_DIR)
TIMING_SHELL_LAYOUT ?= $(TIMING_LAYOUTS)/$(TIMING_SHELL)
TIMING_UNITS ?= $(filter-out $(TIMING_SHELL),$(PNR_UNITS))
timing_flow = env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(ROOT)/$(LAYOUT_CONFIG) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_JOBS)
timing_files = $(addprefix $(1)/results/asap7/$(LAYOUT_NAME)/base/6_final.,odb sdc spef)

# Clusters are laid out as their parts, so each has a view at the top from the rows of
# TIMING_VIEW_TABLE: its own glue, synthesized with the parts as black boxes. Its reference names
# every box by its parameters, because parts of several sizes meet at the top.
TIMING_VIEW_TABLE ?= syn/timing_units.txt
TIMING_VIEWS ?= $(shell sed 's/\#.*//' $(TIMING_VIEW_TABLE) | awk 'NF { print $$1 }')
timing_view_make = $(MAKE) --no-print-directory SYNTH_UNIT_TABLE="$(SYNTH_UNIT_TABLE) $(TIMING_VIEW_TABLE)"

# $(call timing_view,UNIT) synthesizes one view and takes its boxes out, and
# $(call timing_join,UNIT) puts back those that have a model, once under the name of every box
# of the shell that the view stands for
define timing_view
.PHONY: timing-view-$(1) timing-join-$(1)
timing-view-$(1):
	@rm -rf $(TIMING_DIR)/views/$(1) && mkdir -p $(TIMING_DIR)/views/$(1)
	@$(MAKE) --no-print-directory synth-$(1) SYNTH_DIR=$(TIMING_DIR)/views/synth \
		> $(TIMING_DIR)/views/$(1)/view.log 2>&1 && \
	$(MAKE) --no-print-directory reference-$(1) REFERENCE_DIR=$(TIMING_DIR)/views/$(1) \
		REFERENCE_FLAGS=--boxes-by-parameters \
		>> $(TIMING_DIR)/views/$(1)/view.log 2>&1 && \
	$(call box_split,$(1),$(TIMING_DIR)/views/synth/$(1)/netlist.v,$\
		$(TIMING_DIR)/views/$(1)/reference.v.boxes,$(TIMING_DIR)/views/$(1)/logic.v,$\
		$(TIMING_DIR)/views/$(1)/boxes.json) \
		>> $(TIMING_DIR)/views/$(1)/view.log 2>&1 || \
		{ tail -n 5 $(TIMING_DIR)/views/$(1)/view.log; echo "timing: the view $(1) failed" >&2; exit 1; }

timing-join-$(1):
	@names=$$$$(python3 syn/shell_netlist.py cells --boxes $(TIMING_DIR)/shell/reference.v.boxes \
		--module $(word 2,$(call synth_unit_row,$(1))) \
		$(addprefix --parameter ,$(call synth_unit_parameters,$(1)))); \
	models=$$$$(ls $(TIMING_DIR)/models/*.lef 2>/dev/null | xargs -r -n 1 basename | sed 's/\.lef$$$$//' || true); \
	found=0; \
	for name in $$$$names; do \
		python3 syn/shell_netlist.py join --routed $(TIMING_DIR)/views/$(1)/logic.v \
			--map $(TIMING_DIR)/views/$(1)/boxes.json --name $$$$name --skip-empty \
			--output $(TIMING_DIR)/views/$$$$name.v --keep $$$$models > /dev/null || exit 1; \
		if [ -f $(TIMING_DIR)/views/$$$$name.v ]; then found=1; fi; \
	done; \
	if [ $$$$found = 0 ]; then echo "$(1) holds no part with a model" >> $(TIMING_DIR)/left_out.txt; fi
endef
$(foreach unit,$(SYNTH_ALL_UNITS),$(eval $(call timing_view,$(unit))))

# $(call timing_model,UNIT) writes the models of one unit, or notes that it has none
define timing_model
.PHONY: timing-model-$(1)
timing-model-$(1):
	@rm -rf $(TIMING_DIR)/units/$(1) && mkdir -p $(TIMING_DIR)/units/$(1)/results/asap7/$(LAYOUT_NAME)/base
	@cells=$$$$(python3 syn/shell_netlist.py cells --boxes $(TIMING_DIR)/shell/reference.v.boxes \
		$$$$(ls $(TIMING_DIR)/views/*/reference.v.boxes 2>/dev/null) \
		--module $(word 2,$(call synth_unit_row,$(1))) \
		$(addprefix --parameter ,$(call synth_unit_parameters,$(1)))); \
	if [ -z "$$$$cells" ]; then echo "$(1) stands for no black box" >> $(TIMING_DIR)/left_out.txt; exit 0; fi; \
	for file in $(call timing_files,$(TIMING_LAYOUTS)/$(1)); do \
		test -f $$$$file || { echo "$(1) has no layout" >> $(TIMING_DIR)/left_out.txt; exit 0; }; \
		cp -p $$$$file $(TIMING_DIR)/units/$(1)/results/asap7/$(LAYOUT_NAME)/base/; \
	done; \
	echo "model $(1): $$$$cells"; \
	$$(timing_flow) DESIGN_NAME=$(word 2,$(call synth_unit_row,$(1))) \
		WORK_HOME=$(ROOT)/$(TIMING_DIR)/units/$(1) run RUN_SCRIPT=$(ROOT)/syn/timing_model.tcl \
		RUN_LOG_NAME_STEM=timing_model "MODEL_CELLS=$$$$cells" MODEL_DIR=$(ROOT)/$(TIMING_DIR)/models \
		> $(TIMING_DIR)/units/$(1)/model.log 2>&1 || \
		{ echo "timing: the model of $(1) failed" >&2; tail -n 5 $(TIMING_DIR)/units/$(1)/model.log; exit 1; }
endef
$(foreach unit,$(SYNTH_ALL_UNITS),$(eval $(call timing_model,$(unit))))

define TIMING_TOP_RECIPE
	@rm -rf $(TIMING_DIR) && mkdir -p $(TIMING_DIR)/shell $(TIMING_DIR)/models $(TIMING_DIR)/top
	@touch $(TIMING_DIR)/left_out.txt
	@if [ "$(TIMING_SHELL_FROM)" = synthesis ]; then \
		$(MAKE) --no-print-directory synth-$(TIMING_SHELL) && \
		$(MAKE) --no-print-directory reference-$(TIMING_SHELL) REFERENCE_DIR=$(TIMING_DIR)/shell \
			> $(TIMING_DIR)/shell/reference.log 2>&1 && \
		$(call box_split,$(TIMING_SHELL),$(SYNTH_DIR)/$(TIMING_SHELL)/netlist.v,$\
			$(TIMING_DIR)/shell/reference.v.boxes,$(TIMING_DIR)/shell/logic.v,$\
			$(TIMING_DIR)/shell/boxes.json); \
	else \
		for file in $(addprefix $(TIMING_SHELL_LAYOUT)/logic/,boxes.json reference.v.boxes) \
			$(TIMING_SHELL_LAYOUT)/results/asap7/$(LAYOUT_NAME)/base/6_final.v; do \
			test -f $$file || { echo "timing: $$file not found" >&2; exit 1; }; done; \
		cp $(addprefix $(TIMING_SHELL_LAYOUT)/logic/,boxes.json reference.v.boxes) $(TIMING_DIR)/shell/; \
		cp $(TIMING_SHELL_LAYOUT)/results/asap7/$(LAYOUT_NAME)/base/6_final.v $(TIMING_DIR)/shell/logic.v; \
		cp $(TIMING_SHELL_LAYOUT)/results/asap7/$(LAYOUT_NAME)/base/6_final.spef $(TIMING_DIR)/shell/logic.spef || \
			echo "the shell's parasitics, which its layout did not write" >> $(TIMING_DIR)/left_out.txt; \
	fi
	@for view in $(TIMING_VIEWS); do \
		$(timing_view_make) timing-view-$$view || exit 1; done
	@for unit in $(TIMING_UNITS); do \
		$(MAKE) --no-print-directory timing-model-$$unit || exit 1; done
	@for view in $(TIMING_VIEWS); do \
		$(timing_view_make) timing-join-$$view || exit 1; done
	@cells=$$(ls $(TIMING_DIR)/models/*.lef $(TIMING_DIR)/views/*.v 2>/dev/null | \
		xargs -r -n 1 basename | sed 's/\.\(lef\|v\)$$//' || true); \
	test -n "$$cells" || { echo "timing: no unit has a model" >&2; exit 1; }; \
	python3 syn/shell_netlist.py join --routed $(TIMING_DIR)/shell/logic.v \
		--map $(TIMING_DIR)/shell/boxes.json --output $(TIMING_DIR)/top/netlist.v --keep $$cells; \
	for view in $(TIMING_DIR)/views/*.v; do \
		if [ -f $$view ]; then cat $$view >> $(TIMING_DIR)/top/netlist.v; fi; done
	@echo "timing $(word 2,$(call synth_unit_row,$(TIMING_SHELL)))"
	@$(timing_flow) DESIGN_NAME=$(word 2,$(call synth_unit_row,$(TIMING_SHELL))) \
		WORK_HOME=$(ROOT)/$(TIMING_DIR)/top SDC_FILE=$(ROOT)/$(call synth_unit_sdc,$(TIMING_SHELL)) \
		run RUN_SCRIPT=$(ROOT)/syn/timing_top.tcl RUN_LOG_NAME_STEM=timing_top TIMING_SCOPE=top \
		TOP_NETLIST=$(ROOT)/$(TIMING_DIR)/top/netlist.v MODEL_DIR=$(ROOT)/$(TIMING_DIR)/models \
		$(if $(filter layout,$(TIMING_SHELL_FROM)),SHELL_SPEF=$$(realpath -e -q $(TIMING_DIR)/shell/logic.spef)) \
		TIMING_REPORT=$(ROOT)/$(TIMING_DIR)/top/timing.rpt TIMING_PATHS=$(ROOT)/$(TIMING_DIR)/top/paths.rpt \
		> $(TIMING_DIR)/top/timing.log 2>&1 || \
		{ tail -n 20 $(TIMING_DIR)/top/timing.log; echo "timing: the top did not time" >&2; exit 1; }
	@sed 's/^/left out: /' $(TIMING_DIR)/left_out.txt
	@cat $(TIMING_DIR)/top/timing.rpt
	$(if $(TIMING_WHOLE),@echo "timing the whole layout"; \
	mkdir -p $(TIMING_DIR)/whole/results/asap7/$(LAYOUT_NAME)/base && \
	cp -p $(call timing_files,$(TIMING_WHOLE)) $(TIMING_DIR)/whole/results/asap7/$(LAYOUT_NAME)/base/ && \
	instances=$$(python3 syn/shell_netlist.py instances --map $(TIMING_DIR)/shell/boxes.json) && \
	$(timing_flow) DESIGN_NAME=$(word 2,$(call synth_unit_row,$(TIMING_SHELL))) \
		WORK_HOME=$(ROOT)/$(TIMING_DIR)/whole SDC_FILE=$(ROOT)/$(call synth_unit_sdc,$(TIMING_SHELL)) \
		run RUN_SCRIPT=$(ROOT)/syn/timing_top.tcl RUN_LOG_NAME_STEM=timing_whole TIMING_SCOPE=whole \
		"UNIT_INSTANCES=$$instances" TIMING_REPORT=$(ROOT)/$(TIMING_DIR)/whole/timing.rpt \
		TIMING_PATHS=$(ROOT)/$(TIMING_DIR)/whole/paths.rpt > $(TIMING_DIR)/whole/timing.log 2>&1 || \
		{ tail -n 20 $(TIMING_DIR)/whole/timing.log; echo "timing: the whole layout did not time" >&2; exit 1; }; \
	cat $(TIMING_DIR)/whole/timing.rpt)
endef

# every unit in turn, whatever the one before gave, then one line per unit
define PNR_RECIPE
	@status=0; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit > /dev/null 2>&1 || status=1; \
		python3 syn/pnr_report.py --no-header $(PNR_DIR)/$$unit || true; \
	done; \
	python3 syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) > $(PNR_DIR)/summary.txt || status=1; \
	cat $(PNR_DIR)/summary.txt; \
	exit $$status
endef

# Netlist simulation. The top level is built from DIR/sources.f (the RTL with one unit's
# netlist in place, written by dv/netlist) and the PDK's cell models in NETLIST_CELL_MODELS.
# The C++ model starts from random register values like every other model, and the reset
# testbench runs in four states from unknown values, with the cells' timing paths and checks
# off. NETLIST_RUN prefixes every build and run (a lock or a memory limit), and each leaves its
# wall time in seconds and its peak memory in kB in a .time file.
NETLIST_MODEL_FLAGS = $(SIM_MODEL_FLAGS) --timescale 1ns/1ps
NETLIST_SIM_FLAGS = $(SIM_SV_FLAGS) -nospecify --timescale 1ns/1ps

# $(call netlist_model,DIR,TOP,MODEL) builds DIR/model/top with top module TOP and the harness
# and C flags of the model MODEL
define netlist_model
$(NETLIST_RUN) env time -o $(1)/model.time -f '%e %M' $(SIM_VERILATE) $(NETLIST_MODEL_FLAGS) \
	--top-module $(2) --Mdir $(1)/model -o top $(addprefix -CFLAGS ,$($(3)_CFLAGS)) \
	-f $(1)/sources.f $(NETLIST_CELL_MODELS) $($(3)_HARNESS) > $(1)/model.log 2>&1
endef

# $(call netlist_reset,DIR,TOP,TESTBENCH) compiles and runs the reset testbench
define netlist_reset
$(NETLIST_RUN) env time -o $(1)/reset.time -f '%e %M' $(SIM_SV) $(NETLIST_SIM_FLAGS) \
	--top $(2) -f $(1)/sources.f $(NETLIST_CELL_MODELS) $(3)
endef
