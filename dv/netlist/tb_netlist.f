-F ../tb/tb.f
../tb/fb_rate_monitor.sv
../checkers/fb_rx_wait_chk.sv
../tb/tb_top.sv
