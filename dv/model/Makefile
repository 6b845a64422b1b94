# Reference model unit test
BUILD ?= ../../build/ver/model
CXX ?= g++
CXXFLAGS ?= -O1 -std=c++17 -Wall -Wextra

SOURCES := bw_model.cpp bw_model_ind.cpp bw_stim.cpp test_model.cpp

$(BUILD)/test_model: $(SOURCES) bw_model.h bw_model_ind.h bw_stim.h bw_crc.h
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ $(SOURCES)

test: $(BUILD)/test_model
	$(BUILD)/test_model

.PHONY: test
