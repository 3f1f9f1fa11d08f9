# OpenROAD-flow-scripts settings for vestige-clamp on IHP SG13G2.
export DESIGN_NAME = vestige_clamp
export DESIGN_NICKNAME = vestige_clamp
export PLATFORM = ihp-sg13g2

# The file list every tool reads, less comments and tool options.
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's://.*::' \
  $(PROJECT_ROOT)/rtl/files.f | grep -v '^[[:space:]]*[-+]'))
export SDC_FILE = $(PROJECT_ROOT)/flow/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# The pad-side cell wrappers instantiate their IHP cells (specification, Persistence and pin
# control: Cells), which synthesis keeps as they are.
export VERILOG_DEFINES = -DVC_LIB_CELLS
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

export CORE_UTILIZATION = 35
# The IHP power ring sits 20 um inside the die.
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
export USE_FILL = 1
