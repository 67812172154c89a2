# tz search engine against the model's integer search, at each of the four pu sizes
TZ_ENGINE_SOURCES := -f dv/unit/tz_engine/tz_engine.f dv/unit/tz_engine/tz_engine_tb.cpp \
	dv/model/alt_me_model.cpp

tz_engine_TOP := tb
tz_engine_SOURCES := $(TZ_ENGINE_SOURCES)
tz_engine_SEED := 1
$(eval $(call sim_sv_test,tz_engine))

tz_engine_seed2_TOP := tb
tz_engine_seed2_SOURCES := $(TZ_ENGINE_SOURCES)
tz_engine_seed2_SEED := 2
$(eval $(call sim_sv_test,tz_engine_seed2))

tz_engine_n32_TOP := tb_n32
tz_engine_n32_SOURCES := $(TZ_ENGINE_SOURCES) dv/unit/tz_engine/tb_n32.sv
tz_engine_n32_SEED := 1
$(eval $(call sim_sv_test,tz_engine_n32))

tz_engine_n64_TOP := tb_n64
tz_engine_n64_SOURCES := $(TZ_ENGINE_SOURCES) dv/unit/tz_engine/tb_n64.sv
tz_engine_n64_SEED := 1
$(eval $(call sim_sv_test,tz_engine_n64))

tz_engine_n8_TOP := tb_n8
tz_engine_n8_SOURCES := $(TZ_ENGINE_SOURCES) dv/unit/tz_engine/tb_n8.sv
tz_engine_n8_SEED := 1
$(eval $(call sim_sv_test,tz_engine_n8))

tz_engine_n8_seed2_TOP := tb_n8
tz_engine_n8_seed2_SOURCES := $(TZ_ENGINE_SOURCES) dv/unit/tz_engine/tb_n8.sv
tz_engine_n8_seed2_SEED := 2
$(eval $(call sim_sv_test,tz_engine_n8_seed2))
