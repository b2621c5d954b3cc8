+incdir+rtl/include
dv/tb/fb_tb_pkg.sv
rtl/fb_rate.v
dv/checkers/fb_rate_chk.sv
dv/unit/fb_pack/tb_fb_rate.sv
