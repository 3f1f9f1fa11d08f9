# OpenROAD-flow-scripts settings for vc_rail_seq on IHP SG13G2.
export DESIGN_NAME = vc_rail_seq
export DESIGN_NICKNAME = vc_rail_seq
export PLATFORM = ihp-sg13g2

# The block's file list, less comments and tool options.
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's://.*::' \
  $(PROJECT_ROOT)/rtl/rail_seq/files.f | grep -v '^[[:space:]]*[-+]'))
export SDC_FILE = $(PROJECT_ROOT)/flow/rail_seq/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# About 900 flops, most of them the APB configuration registers: some 107,000 um2 of cells
# after synthesis, so a 500 um core is about 43% full. The IHP power ring sits 20 um inside
# the die.
export DIE_AREA = 0 0 540 540
export CORE_AREA = 20 20 520 520
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# Clock tree within the library's default fanout of 8: leaf clusters of at most 8 flops, and
# buffers along the H-tree branches so that the root does not drive every level-4 buffer.
export CTS_CLUSTER_SIZE = 8
export CTS_BUF_DISTANCE = 60
