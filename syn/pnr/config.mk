include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# The flow exports the platform folder only where it chooses the folder itself.
export PLATFORM_DIR

export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_TOP_PARAMS = $(EUF_PNR_PARAMS)

# FLOORPLAN
# The utilization is set low enough for the halos of the 36 macros and the channels between
# them.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# TIMING REPAIR
# Hold is padded to 20 ps at both corners so that routing and extraction do not undo it.
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(EUF_HOME)/syn/pnr/signoff.tcl
