+incdir+../../../rtl/include
../../tb/fb_tb_pkg.sv
../../../rtl/fb_range.v
../../../rtl/fb_ram_flops.v
../../../rtl/fb_ram_macros.v
../../../rtl/fb_ram_tile.v
../../../rtl/fb_ram_1r1w.v
../../../rtl/fb_ctxmem.v
../../checkers/fb_ctxmem_chk.sv
../../checkers/fb_ctxmem_fv_chk.sv
tb_fb_ctxmem.sv
