# job and register unit: registers, descriptor queue and ctu control against behavioural
# fetch, engine and partition responders
CTU_CTRL_SOURCES := $(shell cat dv/unit/ctu_ctrl/files.f)
CTU_MAPS_SOURCES := $(shell cat dv/unit/ctu_ctrl/maps_files.f)

ctu_ctrl_TOP := alt_me_ctu_ctrl_tb
ctu_ctrl_SOURCES := $(CTU_CTRL_SOURCES)
$(eval $(call sim_sv_test,ctu_ctrl))

ctu_ctrl_seed2_TOP := alt_me_ctu_ctrl_tb
ctu_ctrl_seed2_SOURCES := $(CTU_CTRL_SOURCES)
ctu_ctrl_seed2_SEED := 2
$(eval $(call sim_sv_test,ctu_ctrl_seed2))

ctu_ctrl_all_engines_TOP := alt_me_ctu_ctrl_all_engines_tb
ctu_ctrl_all_engines_SOURCES := $(CTU_CTRL_SOURCES)
$(eval $(call sim_sv_test,ctu_ctrl_all_engines))

ctu_ctrl_one_engine_TOP := alt_me_ctu_ctrl_one_engine_tb
ctu_ctrl_one_engine_SOURCES := $(CTU_CTRL_SOURCES)
$(eval $(call sim_sv_test,ctu_ctrl_one_engine))

ctu_maps_TOP := alt_me_ctu_maps_tb
ctu_maps_SOURCES := $(CTU_MAPS_SOURCES)
$(eval $(call sim_sv_test,ctu_maps))
