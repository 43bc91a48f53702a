BUILD ?= ../../build/model
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O1 -g -Wall -Wextra

SOURCES := $(wildcard *.cpp) test/gdv_model_selftest.cpp
HEADERS := $(wildcard *.h) ../tb/gdv_events.h

.PHONY: selftest
selftest: $(BUILD)/gdv_model_selftest
	$(BUILD)/gdv_model_selftest

$(BUILD)/gdv_model_selftest: $(SOURCES) $(HEADERS)
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -I. -I../tb -o $@ $(SOURCES)
