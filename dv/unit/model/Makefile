ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
SHELL := /bin/bash
BUILD ?= $(ROOT)/build/model
CXX := $(strip $(OBJCACHE) g++)
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra
PYTHON ?= python3

MODEL_SRC := $(wildcard $(ROOT)/dv/model/*.cpp)
SCENE_SRC := $(wildcard $(ROOT)/dv/scene/*.cpp)
TEST_SRC := $(wildcard $(ROOT)/dv/unit/model/test_*.cpp)
HEADERS := $(wildcard $(ROOT)/dv/model/*.h $(ROOT)/dv/scene/*.h $(ROOT)/dv/unit/model/*.h)

MODEL_OBJ := $(patsubst $(ROOT)/dv/model/%.cpp,$(BUILD)/obj/model/%.o,$(MODEL_SRC))
SCENE_OBJ := $(patsubst $(ROOT)/dv/scene/%.cpp,$(BUILD)/obj/scene/%.o,$(SCENE_SRC))
TEST_OBJ := $(patsubst $(ROOT)/dv/unit/model/%.cpp,$(BUILD)/obj/unit/%.o,$(TEST_SRC))

LIBRARY := $(BUILD)/libctg_model.a
TESTS := $(BUILD)/model_tests
SWEEP := $(BUILD)/sqnr_sweep
TOOLS := $(BUILD)/ctg_scene $(BUILD)/ctg_model

.PHONY: all test unit pycheck sweep clean

all: $(LIBRARY) $(TOOLS) $(TESTS) $(SWEEP)

# LIBRARY AND TOOLS
$(BUILD)/obj/model/%.o: $(ROOT)/dv/model/%.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/obj/scene/%.o: $(ROOT)/dv/scene/%.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/obj/unit/%.o: $(ROOT)/dv/unit/model/%.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(LIBRARY): $(MODEL_OBJ) $(SCENE_OBJ)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/ctg_scene: $(ROOT)/dv/scene/tool/scene_tool.cpp $(LIBRARY) $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(LIBRARY) -o $@

$(BUILD)/ctg_model: $(ROOT)/dv/model/tool/model_tool.cpp $(LIBRARY) $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(LIBRARY) -o $@

$(TESTS): $(TEST_OBJ) $(LIBRARY)
	$(CXX) $(CXXFLAGS) $^ -o $@

$(SWEEP): $(ROOT)/dv/unit/model/sqnr_sweep.cpp $(LIBRARY) $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(LIBRARY) -o $@

# RUNS
unit: $(TESTS)
	$(TESTS)

pycheck: $(TOOLS)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(ROOT)/dv/py/run_checks.py --tools $(BUILD) --work $(BUILD)/pycheck

# Both suites run even when the first fails, and the totals are summed
test: $(TESTS) $(TOOLS)
	@set -o pipefail; \
	$(TESTS) | tee $(BUILD)/unit.log | sed 's/^\([0-9]* passed, [0-9]* failed\)$$/unit: \1/'; unit=$$?; \
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(ROOT)/dv/py/run_checks.py --tools $(BUILD) --work $(BUILD)/pycheck \
	  | tee $(BUILD)/pycheck.log | sed 's/^\([0-9]* passed, [0-9]* failed\)$$/python: \1/'; py=$$?; \
	passed=0; failed=0; \
	for log in $(BUILD)/unit.log $(BUILD)/pycheck.log; do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	  if [ -z "$$line" ]; then failed=$$((failed + 1)); continue; fi; \
	  passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); \
	done; \
	if [ $$unit -ne 0 ] || [ $$py -ne 0 ]; then [ $$failed -gt 0 ] || failed=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

sweep: $(SWEEP)
	$(SWEEP)

clean:
	rm -rf $(BUILD)
