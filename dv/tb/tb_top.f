-F tb.f
../checkers/fb_rate_chk.sv
tb_top.sv
