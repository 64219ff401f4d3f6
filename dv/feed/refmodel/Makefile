BUILD ?= $(abspath ../../../build/feedref)
CXX := g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror

SOURCES := feed_frame.cpp feed_ref.cpp test_ref.cpp
HEADERS := feed_frame.h feed_ref.h
OBJECTS := $(SOURCES:%.cpp=$(BUILD)/%.o)

MAKEFLAGS += --no-print-directory

.PHONY: test clean

test: $(BUILD)/test_ref
	$(BUILD)/test_ref

$(BUILD)/test_ref: $(OBJECTS)
	$(CXX) $(CXXFLAGS) -o $@ $(OBJECTS)

$(BUILD)/%.o: %.cpp $(HEADERS) | $(BUILD)
	$(CXX) $(CXXFLAGS) -c -o $@ $<

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
