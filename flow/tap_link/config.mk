# OpenROAD-flow-scripts settings for vc_tap_link on IHP SG13G2.
export DESIGN_NAME = vc_tap_link
export DESIGN_NICKNAME = vc_tap_link
export PLATFORM = ihp-sg13g2

# The block's file list, less comments and tool options.
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's://.*::' \
  $(PROJECT_ROOT)/rtl/tap_link/files.f | grep -v '^[[:space:]]*[-+]'))
export SDC_FILE = $(PROJECT_ROOT)/flow/tap_link/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# A few dozen cells: the die is set by the IHP power ring, which wants a core of
# 100 um or more, 20 um inside the die.
export DIE_AREA = 0 0 150 150
export CORE_AREA = 20 20 130 130
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
