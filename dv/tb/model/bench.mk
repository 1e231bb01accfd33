MODEL_SOURCES := $(wildcard dv/model/*.cpp)
MODEL_FLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/model -Iinclude

$(BUILD)/refmodel/model_test: dv/tb/model/model_test.cpp $(MODEL_SOURCES) $(wildcard dv/model/*.h) include/tmb_regs.h
	mkdir -p $(dir $@)
	$(CXX) $(MODEL_FLAGS) -o $@ dv/tb/model/model_test.cpp $(MODEL_SOURCES) -lz

.PHONY: test-model
test-model: $(BUILD)/refmodel/model_test
	$(BUILD)/refmodel/model_test

TEST_TARGETS += test-model
