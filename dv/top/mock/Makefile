# Testbench check against a model-driven stand-in for the block
BUILD ?= ../../../build/ver/mock
MODEL := ../../model
# Every testbench source but the simulator's own main and its RAM taps
SOURCES := mock_main.cpp $(filter-out ../tb_top.cpp ../tb_ram_tap.cpp,$(wildcard ../*.cpp)) $(MODEL)/bw_model.cpp \
	$(MODEL)/bw_model_ind.cpp $(MODEL)/bw_stim.cpp

$(BUILD)/mock: $(SOURCES) $(wildcard ../*.h) $(wildcard $(MODEL)/*.h)
	mkdir -p $(BUILD)
	g++ -O2 -std=c++17 -Wall -I.. -I$(MODEL) -o $@ $(SOURCES)
