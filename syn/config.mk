# OpenROAD flow settings for lrx_top on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM = asap7
export DESIGN_NAME = lrx_top
export DESIGN_NICKNAME = lrx_top

# Sources from the shipped file list, read with slang for the packages
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell sed -e 's/#.*//' -e 's|//.*||' $(RTL_DIR)/lrx_top.f))
export VERILOG_DEFINES = -D SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(SYN_DIR)/lrx_top.sdc

# RAM macros that the wrappers can choose
LRX_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_64x256 fakeram_256x64 fakeregfile_128x64 \
             fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LRX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LRX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The fakeram macros have no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# Timing at the slow corner, hold also at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
# The register files of the canceller carry a pin on every M4 track of one edge. With
# a 2 um halo the placer packed them in rows with 2 um channels in front of those
# pins, so we use the platform's 10 um, which also sizes the soft halo on the pin side.
export MACRO_PLACE_HALO = 10 10

# The placer does not align the macros with the M5 tracks, and every pin edge that a
# track crosses close to the macro edge left hundreds of router violations. The file
# fixes the placer's arrangement for these macros with each pin edge off the tracks.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_placement.tcl

# The reset port drives every register of the design on one net, which is buffered
# only by the electrical repair after global placement. Before that, its single
# driver has the load of tens of thousands of pins, so its paths show delays that no
# layout will have, and the setup repair of the floorplan and the timing-driven
# global placement would size and move cells for them. These two steps therefore
# time the data inputs only: the hooks take the reset port out of timing while they
# run and put it back before the step writes its constraints, so every later step
# and every report times the reset with the delays of syn/lrx_top.sdc.
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/reset_timed.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/reset_untimed.tcl
export POST_GLOBAL_PLACE_TCL = $(SYN_DIR)/reset_timed.tcl

# Sign-off figures per corner, port delays and routing state for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
