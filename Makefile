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
	$(foreach lib,$(3),read_liberty -lib $(lib);) \
	read_verilog $(1)/$(2).v; hierarchy -check -top $(2); flatten; \
	select -assert-none t:*_ASAP7_75t_R; check -assert; opt_clean; \
	write_verilog -noattr $(1)/$(2)_flat.v

# The feed handler's sizes are constants of its package, so its gate-level runs take the full
# size, 313,111 cells in make synth-feed.
FEED_GLS_MACROS := 14

# layout unit by unit at a reduced size, each unit taking the parameters it declares
PNR_UNITS := bnt_axi_in bnt_trk bnt_req bnt_ord bnt_snp bnt_buf bnt_rd bnt_csr
PNR_SIZE := NTRK=16 NCHAIN=4
PNR_CONFIG := syn/pnr/config.mk
PNR_REPORT := syn/pnr/report.py
PNR_OUT := $(BUILD)/pnr
PNR_CORES := 4
pnr_params = $(strip $(foreach p,$(PNR_SIZE),$(if $(shell grep -E 'parameter +int +$(word 1,$(subst =, ,$(p)))\b' rtl/$(1).sv),$(p))))

# The feed handler's sizes are constants of its package, so its layout is unit by unit at full
# size. The buffer and the sequencer are past 40,000 cells, and are laid out by their
# submodules: one bank of the buffer (four RAM macros), and the sequencer's hold store, timers
# and decision. bnt_feed_csr is past 40,000 cells too, but has no parameter or submodule to cut
# it by, and is laid out whole. bnt_feed_rx is laid out as line A.
FEED_PNR_UNITS := bnt_feed_rx bnt_feed_req bnt_feed_out bnt_feed_csr bnt_feed_buf_bank \
	bnt_feed_seq_hold bnt_feed_seq_timer bnt_feed_seq_decide
FEED_PNR_OUT := $(BUILD)/pnr-feed
feed_pnr_params =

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
	gls-smoke gls-reset gls-bridge gls-feed gls-feed-synth gls-feed-smoke \
	gls-feed-reset pnr-bridge pnr-feed mutants mutants-ci check-tools clean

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

# Each block's netlist runs GLS_TEST in its harness under Verilator, and leaves reset with every
# control output known in the simulator, from unknown values. Every check runs after a failure.
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-bridge || status=1; \
	$(MAKE) --no-print-directory gls-feed || status=1; \
	exit $$status

gls-bridge: gls-synth
	@status=0; \
	$(MAKE) --no-print-directory gls-smoke || status=1; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	exit $$status

gls-feed: gls-feed-synth
	@status=0; \
	$(MAKE) --no-print-directory gls-feed-smoke || status=1; \
	$(MAKE) --no-print-directory gls-feed-reset || status=1; \
	exit $$status

# the netlist's cells and macros: $(1) output folder, $(2) top, $(3) size, $(4) macro names,
# $(5) expected number of macros
define GLS_COUNT
	@cells=$$(awk '$$NF == "cells" {print $$1}' $(1)/cells.txt); \
	macros=$$(awk '$(foreach macro,$(4),$$NF == "$(macro)" ||) 0 {sum += $$1} END {print sum + 0}' $(1)/cells.txt); \
	echo "netlist $(1)/$(2).v at $(3): $${cells:-no} cells, $$macros macros ($(4))"; \
	[ -n "$$cells" ] || { echo "error: no cell count in $(1)/cells.txt" >&2; exit 1; }; \
	[ "$$macros" = "$(5)" ] || { echo "error: expected $(5) macros" >&2; exit 1; }
endef

# GLS_TEST on a netlist: $(1) output folder, $(2) top, $(3) macro libraries, $(4) macro models,
# $(5) harness folder, $(6) harness binary
define GLS_RUN_SMOKE
	@test -s $(1)/$(2).v || { echo "FAIL $(GLS_TEST) on the netlist: no $(1)/$(2).v"; exit 1; }
	TMPDIR=/tmp yosys -q -l $(1)/flatten.log -p '$(call GLS_FLATTEN,$(1),$(2),$(3))' > /dev/null \
	  || { tail -20 $(1)/flatten.log; exit 1; }
	@printf '%s\n' $(abspath $(4) $(1)/$(2)_flat.v) > $(1)/netlist.f.new; \
	if cmp -s $(1)/netlist.f.new $(1)/netlist.f; then rm $(1)/netlist.f.new; \
	else mv $(1)/netlist.f.new $(1)/netlist.f; fi
	$(MAKE) --no-print-directory -C $(5) build BUILD=$(abspath $(1))/tb \
	  RTL_LIST=$(abspath $(1))/netlist.f JOBS=$(GLS_JOBS) CXXOPT=$(GLS_CXXOPT)
	@log=$(1)/$(GLS_TEST).log; \
	start=$$(date +%s%N); \
	timeout $(GLS_LIMIT) $(1)/tb/$(6) --test $(GLS_TEST) --seed 1 > $$log 2>&1 && code=0 || code=$$?; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1 || true); \
	[ -n "$$line" ] || line="FAIL $(GLS_TEST) on the netlist: exit code $$code without a result line"; \
	echo "$$line, $$(( ($$(date +%s%N) - start) / 1000000 )) ms, log $$log"; \
	[ $$code -eq 0 ] && [ "$${line#PASS}" != "$$line" ]
endef

# reset from unknown values: $(1) output folder, $(2) top, $(3) sources ahead of the netlist,
# $(4) testbench file, $(5) testbench top
define GLS_RUN_RESET
	@test -s $(1)/$(2).v || { echo "FAIL $(5): no $(1)/$(2).v"; exit 1; }
	@log=$(1)/reset.log; \
	$(call GLS_XSIM,$(3) $(1)/$(2).v $(4),$(5),$$log) \
	  && code=0 || code=$$?; \
	grep -E ': (known|unknown) ' $$log || true; \
	line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1 || true); \
	[ -n "$$line" ] || line="FAIL $(5): exit code $$code without a result line"; \
	echo "$$line, log $$log"; \
	[ $$code -eq 0 ] && [ "$${line#PASS}" != "$$line" ]
endef

gls-synth:
	$(GLS_SYNTH)
	$(call GLS_COUNT,$(GLS_OUT),$(TOP),$(GLS_PARAMS),$(MACROS),$(GLS_MACROS))

gls-smoke:
	$(call GLS_RUN_SMOKE,$(GLS_OUT),$(TOP),$(MACRO_LIBS),$(MACRO_MODELS),dv/tb,bnt_tb)

gls-reset:
	$(call GLS_RUN_RESET,$(GLS_OUT),$(TOP),rtl/bnt_pkg.sv $(MACRO_MODELS),dv/gls/tb_gls_reset.sv,tb_gls_reset)

gls-feed-synth:
	$(FEED_GLS_SYNTH)
	$(call GLS_COUNT,$(FEED_GLS_OUT),$(FEED_TOP),full size,$(FEED_MACROS),$(FEED_GLS_MACROS))

gls-feed-smoke:
	$(call GLS_RUN_SMOKE,$(FEED_GLS_OUT),$(FEED_TOP),$(FEED_MACRO_LIBS),$(FEED_MACRO_MODELS),dv/feed/tb,feed_tb)

gls-feed-reset:
	$(call GLS_RUN_RESET,$(FEED_GLS_OUT),$(FEED_TOP),rtl/feed/bnt_feed_pkg.sv $(FEED_MACRO_MODELS),dv/gls/tb_gls_feed_reset.sv,tb_gls_feed_reset)

# every row of the mutant table, MUTANT_JOBS mutants at once with two compile jobs each

# both blocks, the feed handler also after a failure of the bridge
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-bridge || status=1; \
	$(MAKE) --no-print-directory pnr-feed || status=1; \
	exit $$status

pnr-bridge:
	@$(PNR)

pnr-feed:
	@$(FEED_PNR)

mutants:
	$(PYTHON) dv/mutants/run.py --update --jobs $(MUTANT_JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

check-tools:
	@$(CHECK_FLOW_TOOLS)

clean:
	rm -rf $(BUILD)
