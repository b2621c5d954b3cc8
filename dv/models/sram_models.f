dv/models/fb_sram_2p_model.v
dv/models/RM_IHPSG13_2P_64x32_c2.v
dv/models/RM_IHPSG13_2P_256x8_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_256x16_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_512x8_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_512x16_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_1024x16_c2_bm_bist.v
dv/models/RM_IHPSG13_2P_1024x32_c2_bm_bist.v
