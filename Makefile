SHELL := bash
.SHELLFLAGS := -eo pipefail -c

TOP := bnt_iocb
RESET := i_rst_n
CLOCK := i_clk
RTL_F := rtl/bnt_iocb.f
SIM_F := rtl/bnt_iocb_sim.f
SDC := syn/bnt_iocb.sdc
BUILD := build
SMALL := NTRK=4 NCHAIN=2
PYTHON ?= python3
NPROC := $(shell nproc)
MUTANT_JOBS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))

# macros are cells in synthesis, and their models come from the simulation list alone
MACROS := fakeregfile_128x64
flist = $(if $(wildcard $(1)),$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(1)))
MACRO_MODELS = $(filter-out -f $(RTL_F) $(call flist,$(RTL_F)),$(call flist,$(SIM_F)))

# the feed handler, a block of its own with its own file lists. The constraints name only the
# clock and the reset, which both blocks share.
FEED_TOP := bnt_feed
FEED_F := rtl/feed/bnt_feed.f
FEED_SIM_F := rtl/feed/bnt_feed_sim.f
FEED_MACROS := fakeram7_256x256 fakeregfile_128x64
FEED_MACRO_MODELS = $(filter-out -f $(FEED_F) $(call flist,$(FEED_F)),$(call flist,$(FEED_SIM_F)))
# the bridge's unit testbenches, the ones make coverage measures
BRIDGE_UNITS := axi_split ord ord_props ord_small snp snp_props trk trk_small
# the feed handler's unit testbenches, measured with its harness list
FEED_UNITS := feed_buf feed_rx feed_seq feed_small

# asap7 slow corner
FLOW_HOME ?= /opt/orfs/flow
LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
# the platform has one register-file Liberty, which stands in for the slow corner
MACRO_LIBS := $(LIB_DIR)/fakeregfile_128x64.lib
FEED_MACRO_LIBS := $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(FEED_MACROS)))
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# gate-level runs at the size that is laid out, with the full buffer and its macros
GLS_PARAMS := NTRK=16 NCHAIN=4
GLS_MACROS := 9
GLS_THREADS := 2
# the netlist's model is some 50 MB of C++, which took 25 minutes to build at -O2; t_smoke
# runs in well under a second without
GLS_JOBS := 4
GLS_CXXOPT := -O0
GLS_TEST := t_smoke
GLS_LIMIT := 1800
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODEL_FILES := $(addprefix asap7sc7p5t_,$(addsuffix _RVT_TT_201020.v,AO INVBUF OA SIMPLE))
# Verilator had not elaborated the netlist with the platform's cell models after 13 minutes, so
# it runs the netlist as Yosys's gates, built from the cells' Liberty functions and flattened.
# The macros stay instances, of their model in rtl/sim.
GLS_FLATTEN = $(foreach lib,$(CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
	read_verilog $(GLS_OUT)/$(TOP).v; hierarchy -check -top $(TOP); flatten; \
	select -assert-none t:*_ASAP7_75t_R; check -assert; opt_clean; \
	write_verilog -noattr $(GLS_OUT)/$(TOP)_flat.v

# layout unit by unit at a reduced size, each unit taking the parameters it declares
PNR_UNITS := bnt_axi_in bnt_trk bnt_req bnt_ord bnt_snp bnt_buf bnt_rd bnt_csr
PNR_SIZE := NTRK=16 NCHAIN=4
PNR_CONFIG := syn/pnr/config.mk
PNR_REPORT := syn/pnr/report.py
PNR_OUT := $(BUILD)/pnr
PNR_CORES := 4
pnr_params = $(strip $(foreach p,$(PNR_SIZE),$(if $(shell grep -E 'parameter +int +$(word 1,$(subst =, ,$(p)))\b' rtl/$(1).sv),$(p))))

include tools/flow.mk

VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt \
	-f $(RTL_F) $(MACRO_MODELS)
SLANG = slang --quiet -Werror --top $(TOP) -f $(RTL_F) $(MACRO_MODELS)
FEED_VERILATOR_LINT = verilator --lint-only -Wall --top-module $(FEED_TOP) rtl/feed/lint_waivers.vlt \
	-f $(FEED_F) $(FEED_MACRO_MODELS)
FEED_SLANG = slang --quiet -Werror --top $(FEED_TOP) -f $(FEED_F) $(FEED_MACRO_MODELS)

.PHONY: lint lint-verilator lint-verilator-small lint-slang lint-slang-small lint-format \
	lint-feed-verilator lint-feed-slang elab-feed synth-feed \
	test test-sim coverage formal elab elab-full elab-small model synth pnr gls gls-synth \
	gls-smoke gls-reset mutants mutants-ci check-tools clean

lint: lint-verilator lint-verilator-small lint-slang lint-slang-small lint-feed-verilator \
	lint-feed-slang lint-format

lint-verilator:
	$(VERILATOR_LINT)

lint-verilator-small:
	$(VERILATOR_LINT) $(addprefix -G,$(SMALL))

lint-slang:
	$(SLANG)

lint-slang-small:
	$(SLANG) $(addprefix -G ,$(SMALL))

lint-feed-verilator:
	$(FEED_VERILATOR_LINT)

lint-feed-slang:
	$(FEED_SLANG)

lint-format:
	@status=0; \
	for file in $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.svh); do \
	  verible-verilog-format --verify $$file 2>/dev/null >/dev/null || { echo "$$file: not in Verible format"; status=1; }; \
	done; \
	exit $$status

# the unit testbenches and the harness run in Verilator and again in the second simulator
SIM2_ARGS = --sim2-unit '$(UNIT_SIM)' --sim2-verilate '$(VERILATE_SIM)'

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) $(SIM2_ARGS)

# the second simulator's runs of make test alone
test-sim:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --only '*@sim2' $(SIM2_ARGS)

# the test runs again with line and branch coverage and the cover points of dv/cover, reported
# even when a run fails, first for the bridge and then for the feed handler, each block in a
# folder of its own and against its own file list. It fails when either block is below 90% of
# its RTL's lines or branches after exclusions, or has a cover point never hit. The feed
# handler's part runs its whole default harness list. COVERAGE_FLAGS passes options such as
# --jobs to the runner.
COVERAGE_FLAGS ?=
FEED_COVERAGE := $(BUILD)/coverage/feed
coverage:
	rm -rf $(BUILD)/coverage/data $(FEED_COVERAGE)/data
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(BUILD)/coverage $(addprefix --only unit/,$(BRIDGE_UNITS)) \
	  --only tb --coverage $(BUILD)/coverage/data $(COVERAGE_FLAGS) || status=1; \
	$(PYTHON) dv/coverage.py --data $(BUILD)/coverage/data --out $(BUILD)/coverage \
	  --exclude dv/coverage_exclusions.txt --units $(BRIDGE_UNITS) || status=1; \
	$(PYTHON) dv/run_tests.py --build $(FEED_COVERAGE) $(addprefix --only unit/,$(FEED_UNITS)) \
	  --only feed --coverage $(FEED_COVERAGE)/data $(COVERAGE_FLAGS) || status=1; \
	$(PYTHON) dv/coverage.py --data $(FEED_COVERAGE)/data --out $(FEED_COVERAGE) \
	  --exclude dv/coverage_exclusions.txt --units $(FEED_UNITS) --rtl-list $(FEED_F) \
	  --tests dv/feed/tb/tests.list --prefix feedtb --cover dv/cover/bnt_feed_cov.sv || status=1; \
	exit $$status

# every SymbiYosys job in formal/ with all its tasks, one after another. A task that fails,
# times out or stays undecided fails the target. The feed handler's units take their sizes
# from its package, so its jobs read a copy with the smaller constants below, at a path that
# the job files name.
FEED_FORMAL_SIZE := SUB_CELLS=32 NUM_CH=2 SEQ_W=5 MSG_CNT_W=2 SESSION_W=1 HOLD_DEPTH=2 \
	SKEW_W=3 TIMEOUT_W=3 RETRY_W=1
formal:
	@mkdir -p $(BUILD)/formal; \
	$(PYTHON) formal/small_pkg.py rtl/feed/bnt_feed_pkg.sv build/formal/pkg/bnt_feed_pkg.sv \
	  $(FEED_FORMAL_SIZE) || exit 1; \
	status=0; \
	for job in formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  sby -f --sequential --prefix $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1 || status=1; \
	  grep -h 'DONE (' $(BUILD)/formal/$$name.log || { echo "$$job: no result, log $(BUILD)/formal/$$name.log"; status=1; }; \
	done; \
	exit $$status

elab: elab-full elab-small elab-feed

elab-full:
	$(call ELAB,)

elab-small:
	$(call ELAB,$(SMALL))

elab-feed:
	$(call ELAB,,$(FEED_TOP),$(FEED_F),$(FEED_MACRO_MODELS),$(FEED_MACROS))

model:
	$(MAKE) -C dv/model

synth:
	$(SYNTH)

# the feed handler at full size, reports in $(BUILD)/synth-feed
synth-feed:
	$(call SYNTH_BLOCK,$(FEED_TOP),$(FEED_F),$(FEED_MACRO_LIBS),$(BUILD)/synth-feed)

# the netlist at GLS_PARAMS runs GLS_TEST in the harness under Verilator, and leaves reset with
# every control output known in the simulator, from unknown values; both run after a failure
gls: gls-synth
	@status=0; \
	$(MAKE) --no-print-directory gls-smoke || status=1; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	exit $$status

gls-synth:
	$(GLS_SYNTH)
	@cells=$$(awk '$$NF == "cells" {print $$1}' $(GLS_OUT)/cells.txt); \
	macros=$$(awk '$$NF == "$(MACROS)" {print $$1}' $(GLS_OUT)/cells.txt); \
	echo "netlist $(GLS_OUT)/$(TOP).v at $(GLS_PARAMS): $${cells:-no} cells, $${macros:-no} $(MACROS)"; \
	[ -n "$$cells" ] || { echo "error: no cell count in $(GLS_OUT)/cells.txt" >&2; exit 1; }; \
	[ "$$macros" = "$(GLS_MACROS)" ] || { echo "error: expected $(GLS_MACROS) $(MACROS)" >&2; exit 1; }

gls-smoke:
	@test -s $(GLS_OUT)/$(TOP).v || { echo "FAIL $(GLS_TEST) on the netlist: no $(GLS_OUT)/$(TOP).v"; exit 1; }
	TMPDIR=/tmp yosys -q -l $(GLS_OUT)/flatten.log -p '$(GLS_FLATTEN)' > /dev/null \
	  || { tail -20 $(GLS_OUT)/flatten.log; exit 1; }
	@printf '%s\n' $(abspath $(MACRO_MODELS) $(GLS_OUT)/$(TOP)_flat.v) > $(GLS_OUT)/netlist.f.new; \
	if cmp -s $(GLS_OUT)/netlist.f.new $(GLS_OUT)/netlist.f; then rm $(GLS_OUT)/netlist.f.new; \
	else mv $(GLS_OUT)/netlist.f.new $(GLS_OUT)/netlist.f; fi
	$(MAKE) --no-print-directory -C dv/tb build BUILD=$(abspath $(GLS_OUT))/tb \
	  RTL_LIST=$(abspath $(GLS_OUT))/netlist.f JOBS=$(GLS_JOBS) CXXOPT=$(GLS_CXXOPT)
	@log=$(GLS_OUT)/$(GLS_TEST).log; \
	start=$$(date +%s%N); \
	timeout $(GLS_LIMIT) $(GLS_OUT)/tb/bnt_tb --test $(GLS_TEST) --seed 1 > $$log 2>&1 && code=0 || code=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1 || true); \
	[ -n "$$line" ] || line="FAIL $(GLS_TEST) on the netlist: exit code $$code without a result line"; \
	echo "$$line, $$(( ($$(date +%s%N) - start) / 1000000 )) ms, log $$log"; \
	[ $$code -eq 0 ] && [ "$${line#PASS}" != "$$line" ]

gls-reset:
	@test -s $(GLS_OUT)/$(TOP).v || { echo "FAIL tb_gls_reset: no $(GLS_OUT)/$(TOP).v"; exit 1; }
	@log=$(GLS_OUT)/reset.log; \
	$(call GLS_XSIM,rtl/bnt_pkg.sv $(MACRO_MODELS) $(GLS_OUT)/$(TOP).v dv/gls/tb_gls_reset.sv,tb_gls_reset,$$log) \
	  && code=0 || code=$$?; \
	grep -E ': (known|unknown) ' $$log || true; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1 || true); \
	[ -n "$$line" ] || line="FAIL tb_gls_reset: exit code $$code without a result line"; \
	echo "$$line, log $$log"; \
	[ $$code -eq 0 ] && [ "$${line#PASS}" != "$$line" ]

# every row of the mutant table, MUTANT_JOBS mutants at once with two compile jobs each

pnr:
	@$(PNR)

mutants:
	$(PYTHON) dv/mutants/run.py --update --jobs $(MUTANT_JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

check-tools:
	@$(CHECK_FLOW_TOOLS)

clean:
	rm -rf $(BUILD)
