+incdir+rtl/include
dv/tb/fb_tb_pkg.sv
rtl/fb_range.v
rtl/fb_ksel.v
rtl/fb_errmap.v
rtl/fb_genc.v
dv/checkers/fb_genc_chk.sv
dv/unit/fb_genc/tb_fb_genc.sv
