# reference model library and self-check

MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
MODEL_DIR := $(BUILD)/model

# testbenches link ALT_ME_MODEL_LDFLAGS, or compile ALT_ME_MODEL_SOURCES themselves
ALT_ME_MODEL_INCLUDE := $(ROOT)/dv/model
ALT_ME_MODEL_SOURCES := $(ROOT)/dv/model/alt_me_model.cpp
ALT_ME_MODEL_LIB := $(MODEL_DIR)/libalt_me_model.a
ALT_ME_MODEL_LDFLAGS := $(ROOT)/$(ALT_ME_MODEL_LIB)

# A library or test that does not build is deleted, so every test that needs it fails.
$(ALT_ME_MODEL_LIB): dv/model/alt_me_model.cpp dv/model/alt_me_model.h
	@mkdir -p $(@D)
	@rm -f $@
	@echo "model library"
	@if $(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $(@D)/alt_me_model.o > $(@D)/library.log 2>&1; \
	then ar rcs $@ $(@D)/alt_me_model.o; \
	else echo "model library did not build"; tail -n 40 $(@D)/library.log; fi

$(MODEL_DIR)/test_model: dv/model/test_model.cpp dv/model/alt_me_model.h $(ALT_ME_MODEL_LIB)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "model test"
	@if ! $(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model $< $(ALT_ME_MODEL_LIB) -o $@ \
		> $(@D)/test_model.log 2>&1; then \
		rm -f $@; echo "model test did not build"; tail -n 40 $(@D)/test_model.log; fi

.PHONY: model-library
model-library: $(ALT_ME_MODEL_LIB)

TEST_TARGETS += test-model
.PHONY: test-model
test-model: $(MODEL_DIR)/test_model | test-start
	@$(call run_test,model,$(MODEL_DIR)/test_model)
