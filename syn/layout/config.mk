# STN_LAYOUT_DESIGN names the top level, stn_top unless it is set, and its constraints syn/<top>.sdc
STN_LAYOUT_DESIGN     ?= stn_top
export DESIGN_NAME     = $(STN_LAYOUT_DESIGN)
export DESIGN_NICKNAME = $(STN_LAYOUT_DESIGN)
export PLATFORM        = asap7

# The netlist comes from synthesis (SYNTH_NETLIST_FILES on the command line)
export SDC_FILE        = $(realpath $(dir $(DESIGN_CONFIG))../$(DESIGN_NAME).sdc)

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_64x256.lib \
                         $(LIB_DIR)/fakeram7_256x256.lib \
                         $(LIB_DIR)/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# stn_top's reference band places 24 macros in a tight group, and global routing found
# too few tracks between them, so they keep a wider halo for the wires that cross.
ifeq ($(STN_LAYOUT_DESIGN),stn_top)
export MACRO_PLACE_HALO = 5 5
endif

# CORNERS
# The fakeram models have one corner only, so both corners read the same macro timing.
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     ?= 0.60

# HOLD
# Routing cost up to 18 ps of hold slack after the repair on estimated wires,
# so the repair aims 25 ps past zero.
export HOLD_SLACK_MARGIN = 25

# HIERARCHY
# A layout whose units were kept whole in synthesis is linked with its
# hierarchy, so its routed netlist can be proved unit by unit.
ifneq ($(strip $(STN_LAYOUT_KEEP)),)
export OPENROAD_HIERARCHICAL = 1
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
