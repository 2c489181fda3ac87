# Floating-point model against SoftFloat and ml_dtypes
FP_BUILD := $(BUILD)/numerics
FP_LIB := $(FP_BUILD)/libfm_fp.so
FP_SOURCES := dv/model/fm_fp_model.cpp dv/scripts/fp_batch.cpp

TEST_TARGETS += test-fp-model

.PHONY: test-fp-model

$(FP_LIB): $(FP_SOURCES) dv/model/fm_fp_model.h mk/fp.mk
	@mkdir -p $(FP_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Werror -fPIC -shared -Idv/model -o $@ $(FP_SOURCES)

test-fp-model: $(FP_LIB)
	$(PYTHON) dv/scripts/fp_check.py --lib $(FP_LIB)
