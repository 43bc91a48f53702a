BUILD ?= ../../build/model
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O1 -g -Wall -Wextra

SOURCES := $(wildcard *.cpp) test/gdv_model_selftest.cpp
HEADERS := $(wildcard *.h) ../tb/gdv_events.h
MIRROR_SOURCES := gdv_model_mirror.cpp test/gdv_model_mirror_selftest.cpp

.PHONY: selftest
selftest: $(BUILD)/gdv_model_selftest $(BUILD)/gdv_model_mirror_selftest
	$(BUILD)/gdv_model_selftest
	$(BUILD)/gdv_model_mirror_selftest

$(BUILD)/gdv_model_selftest: $(SOURCES) $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -I. -I../tb -o $@ $(SOURCES)

$(BUILD)/gdv_model_mirror_selftest: $(MIRROR_SOURCES) $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -I. -I../tb -o $@ $(MIRROR_SOURCES)
