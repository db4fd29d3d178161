PYTHON ?= python3

MODEL_DIR := dv/model
MODEL_UNIT_DIR := dv/unit/model
MODEL_BUILD := $(BUILD)/model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_SRCS))

# The shift tables are read at run time from py3gpp's own copy (SFEC_BG_DIR overrides). The
# folder is looked up only when a model file compiles, because importing py3gpp took half a
# processor-second in every make run.
MODEL_BG_DIR = $(eval MODEL_BG_DIR := $$(shell $$(PYTHON) -c "import os, py3gpp.codes; \
  print(os.path.dirname(py3gpp.codes.__file__))" 2>/dev/null))$(MODEL_BG_DIR)
MODEL_CXXFLAGS = -std=c++17 -O2 -fPIC -Wall -Wextra -I$(MODEL_DIR) -DSFEC_BG_DIR='"$(MODEL_BG_DIR)"'

# For other harnesses: include folder, static and shared library
SFEC_MODEL_INC := $(abspath $(MODEL_DIR))
SFEC_MODEL_LIB := $(abspath $(MODEL_BUILD)/libsfec_model.a)
SFEC_MODEL_SO := $(abspath $(MODEL_BUILD)/libsfec_model.so)

TESTS += test-model test-model-encode
BUILDS += $(SFEC_MODEL_LIB) $(SFEC_MODEL_SO) $(MODEL_BUILD)/model_checks

.PHONY: model-lib test-model test-model-encode bler bler-polar bler-precise

model-lib: $(SFEC_MODEL_LIB) $(SFEC_MODEL_SO)

$(MODEL_BUILD)/obj/%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/sfec_model.h
	@test -n "$(MODEL_BG_DIR)" || { echo "model: py3gpp is not installed for $(PYTHON)"; exit 1; }
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(SFEC_MODEL_LIB): $(MODEL_OBJS)
	@rm -f $@
	ar rcs $@ $^

$(SFEC_MODEL_SO): $(MODEL_OBJS)
	$(CXX) -shared -o $@ $^

$(MODEL_BUILD)/model_checks: $(MODEL_UNIT_DIR)/model_checks.cpp $(SFEC_MODEL_LIB)
	$(CXX) $(MODEL_CXXFLAGS) $< $(SFEC_MODEL_LIB) -o $@

test-model: $(SFEC_MODEL_SO) $(MODEL_BUILD)/model_checks
	$(MODEL_BUILD)/model_checks
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/test_model.py
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/test_polar.py

test-model-encode: $(SFEC_MODEL_SO)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/test_encode.py

bler: $(SFEC_MODEL_SO)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/bler.py
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/bler_polar.py

# BG2 R = 0.9 on both sides, each point next to BLER 1e-2 good to 0.02 dB, on two processes
bler-precise: $(SFEC_MODEL_SO)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/bler.py --precise

# UCI curves alone; BLER_ARGS=--quick stops each point at 3,000 frames or 50 errors
bler-polar: $(SFEC_MODEL_SO)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) $(MODEL_UNIT_DIR)/bler_polar.py $(BLER_ARGS)
