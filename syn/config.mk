export DESIGN_NAME ?= lh_psd_c
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell sed -n 's@^\(rtl/.*\.sv\)$$@$(LH_ROOT)/\1@p' $(LH_ROOT)/rtl/$(DESIGN_NAME).f)
export VERILOG_FILES += $(LH_ROOT)/rtl/prim/lh_sram_1p_tiles.sv $(LH_ROOT)/rtl/prim/lh_sram_2p_tiles.sv
export VERILOG_INCLUDE_DIRS = $(LH_ROOT)/rtl/include
export VERILOG_DEFINES = -D LH_SRAM_MACROS
export SDC_FILE = $(LH_ROOT)/syn/constraint.sdc

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
              RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
              RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist \
              RM_IHPSG13_2P_1024x16_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_512x16_c2_bm_bist RM_IHPSG13_2P_512x8_c2_bm_bist \
              RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_256x16_c2_bm_bist \
              RM_IHPSG13_2P_256x8_c2_bm_bist RM_IHPSG13_2P_64x32_c2
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_SLOW_LIBS = $(ADDITIONAL_LIBS)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export CORNERS = slow fast
export LIB_FILES = $(SLOW_LIB_FILES) $(ADDITIONAL_SLOW_LIBS)

# UNIT HIERARCHY
export SYNTH_CANONICALIZE_TCL = $(LH_ROOT)/syn/keep_units.tcl
