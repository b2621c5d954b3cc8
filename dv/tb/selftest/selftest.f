-F ../tb.f
tb_selftest.sv
