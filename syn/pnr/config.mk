# units are laid out one at a time: the make call names DESIGN_NAME and SYNTH_NETLIST_FILES
export PLATFORM = asap7
export DESIGN_NAME ?= bnt_buf
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))bnt_iocb_pnr.sdc

# line buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
ifeq ($(DESIGN_NAME),bnt_buf)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))bnt_buf_macros.tcl
endif

# slow and fast corners; the macro has one Liberty file, used at both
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
# die. The line buffer keeps every second track of M4 and M5 free for its macros' pins.
ifneq ($(DESIGN_NAME),bnt_buf)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# hold repair after the clock tree with a larger buffer budget
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
