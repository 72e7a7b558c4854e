# ============================================================================
# config.mk : flow settings of every Comrie-PSD layout block
# ============================================================================

# ============================================================================
# Block
# ============================================================================
# DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME are given per block by the
# caller, so one file serves every unit and the channel pair.
export PLATFORM         = asap7
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export SDC_FILE         = $(dir $(DESIGN_CONFIG))../cm_top.sdc

# ============================================================================
# Corners and libraries
# ============================================================================
export CORNER           = WC
export CORNERS          = WC BC

export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_64x25.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                          $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS  = $(LIB_DIR)/fakeram7_64x25.lib \
                          $(LIB_DIR)/fakeram7_256x32.lib \
                          $(LIB_DIR)/fakeram7_2048x39.lib \
                          $(LIB_DIR)/fakeregfile_32x46.lib \
                          $(LIB_DIR)/fakeregfile_64x64.lib \
                          $(LIB_DIR)/fakeregfile_128x64.lib \
                          $(LIB_DIR)/fakeram_256x64.lib

# The macros have one Liberty view, which serves both corners
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The fake macros have no layout of their own
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# The histogram is little more than two 166 um tall bin RAMs, which a square
# core sized by utilization is too short to hold
ifeq ($(DESIGN_NAME),cm_hist)
export CORE_ASPECT_RATIO = 2
endif

# The analyzer's history RAM is 167 um tall beside some 6,000 cells, so its
# core is three times as tall as it is wide
ifeq ($(DESIGN_NAME),cm_msr)
export CORE_ASPECT_RATIO = 3
endif

# The eight bin RAMs of the time-of-flight unit carry some 220 pins each on
# one edge, and where the macro placer left a pin edge beside a power strap
# the router could not reach the pins, so they are placed by hand
ifeq ($(DESIGN_NAME),cm_tof)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))cm_tof_macros.tcl
endif

# The same holds for the staging buffer of the record fabric
ifeq ($(DESIGN_NAME),cm_fab)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))cm_fab_macros.tcl
endif

# The holding slots take a hold buffer chain on each of some 4,500 pulse bits
# from the ports. At the shared utilization the core was 60 percent full
# with about half of them in.
ifeq ($(DESIGN_NAME),cm_arb)
export CORE_UTILIZATION = 25
endif

# Sample capture has 4,411 port bits around 450 um2 of cells, so its die is
# sized for the pins
ifeq ($(DESIGN_NAME),cm_adc)
export CORE_UTILIZATION = 12
endif

# The register file and the pair have thousands of ports, more than a die
# sized by utilization holds at every second track, so pins take every track.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Timing repair
# ============================================================================
export TNS_END_PERCENT    = 100
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN  = 20

# In the holding slots and in sample capture, hold repair from the ports
# stopped at the buffer cap of the stock flow with paths still failing, so
# these blocks repair hold once more after the clock tree
ifneq ($(filter $(DESIGN_NAME),cm_arb cm_adc),)
export POST_CTS_TCL       = $(dir $(DESIGN_CONFIG))hold_repair.tcl
endif

# ============================================================================
# Reports
# ============================================================================
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
