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

# macros are cells in synthesis, and their models come from the simulation list alone
MACROS := fakeregfile_128x64
flist = $(if $(wildcard $(1)),$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(1)))
MACRO_MODELS = $(filter-out -f $(RTL_F) $(call flist,$(RTL_F)),$(call flist,$(SIM_F)))

# asap7 slow corner
FLOW_HOME ?= /opt/orfs/flow
LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
# the platform has one register-file Liberty, which stands in for the slow corner
MACRO_LIBS := $(LIB_DIR)/fakeregfile_128x64.lib
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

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

.PHONY: lint lint-verilator lint-verilator-small lint-slang lint-slang-small lint-format \
	test test-sim coverage formal elab elab-full elab-small model synth pnr mutants mutants-ci check-tools \
	clean

lint: lint-verilator lint-verilator-small lint-slang lint-slang-small lint-format

lint-verilator:
	$(VERILATOR_LINT)

lint-verilator-small:
	$(VERILATOR_LINT) $(addprefix -G,$(SMALL))

lint-slang:
	$(SLANG)

lint-slang-small:
	$(SLANG) $(addprefix -G ,$(SMALL))

lint-format:
	@status=0; \
	for file in $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.svh); do \
	  verible-verilog-format --verify $$file 2>/dev/null >/dev/null || { echo "$$file: not in Verible format"; status=1; }; \
	done; \
	exit $$status

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)

test-sim:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/sim --only 'unit/*' --sim-cmd '$(UNIT_SIM)'

# the test runs again with line and branch coverage, reported even when a run fails
coverage:
	rm -rf $(BUILD)/coverage/data
	@status=0; \
	$(PYTHON) dv/run_tests.py --build $(BUILD)/coverage --only 'unit/*' --only tb \
	  --coverage $(BUILD)/coverage/data || status=1; \
	$(PYTHON) dv/coverage.py --data $(BUILD)/coverage/data --out $(BUILD)/coverage \
	  --exclude dv/coverage_exclusions.txt || status=1; \
	exit $$status

# every SymbiYosys job in formal/ with all its tasks, one after another. A task that fails,
# times out or stays undecided fails the target.
formal:
	@mkdir -p $(BUILD)/formal; \
	status=0; \
	for job in formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  sby -f --sequential --prefix $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1 || status=1; \
	  grep -h 'DONE (' $(BUILD)/formal/$$name.log || { echo "$$job: no result, log $(BUILD)/formal/$$name.log"; status=1; }; \
	done; \
	exit $$status

elab: elab-full elab-small

elab-full:
	$(call ELAB,)

elab-small:
	$(call ELAB,$(SMALL))

model:
	$(MAKE) -C dv/model

synth:
	$(SYNTH)

pnr:
	@$(PNR)

mutants:
	$(PYTHON) dv/mutants/run.py --update

mutants-ci:
	$(PYTHON) dv/mutants/run.py --enabled dv/mutants/enabled.txt

check-tools:
	@$(CHECK_FLOW_TOOLS)

clean:
	rm -rf $(BUILD)
