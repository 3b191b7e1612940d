TESTS += model
# No simulation model, nothing to instrument
UNINSTRUMENTED_TESTS += model model_life_cycle

MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/model
MODEL_LIB_SOURCES := $(filter-out dv/model/lrx_model_main.cpp,$(wildcard dv/model/*.cpp))
MODEL_HEADERS := dv/model/lrx_model.h dv/model/lrx_tables.h

# Both programs link the same model objects, compiled once
MODEL_OBJECTS := $(patsubst dv/model/%.cpp,$(BUILD)/model/obj/%.o,$(MODEL_LIB_SOURCES))

$(MODEL_OBJECTS): $(BUILD)/model/obj/%.o: dv/model/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c -o $@ $<

$(BUILD)/model/lrx_model: $(MODEL_OBJECTS) dv/model/lrx_model_main.cpp $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_OBJECTS) dv/model/lrx_model_main.cpp

$(BUILD)/model/test_model_units: $(MODEL_OBJECTS) dv/unit/model/test_model_units.cpp $(MODEL_HEADERS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(MODEL_OBJECTS) dv/unit/model/test_model_units.cpp

.PHONY: test-model
test-model: $(BUILD)/model/lrx_model $(BUILD)/model/test_model_units
	$(BUILD)/model/test_model_units dv/tests/cases/rs_vectors.txt rtl/pkg/lrx_regs_pkg.sv dv/tests/cases/rs_vectors_erasure.txt
	$(PYTHON) dv/unit/model/test_float_burst.py
	$(PYTHON) dv/unit/model/test_float_erasure.py --model $(BUILD)/model/lrx_model --work $(BUILD)/model/float_erasure
	$(PYTHON) dv/pymodel/test_models.py --model $(BUILD)/model/lrx_model --work $(BUILD)/model

# The burst life cycle of the interface against the burst detector's arming rule, on the model
TESTS += model_life_cycle

.PHONY: test-model_life_cycle
test-model_life_cycle: $(BUILD)/model/lrx_model
	$(PYTHON) dv/pymodel/test_models.py --life-cycle --model $(BUILD)/model/lrx_model --work $(BUILD)/model/life_cycle
