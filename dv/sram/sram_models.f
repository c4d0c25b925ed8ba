// =============================================================================
// sram_models.f  Simulation models of the two-port SRAM macros
// =============================================================================
dv/sram/cq_sram_2p_macro_model.sv
dv/sram/cq_sram_2p_row_check.sv
dv/sram/RM_IHPSG13_2P_64x22_c2.sv
dv/sram/RM_IHPSG13_2P_64x32_c2.sv
dv/sram/RM_IHPSG13_2P_256x8_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x8_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
dv/sram/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
