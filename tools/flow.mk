# recipes of the in-house tools, called by the top-level Makefile

FLOW_TOOLS := gatesyn laypnr poppy eqcheck

CHECK_FLOW_TOOLS = for tool in $(FLOW_TOOLS); do \
	  command -v $$tool >/dev/null || { \
	    echo "error: $$tool is not on PATH. It comes with the machine image and has no package." >&2; \
	    exit 1; \
	  }; \
	done; \
	gatesyn --version; laypnr -version; poppy --version; eqcheck --version

# elaboration: no latch, loop, undriven or multiply driven net; $(1) holds parameters, and
# $(2) to $(5) the top, file list, macro models and macro names of a block other than the bridge
ELAB = gatesyn lint --top $(or $(2),$(TOP)) --rules chip --no-latches \
	$(addprefix --ours ,$(or $(4),$(MACRO_MODELS))) $(addprefix --blackbox ,$(or $(5),$(MACROS))) \
	$(addprefix -G ,$(1)) -f $(or $(3),$(RTL_F))

# synthesis and timing of a block: $(1) top, $(2) file list, $(3) macro libraries, $(4) output
# folder; the summary goes to stdout and the reports to the output folder. The summary of a run
# that synth.tcl failed after writing it, as on an untimed reset, is printed before the failure.
SYNTH_BLOCK = mkdir -p $(4) && rm -f $(4)/summary.txt && \
	status=0; \
	gatesyn tools/synth.tcl -top $(1) -f $(2) -sdc $(SDC) -reset $(RESET) \
	  -out $(4) -threads $(NPROC) $(foreach p,$(DONT_USE),-dont_use '$(p)') \
	  $(addprefix -lib ,$(CELL_LIBS) $(3)) > $(4)/synth.log 2>&1 || status=1; \
	if [ -f $(4)/summary.txt ]; then cat $(4)/summary.txt; fi; \
	grep -h 'FLOW-040' $(4)/synth.log | sed 's/^Note: \[FLOW-040\] /layout estimate: /' || true; \
	if [ $$status -ne 0 ]; then tail -20 $(4)/synth.log; exit 1; fi; \
	if grep -q 'SDC-002' $(4)/synth.log; then \
	  grep 'SDC-002' $(4)/synth.log; echo "error: a constraint was not applied" >&2; exit 1; \
	fi

SYNTH_OUT = $(BUILD)/synth
SYNTH = $(call SYNTH_BLOCK,$(TOP),$(RTL_F),$(MACRO_LIBS),$(SYNTH_OUT))

# synthesis for the gate-level runs, with the libraries and rules of make synth: $(1) top,
# $(2) parameters, $(3) macro libraries, $(4) file list, $(5) output folder; the netlist is
# $(5)/$(1).v
GLS_SYNTH_BLOCK = mkdir -p $(5) && \
	gatesyn --top $(1) $(addprefix -G ,$(2)) $(addprefix --lib ,$(CELL_LIBS) $(3)) \
	  --sdc $(SDC) --reset $(RESET) $(foreach p,$(DONT_USE),--dont-use '$(p)') --threads $(GLS_THREADS) \
	  --stat $(5)/cells.txt -o $(5)/$(1).v -f $(4) > $(5)/synth.log 2>&1 \
	  || { tail -20 $(5)/synth.log; exit 1; }; \
	grep -h '\[FLOW-040\]' $(5)/synth.log | sed 's/^Note: \[FLOW-040\] /synthesis: /'; \
	if grep -q 'SDC-002' $(5)/synth.log; then \
	  grep 'SDC-002' $(5)/synth.log; echo "error: a constraint was not applied" >&2; exit 1; \
	fi

GLS_OUT = $(BUILD)/gls
GLS_SYNTH = $(call GLS_SYNTH_BLOCK,$(TOP),$(GLS_PARAMS),$(MACRO_LIBS),$(RTL_F),$(GLS_OUT))
FEED_GLS_OUT = $(BUILD)/gls-feed
FEED_GLS_SYNTH = $(call GLS_SYNTH_BLOCK,$(FEED_TOP),,$(FEED_MACRO_LIBS),$(FEED_F),$(FEED_GLS_OUT))

# four-state run of a netlist from unknown values: the kit's cell models with their tables,
# paths and checks off; $(1) holds the sources, $(2) the top and $(3) the log
GLS_XSIM_MODELS = $(addprefix $(CELL_MODELS)/,$(CELL_MODEL_FILES) asap7sc7p5t_SEQ_RVT_TT_220101.v empty.v)
GLS_XSIM = poppy sim $(GLS_XSIM_MODELS) $(1) --top $(2) -nospecify --timescale 1ns/10ps > $(3) 2>&1

# the second simulator, for dv/run_tests.py: a unit testbench compiled and run in four states
# per seed (--sim2-unit), and the Verilator-compatible build of the harness (--sim2-verilate)
UNIT_SIM = poppy sim -f {files} --top {top} --seed {seed} +seed={seed}
VERILATE_SIM = poppy verilate

# layout and equivalence of each unit of a block, one after another, then the layout figures
# of all; any failure fails the recipe after the figures. $(1) units, $(2) output folder,
# $(3) file list, $(4) macro libraries, $(5) name of the function that gives a unit's
# parameters, $(6) label of the run time
EQ_BUDGET := 1800
PNR_ENV = PNR_OUT='$(2)' PNR_CONFIG='$(PNR_CONFIG)' PNR_CORES='$(PNR_CORES)' \
	FLOW_HOME='$(FLOW_HOME)' CELL_LIBS='$(CELL_LIBS)' MACRO_LIBS='$(4)' \
	DONT_USE='$(DONT_USE)' SDC='$(SDC)' RTL_F='$(3)' RESET='$(RESET)' CLOCK='$(CLOCK)' \
	EQ_BUDGET='$(EQ_BUDGET)'
PNR_BLOCK = start=$$SECONDS; status=0; mkdir -p $(2); \
	$(foreach unit,$(1),$(PNR_ENV) tools/pnr/unit.sh $(unit) '$(call $(5),$(unit))' || status=1;) \
	$(PYTHON) $(PNR_REPORT) $(addprefix $(2)/,$(1)) || status=1; \
	echo "$(6): $$((SECONDS - start)) s"; \
	exit $$status
PNR = $(call PNR_BLOCK,$(PNR_UNITS),$(PNR_OUT),$(RTL_F),$(MACRO_LIBS),pnr_params,pnr)
FEED_PNR = $(call PNR_BLOCK,$(FEED_PNR_UNITS),$(FEED_PNR_OUT),$(FEED_F),$(FEED_MACRO_LIBS),feed_pnr_params,pnr-feed)
