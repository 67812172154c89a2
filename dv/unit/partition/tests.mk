# partition comparator

PARTITION_TESTS := partition_all partition_16 partition_mixed

partition_all_ARGS := -G "EnginesPresent=8'hFF"
partition_16_ARGS := -G "EnginesPresent=8'h30"
partition_16_SEED := 2
partition_mixed_ARGS := -G "EnginesPresent=8'hC3"
partition_mixed_SEED := 3

$(foreach test,$(PARTITION_TESTS),$(eval $(test)_TOP := alt_me_partition_tb) \
	$(eval $(test)_SOURCES := -f dv/unit/partition/alt_me_partition_tb.f) \
	$(eval $(call sim_sv_test,$(test))))
