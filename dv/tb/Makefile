REPO := $(abspath ../..)

# top parameters, such as PARAMS="NTRK=16 NCHAIN=4", which give the build a folder of its own
PARAMS :=
empty :=
space := $(empty) $(empty)
SIZE := $(subst $(space),-,$(subst =,,$(strip $(PARAMS))))
BUILD := $(REPO)/build/tb$(if $(SIZE),-$(SIZE))
OBJ := $(BUILD)/obj
BIN := $(BUILD)/bnt_tb

# another source list, such as a netlist's, is named from the repository or in full
RTL_LIST := $(if $(wildcard $(REPO)/rtl/bnt_iocb_sim.f),rtl/bnt_iocb_sim.f,rtl/bnt_iocb.f)
inrepo = $(foreach f,$(1),$(if $(filter /%,$(f)),$(f),$(REPO)/$(f)))
LIST_PATH := $(call inrepo,$(RTL_LIST))
LISTED := $(call inrepo,$(shell sed -e 's://.*::' -e '/^[[:space:]]*-/d' $(LIST_PATH) 2>/dev/null))
RTL_FILES := $(wildcard $(REPO)/rtl/*.sv $(REPO)/rtl/*.v $(REPO)/rtl/*/*.sv $(REPO)/rtl/*/*.v) $(LIST_PATH) $(LISTED)
TB_SOURCES := $(sort $(wildcard $(REPO)/dv/tb/*.cpp))
TB_HEADERS := $(wildcard $(REPO)/dv/tb/*.h)
REF_SOURCES := $(REPO)/dv/refmodel/bnt_ref.cpp
REF_HEADERS := $(REPO)/dv/refmodel/bnt_ref.h
COVER_FILES := $(sort $(wildcard $(REPO)/dv/cover/bnt_iocb_*.sv))
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
CXXOPT := -O2
# a folder for one coverage file a run; set it with its own BUILD. The cover points of
# dv/cover are bound into the design only then.
COVERAGE_DIR ?=
COVER_BUILD := $(if $(COVERAGE_DIR),$(COVER_FILES))

VOPTIONS := --top-module bnt_iocb --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style
TB_INCLUDES := -I$(REPO)/dv/tb -I$(REPO)/dv/refmodel
VFLAGS := --cc --exe --build -j $(JOBS) $(VOPTIONS) \
  -CFLAGS "$(CXXOPT) -std=c++17 $(TB_INCLUDES)" \
  -MAKEFLAGS "OPT_FAST=$(CXXOPT) OPT_SLOW=$(CXXOPT) OPT_GLOBAL=$(CXXOPT)" \
  --Mdir $(OBJ) -o bnt_tb $(if $(COVERAGE_DIR),--coverage-line --coverage-user) $(addprefix -G,$(PARAMS))

# mutant harnesses: the RTL of a copy in SRC, built in OUT, reusing every object of the
# unmutated build in MUTANT_BASE whose source and generated headers are unchanged
MUTANT_BASE ?= $(REPO)/build/mutants/harness
SRC ?=
OUT ?=
MUTANT_VFLAGS := --cc --exe $(VOPTIONS) -CFLAGS "-std=c++17 $(TB_INCLUDES)" -o bnt_tb
# -O1 halves the model's compile time against -O2 and runs the tests as fast; the
# construction code runs once
MUTANT_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
verilate_in = cd $(1) && $(VERILATOR) $(MUTANT_VFLAGS) --Mdir $(2) -f $(RTL_LIST) $(TB_SOURCES) $(REF_SOURCES)

.PHONY: all build test full small sweep mutant-base mutant clean

all: build

build: $(BIN)

$(BIN): $(RTL_FILES) $(COVER_BUILD) $(TB_SOURCES) $(TB_HEADERS) $(REF_SOURCES) $(REF_HEADERS) Makefile
	@mkdir -p $(OBJ)
	cd $(REPO) && $(VERILATOR) $(VFLAGS) -f $(RTL_LIST) $(COVER_BUILD) $(TB_SOURCES) $(REF_SOURCES) > $(BUILD)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/build.log; exit 1)
	cp $(OBJ)/bnt_tb $(BIN)

# the default list, in parallel, with a closing "N passed, M failed"
test: $(BIN)
	BIN=$(BIN) LOGS=$(BUILD)/logs COVERAGE_DIR=$(COVERAGE_DIR) ./run_tests.sh

# line rate over the requirement's 100,000 lines
full: $(BIN)
	BIN=$(BIN) LOGS=$(BUILD)/logs ./run_tests.sh --full

# the tests that do not depend on the default size, in the NTRK = 16, NCHAIN = 4 build
SMALL_PARAMS := NTRK=16 NCHAIN=4
SMALL_BIN := $(REPO)/build/tb-NTRK16-NCHAIN4/bnt_tb
small:
	$(MAKE) build PARAMS="$(SMALL_PARAMS)" JOBS=$(JOBS)
	BIN=$(SMALL_BIN) LOGS=$(REPO)/build/tb-NTRK16-NCHAIN4/logs ./run_tests.sh --small

# line rate against home latency, for the tracker table
sweep: $(BIN)
	$(BIN) --test t_line_rate --seed 1 --sweep

mutant-base: $(MUTANT_BASE)/bnt_tb

$(MUTANT_BASE)/bnt_tb: $(RTL_FILES) $(TB_SOURCES) $(TB_HEADERS) $(REF_SOURCES) $(REF_HEADERS) Makefile
	rm -rf $(MUTANT_BASE)/obj
	@mkdir -p $(MUTANT_BASE)/obj
	$(call verilate_in,$(REPO),$(MUTANT_BASE)/obj) > $(MUTANT_BASE)/build.log 2>&1 \
	  || (tail -40 $(MUTANT_BASE)/build.log; exit 1)
	$(MAKE) -C $(MUTANT_BASE)/obj -f Vbnt_iocb.mk -j $(JOBS) $(MUTANT_OPT) bnt_tb \
	  >> $(MUTANT_BASE)/build.log 2>&1 || (tail -40 $(MUTANT_BASE)/build.log; exit 1)
	cp $(MUTANT_BASE)/obj/bnt_tb $@

# parallel mutant builds share the base, so it is built once beforehand and never here
mutant:
	@test -n "$(SRC)" -a -n "$(OUT)" || { echo "mutant: set SRC and OUT"; exit 1; }
	@test -x $(MUTANT_BASE)/bnt_tb || { echo "mutant: no $(MUTANT_BASE)/bnt_tb, make mutant-base first"; exit 1; }
	rm -rf $(OUT)/obj $(OUT)/bnt_tb
	@mkdir -p $(OUT)/obj
	$(call verilate_in,$(SRC),$(OUT)/obj) > $(OUT)/build.log 2>&1 \
	  || (tail -40 $(OUT)/build.log; exit 1)
	$(PYTHON) $(REPO)/dv/mutants/reuse.py $(MUTANT_BASE)/obj $(OUT)/obj >> $(OUT)/build.log
	$(MAKE) -C $(OUT)/obj -f Vbnt_iocb.mk -j $(JOBS) $(MUTANT_OPT) bnt_tb \
	  >> $(OUT)/build.log 2>&1 || (tail -40 $(OUT)/build.log; exit 1)
	cp $(OUT)/obj/bnt_tb $(OUT)/bnt_tb

clean:
	rm -rf $(BUILD)
