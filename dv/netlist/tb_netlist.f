-F ../tb/tb.f
../tb/fb_rate_monitor.sv
../tb/tb_top.sv
