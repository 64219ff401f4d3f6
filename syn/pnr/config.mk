# units are laid out one at a time: the make call names DESIGN_NAME and SYNTH_NETLIST_FILES
export PLATFORM = asap7
export DESIGN_NAME ?= bnt_buf
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))bnt_iocb_pnr.sdc

# macros of both blocks: the register file of the line buffer and the hold stores, and the
# feed handler's packet buffer RAM
MACROS = fakeregfile_128x64 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
ifeq ($(DESIGN_NAME),bnt_buf)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))bnt_buf_macros.tcl
endif
FEED_MACRO_UNITS = bnt_feed_buf_bank bnt_feed_seq_hold
ifneq ($(filter $(DESIGN_NAME),$(FEED_MACRO_UNITS)),)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))bnt_feed_macros.tcl
endif

# slow and fast corners; each macro has one Liberty file, used at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# worst slack at each corner, unrouted nets and worst paths, written beside the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl

# pins on every track of two layer pairs, because some units have over 3,000 ports on a small
# die. The units with macros keep every second track of M4 and M5 free for the macros' pins.
ifeq ($(filter $(DESIGN_NAME),bnt_buf $(FEED_MACRO_UNITS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# hold repair after the clock tree with a larger buffer budget
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
