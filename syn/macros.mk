# SRAM MACROS
# Every macro that the RAM wrappers can pick, so a change of array size needs
# no edit here. A view that a build does not use is read and left alone.
SAL_MACROS := RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist

SAL_PDK_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SAL_SRAM = $(SAL_PDK_REF)/sg13g2_sram
SAL_MACRO_SLOW_LIBS = $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
SAL_MACRO_TYP_LIBS = $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
SAL_MACRO_FAST_LIBS = $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)
SAL_MACRO_LEFS = $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/lef/$(macro).lef)
SAL_MACRO_GDS = $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/gds/$(macro).gds)
