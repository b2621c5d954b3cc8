+incdir+rtl/include
-f dv/models/sram_models.f
dv/tb/fb_tb_pkg.sv
rtl/fb_ram_flops.v
rtl/fb_ram_tile.v
rtl/fb_ram_macros.v
rtl/fb_ram_1r1w.v
rtl/fb_fifo.v
rtl/fb_crc32.v
rtl/fb_pack_coded.v
rtl/fb_pack_raw.v
rtl/fb_pack_header.v
rtl/fb_pack_read.v
rtl/fb_pack.v
rtl/fb_txmux.v
dv/checkers/fb_fifo_chk.sv
dv/checkers/fb_pack_chk.sv
dv/checkers/fb_txmux_chk.sv
dv/unit/fb_pack/tb_fb_pack.sv
