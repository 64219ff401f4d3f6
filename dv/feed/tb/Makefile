REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)

BUILD := $(REPO)/build/feedtb
OBJ := $(BUILD)/obj
BIN := $(BUILD)/feed_tb

# another source list is named from the repository or in full
RTL_LIST := rtl/feed/bnt_feed_sim.f
inrepo = $(foreach f,$(1),$(if $(filter /%,$(f)),$(f),$(REPO)/$(f)))
LIST_PATH := $(call inrepo,$(RTL_LIST))
LISTED := $(call inrepo,$(shell sed -e 's://.*::' -e '/^[[:space:]]*[-+]/d' $(LIST_PATH) 2>/dev/null))
RTL_FILES := $(wildcard $(REPO)/rtl/*.sv $(REPO)/rtl/*/*.sv $(REPO)/rtl/*/*.v $(REPO)/rtl/*/*.f) $(LIST_PATH) $(LISTED)

HERE := $(REPO)/dv/feed/tb
REF := $(REPO)/dv/feed/refmodel
TB_SOURCES := $(sort $(wildcard $(HERE)/*.cpp))
TB_HEADERS := $(wildcard $(HERE)/*.h)
REF_SOURCES := $(wildcard $(REF)/feed_frame.cpp $(REF)/feed_ref.cpp)
REF_HEADERS := $(wildcard $(REF)/feed_frame.h $(REF)/feed_ref.h)

VERILATOR ?= verilator
JOBS ?= $(shell nproc)
CXXOPT := -O2
# one coverage file a run goes into this folder; give such a build its own BUILD. The cover
# points of dv/cover are bound into the design only then.
COVERAGE_DIR ?=
COVER_FILES := $(sort $(wildcard $(REPO)/dv/cover/bnt_feed_*.sv))
COVER_BUILD := $(if $(COVERAGE_DIR),$(COVER_FILES))

VOPTIONS := --top-module bnt_feed --assert --x-assign unique --x-initial unique -Wno-fatal \
  $(if $(COVERAGE_DIR),--coverage-line --coverage-user)
VFLAGS := --cc --exe --build -j $(JOBS) $(VOPTIONS) \
  -CFLAGS "$(CXXOPT) -std=c++17 -I$(HERE) -I$(REF)" \
  -MAKEFLAGS "OPT_FAST=$(CXXOPT) OPT_SLOW=$(CXXOPT) OPT_GLOBAL=$(CXXOPT)" \
  --Mdir $(OBJ) -o feed_tb

# a change of simulator or options rebuilds
STAMP := $(BUILD)/simulator.txt
STAMP_TEXT := $(VERILATOR) $(VOPTIONS) $(CXXOPT) $(RTL_LIST)
$(shell mkdir -p $(BUILD); [ "$$(cat $(STAMP) 2>/dev/null)" = '$(STAMP_TEXT)' ] || echo '$(STAMP_TEXT)' > $(STAMP))

.PHONY: all build test full clean

all: build

build: $(BIN)

$(BIN): $(RTL_FILES) $(COVER_BUILD) $(TB_SOURCES) $(TB_HEADERS) $(REF_SOURCES) $(REF_HEADERS) $(STAMP) Makefile
	@mkdir -p $(OBJ)
	@test -f $(LIST_PATH) || { echo "no file list $(LIST_PATH)"; exit 1; }
	cd $(REPO) && $(VERILATOR) $(VFLAGS) -f $(RTL_LIST) $(COVER_BUILD) $(TB_SOURCES) $(REF_SOURCES) > $(BUILD)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/build.log; exit 1)
	cp $(OBJ)/feed_tb $(BIN)

# the default list, in parallel, closing with "N passed, M failed"; a build that fails is one
# failed run
# the bridge harness's runner, with this harness's lists and a longer limit a run
RUN := BIN=$(BIN) LOGS=$(BUILD)/logs JOBS=$(JOBS) COVERAGE_DIR=$(COVERAGE_DIR) LIMIT=1200 \
  LIST_DIR=$(HERE) COVER_PREFIX=feedtb $(REPO)/dv/tb/run_tests.sh
BUILT := $(MAKE) --no-print-directory build || { echo "FAIL build: see $(BUILD)/build.log"; echo "0 passed, 1 failed"; exit 1; }

test:
	@$(BUILT)
	$(RUN)

# the targets at their full size
full:
	@$(BUILT)
	$(RUN) --full

clean:
	rm -rf $(BUILD)
