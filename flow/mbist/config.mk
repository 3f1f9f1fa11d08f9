# OpenROAD-flow-scripts settings for vc_mbist on IHP SG13G2, with the 1024 x 32 SRAM macro.
export DESIGN_NAME = vc_mbist
export DESIGN_NICKNAME = vc_mbist
export PLATFORM = ihp-sg13g2

# The block's file list less comments, tool options and the macro's blackbox declaration: the
# flow takes the macro from the PDK's Liberty and LEF views below.
MBIST_MACRO = RM_IHPSG13_1P_1024x32_c2_bm_bist
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e 's://.*::' \
  $(PROJECT_ROOT)/rtl/mbist/files.f | grep -v '^[[:space:]]*[-+]' | grep -v '$(MBIST_MACRO)'))
export SDC_FILE = $(PROJECT_ROOT)/flow/mbist/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# The SRAM macro's views, straight from the PDK.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(MBIST_MACRO).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(MBIST_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(MBIST_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(MBIST_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(MBIST_MACRO).gds

# The macro is 416.64 x 336.46 um; the core leaves it a halo and the logic about half the rest.
# The IHP power ring sits 20 um inside the die.
export DIE_AREA = 0 0 760 640
export CORE_AREA = 20 20 740 620
export MACRO_PLACE_HALO = 20 20
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# Power grid: the platform's standard-cell grid plus Metal5 straps over the macro that join its
# Metal4 VDD!, VDDARRAY! and VSS! pins to the TopMetal1 stripes.
export PDN_TCL = $(PROJECT_ROOT)/flow/mbist/pdn.tcl

# Macro position (see the script).
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/flow/mbist/macro_placement.tcl
