-F tb.f
tb_top.sv
