# Testbench check against a model-driven stand-in for the block
BUILD ?= ../../../build/ver/mock
MODEL := ../../model
SOURCES := mock_main.cpp ../tb_harness.cpp ../tb_cases.cpp ../tb_tests.cpp ../tb_tests_ind.cpp ../tb_tests_end.cpp \
	../tb_tests_feed.cpp ../tb_tests_probe.cpp ../tb_tests_order.cpp ../tb_tests_scan.cpp ../tb_cover.cpp ../tb_monitor.cpp ../tb_runner.cpp $(MODEL)/bw_model.cpp $(MODEL)/bw_model_ind.cpp \
	$(MODEL)/bw_stim.cpp

$(BUILD)/mock: $(SOURCES) $(wildcard ../*.h) $(wildcard $(MODEL)/*.h)
	mkdir -p $(BUILD)
	g++ -O2 -std=c++17 -Wall -I.. -I$(MODEL) -o $@ $(SOURCES)
