BUILD := ../../build/refmodel
CXX := g++
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror

.PHONY: test clean

test: $(BUILD)/test_ref
	$(BUILD)/test_ref

$(BUILD)/test_ref: bnt_ref.cpp test_ref.cpp bnt_ref.h | $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ bnt_ref.cpp test_ref.cpp

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
