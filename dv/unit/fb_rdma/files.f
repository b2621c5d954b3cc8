+incdir+rtl/include
rtl/fb_ram_1r1w.v
rtl/fb_ram_flops.v
rtl/fb_ram_macros.v
rtl/fb_ram_tile.v
rtl/fb_fifo.v
-f dv/models/sram_models.f
rtl/fb_rdma_seq.v
rtl/fb_rdma_burst.v
rtl/fb_rdma.v
rtl/fb_linebuf_banks.v
rtl/fb_linebuf.v
dv/checkers/fb_fifo_chk.sv
dv/checkers/fb_linebuf_chk.sv
dv/checkers/fb_rdma_chk.sv
