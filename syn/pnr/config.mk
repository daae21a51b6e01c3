# Layout of one unit on ASAP7 with the stock flow. The unit, its netlist and
# its constraints come from the make variables PNR_UNIT, PNR_NETLIST and
# PNR_SDC.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM macros
#
# Every fakeram7 and fakeregfile macro is offered, and a unit uses those that
# its RAM wrappers pick.
PNR_MACROS = $(sort $(basename $(notdir $(wildcard \
  $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# The register files put some 200 signal pins on M4 along one long edge,
# next to the ends of their M4 supply pins. The halo stays at the platform's
# 10 um. Smaller halos left more router violations at these pins (nh_rob
# 3,476 at 2 um, nh_csr 1,545 at 6 um), before the pin columns were aligned.
export MACRO_PLACE_HALO = 10 10

# The register files are moved off the M5 tracks after macro placement, and
# M5 is blocked over the free M4 beside their pins after the PDN (reasons in
# the two scripts).
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))regfile_place.tcl
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))regfile_blockage.tcl

# The port budgets count from our earliest and latest flops once the clock
# tree stands (reasons in the script). Repair after global routing takes
# them in.
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))port_reference.tcl

# Corners
#
# The macros have one Liberty view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
#
# nh_cache is mostly RAM: 32 fakeram7_256x256 and 32 fakeram7_256x32 for the
# data and 32 fakeregfile_128x64 for the tags and LRU bits. With their 10 um
# halos they cover about 282,000 um2, so its core is sized for them at 35%,
# about 600 um square. At 20% (795 um) the clock tree reached the flops
# 780 to 890 ps late, and at 42% the macro placer packed the macros to one
# side and warned of about 107 wires too many between them.
ifeq ($(PNR_UNIT),nh_cache)
export CORE_UTILIZATION ?= 35
else
export CORE_UTILIZATION ?= 45
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pins
#
# Units such as nh_qmgr have over 5,000 ports, more than every second track
# of M4 and M5 holds around a die of their size, so pins take every track on
# two layers each way.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# nh_mshr's routed netlist is proved against that of synthesis register by
# register, and cones rebuilt by pin swaps left that proof open, so its timing
# repair keeps the pins as synthesis wired them
ifeq ($(PNR_UNIT),nh_mshr)
export SKIP_PIN_SWAP = 1
endif

# Hold is repaired with a small margin at both corners. nh_cache gets a
# larger one: its macros' read data reach flops whose clock comes up to
# 400 ps later, and routing took 15 ps off such a path after repair, which
# left it 5 ps short at WC with the margin of 10 ps.
ifeq ($(PNR_UNIT),nh_cache)
export HOLD_SLACK_MARGIN = 30
else
export HOLD_SLACK_MARGIN = 10
endif

# Sign-off figures for the report script
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
