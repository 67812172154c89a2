# top-level tests that reach the covergroup bins of dv/sva/alt_me_cover.sv that no other test
# reaches, run by make test and make coverage
COVER_TESTS := top_cover_cap239 top_cover_edges8 top_cover_errors

top_cover_cap239_ARGS := --test run --clip mpan8 --case $(TOP_CASES)/cover_cap239.ctus \
	--check-passes

# whole, right, bottom and corner CTUs at 8 bits, none of them narrow
top_cover_edges8_ARGS := --test run --clip tex10 --size 240x112 --depth 8 --ctus 2-3:0,2-3:1 \
	--cap 24

# at each bit depth an error in a reload, in the slide of the row's third CTU and in a current
# block, each the first burst to read its stripe
top_cover_errors_ARGS := --test run --clip pan10 --case $(TOP_CASES)/cover_errors.ctus --cap 24 \
	--error ref10:2 --error ref10:18 --error cur10:5:10 --error ref8:2 --error ref8:18 \
	--error cur8:9:70

$(foreach test,$(COVER_TESTS),$(eval $(test)_ARGS += --name $(test) \
	--seed $$(or $$($(test)_SEED),1) --clip-dir $(BUILD)/clips))
$(foreach test,$(COVER_TESTS),$(eval $(call sim_test,$(test),top)))
$(addprefix test-,$(COVER_TESTS)): | $(TOP_CLIPS)
TOP_TESTS += $(COVER_TESTS)
