# fetcher testbench, built once and run once a test
fetch_TOP := alt_me_fetch_tb
fetch_SOURCES := -f dv/unit/fetch/alt_me_fetch_tb.f
fetch_FLAGS := --main --timing
$(eval $(call sim_model,fetch))

FETCH_TESTS := fetch_slide fetch_corners fetch_errors fetch_reset fetch_throughput fetch_random
$(foreach test,$(FETCH_TESTS),$(eval $(test)_ARGS := +test=$(test) +seed=1))
fetch_random_seed2_ARGS := +test=fetch_random +seed=2
fetch_random_seed2_SEED := 2
$(foreach test,$(FETCH_TESTS) fetch_random_seed2,$(eval $(call sim_test,$(test),fetch)))
