# Transaction-level reference model, its runner and the program suite

REFMODEL_BUILD := $(BUILD)/refmodel
REFMODEL_CXX ?= g++
REFMODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Idv/model
REFMODEL_LIB_SOURCES := $(filter-out dv/model/fm_model_main.cpp,$(wildcard dv/model/fm_model_*.cpp)) \
	dv/model/fm_nlu_model.cpp dv/model/fm_fp_model.cpp
REFMODEL_HEADERS := $(wildcard dv/model/*.h)
REFMODEL_OBJECTS := $(patsubst dv/model/%.cpp,$(REFMODEL_BUILD)/obj/%.o,$(REFMODEL_LIB_SOURCES))
REFMODEL_CASE_DIRS := $(wildcard $(addprefix dv/tests/cases/,core vector cluster softmax))

.PHONY: refmodel test-refmodel

refmodel: $(REFMODEL_BUILD)/fm_model_run $(REFMODEL_BUILD)/libfm_model.a

$(REFMODEL_BUILD)/obj/%.o: dv/model/%.cpp $(REFMODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -c $< -o $@

$(REFMODEL_BUILD)/libfm_model.a: $(REFMODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(REFMODEL_BUILD)/fm_model_run: dv/model/fm_model_main.cpp $(REFMODEL_BUILD)/libfm_model.a
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) $< $(REFMODEL_BUILD)/libfm_model.a -o $@

# The suite runs even when some programs fail to build, so that the closing
# count includes them. A missing compiler or QEMU is a failure.
$(REFMODEL_BUILD)/sw.status: FORCE
	@mkdir -p $(@D)
	-@$(MAKE) --no-print-directory sw REFMODEL_SW=1; echo $$? > $@

test-refmodel: refmodel $(REFMODEL_BUILD)/sw.status
	@rm -rf $(REFMODEL_BUILD)/tests
	$(PYTHON) dv/scripts/run_refmodel_tests.py $(REFMODEL_CASE_DIRS) --model $(REFMODEL_BUILD)/fm_model_run \
		--sw $(SW_BUILD) --work $(REFMODEL_BUILD)/tests --jobs $(JOBS) \
		--build-status $$(cat $(REFMODEL_BUILD)/sw.status)

TEST_TARGETS += test-refmodel
