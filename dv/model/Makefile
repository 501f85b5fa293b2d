BUILD ?= ../../build/model
CXX ?= g++
MODEL_FLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror
# set-index bits of the quality table
SET_BITS ?= 11

LIB_SRC := sfl_ref_model.cpp sfl_data_checker.cpp sfl_policy_sim.cpp sfl_trace_gen.cpp
LIB_HDR := $(LIB_SRC:.cpp=.h)

.PHONY: all test quality clean

all: $(BUILD)/model $(BUILD)/quality

$(BUILD)/model: test/sfl_model_test.cpp $(LIB_SRC) $(LIB_HDR)
	@mkdir -p $(BUILD)
	$(CXX) $(MODEL_FLAGS) $(CXXFLAGS) -I. -o $@ test/sfl_model_test.cpp $(LIB_SRC)

$(BUILD)/quality: test/sfl_quality.cpp $(LIB_SRC) $(LIB_HDR)
	@mkdir -p $(BUILD)
	$(CXX) $(MODEL_FLAGS) $(CXXFLAGS) -I. -o $@ test/sfl_quality.cpp $(LIB_SRC)

test: $(BUILD)/model
	$(BUILD)/model

quality: $(BUILD)/quality
	$(BUILD)/quality $(SET_BITS)

clean:
	rm -rf $(BUILD)
