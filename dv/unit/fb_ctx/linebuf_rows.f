+incdir+../../../rtl/include
../../tb/fb_tb_pkg.sv
../../models/fb_sram_2p_model.v
../../models/RM_IHPSG13_2P_64x32_c2.v
../../models/RM_IHPSG13_2P_256x8_c2_bm_bist.v
../../models/RM_IHPSG13_2P_256x16_c2_bm_bist.v
../../models/RM_IHPSG13_2P_256x32_c2_bm_bist.v
../../models/RM_IHPSG13_2P_512x8_c2_bm_bist.v
../../models/RM_IHPSG13_2P_512x16_c2_bm_bist.v
../../models/RM_IHPSG13_2P_512x32_c2_bm_bist.v
../../models/RM_IHPSG13_2P_1024x16_c2_bm_bist.v
../../models/RM_IHPSG13_2P_1024x32_c2_bm_bist.v
../../../rtl/fb_ram_flops.v
../../../rtl/fb_ram_tile.v
../../../rtl/fb_ram_macros.v
../../../rtl/fb_ram_1r1w.v
../../../rtl/fb_linebuf_banks.v
../../../rtl/fb_linebuf.v
../../checkers/fb_linebuf_chk.sv
tb_fb_linebuf_rows.sv
