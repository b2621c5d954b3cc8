+incdir+rtl/include
rtl/fb_rxparse.v
rtl/fb_rxparse_lane.v
rtl/fb_crc32.v
rtl/fb_ram_1r1w.v
rtl/fb_ram_flops.v
rtl/fb_ram_macros.v
rtl/fb_ram_tile.v
-f dv/models/sram_models.f
dv/checkers/fb_rxparse_chk.sv
dv/unit/fb_rxparse/tb_fb_rxparse.sv
