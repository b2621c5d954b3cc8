+incdir+rtl/include
dv/tb/fb_tb_pkg.sv
rtl/fb_errmap.v
rtl/fb_errunmap.v
dv/unit/fb_genc/tb_fb_errmap.sv
