fb_tb_pkg.sv
fb_apb_master.sv
fb_axi_mem.sv
fb_lines_pacer.sv
fb_stream_sink.sv
fb_stream_source.sv
fb_watchdog.sv
fb_stream_coverage.sv
