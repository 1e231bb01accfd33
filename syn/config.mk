# DESIGN
# FLOW_VARIANT picks the build, large or small
export FLOW_VARIANT ?= small
export PLATFORM = asap7
export DESIGN_NAME = tmb_top
export DESIGN_NICKNAME = tmb

# SOURCES
# The build's file list, expanded through its nested lists. Paths in the lists count from the
# repository root, one folder above this one.
export VERILOG_FILES = $(addprefix $(DESIGN_DIR)/../,$(shell cd $(DESIGN_DIR)/.. && \
  expand() { while read -r word path; do \
    if [ "$$word" = "-f" ]; then expand < "$$path"; elif [ -n "$$word" ]; then echo "$$word"; fi; \
  done; }; expand < rtl/tmb_$(FLOW_VARIANT).f))
export VERILOG_DEFINES = -D TMB_RAM_MACROS
export SDC_FILE = $(DESIGN_DIR)/tmb_top.sdc

# MACROS
# Arrays over 4,096 bits are built from these, as the RAM wrappers choose by depth and width
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Setup is signed off at the slow corner and hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# TIMING REPAIR
# Hold is repaired to 20 ps above zero, a margin for the difference between the estimated wires of
# the repair and the routed, extracted ones
export HOLD_SLACK_MARGIN = 20

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_checks.tcl
