# Non-linear unit tables and accuracy check
BUILD ?= build
PYTHON ?= python3
CXX ?= g++

NLU_BUILD := $(BUILD)/numerics
NLU_LIB := $(NLU_BUILD)/libfm_nlu.so
NLU_SOURCES := dv/model/fm_nlu_model.cpp dv/model/fm_fp_model.cpp dv/scripts/nlu_batch.cpp
NLU_HEADERS := dv/model/fm_nlu_model.h dv/model/fm_nlu_tables.h dv/model/fm_fp_model.h

TEST_TARGETS += test-nlu-accuracy

.PHONY: test-nlu-accuracy nlu-tables

$(NLU_LIB): $(NLU_SOURCES) $(NLU_HEADERS) mk/nlu.mk
	@mkdir -p $(NLU_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Werror -fPIC -shared -Idv/model -o $@ $(NLU_SOURCES)

test-nlu-accuracy: $(NLU_LIB)
	$(PYTHON) dv/scripts/nlu_accuracy.py --lib $(NLU_LIB) --rst $(NLU_BUILD)/accuracy.rst

nlu-tables:
	$(PYTHON) dv/scripts/gen_nlu_tables.py
