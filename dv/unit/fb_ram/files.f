+incdir+rtl/include
rtl/fb_ram_1r1w.v
rtl/fb_ram_flops.v
rtl/fb_ram_macros.v
rtl/fb_ram_tile.v
rtl/fb_fifo.v
-f dv/models/sram_models.f
dv/checkers/fb_fifo_chk.sv
dv/unit/fb_ram/ram_case.sv
dv/unit/fb_ram/fifo_case.sv
dv/unit/fb_ram/tb_fb_ram.sv
