-F tb.f
../checkers/fb_ctxstore_chk.sv
tb_top.sv
