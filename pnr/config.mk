# Layout settings for ASAP7

# Select the block
# PNR_TOP, PNR_NETLIST and PNR_SDC come from the make target.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Time at both corners
# Setup and hold are judged at both corners.
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Summarize each corner
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl

# Bound the repair time
# A clock that is missed by far makes every repair pass run to its limit, so
# the last-gasp pass is left out.
export SKIP_LAST_GASP = 1
export TNS_END_PERCENT = 5

# Repair timing again on global route parasitics
# Without this pass, or with no setup margin in it, the link input registers
# missed setup at WC by a few picoseconds once their wires were known.
export SKIP_INCREMENTAL_REPAIR = 0
export SETUP_SLACK_MARGIN = 10

# Leave room for routed wires
# Hold is repaired before routing, and routed wires later shift the paths
# from link_rx by a few tens of picoseconds.
export HOLD_SLACK_MARGIN = 40
