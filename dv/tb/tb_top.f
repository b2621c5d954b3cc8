-F tb.f
fb_rate_monitor.sv
../checkers/fb_csr_chk.sv
../checkers/fb_rdma_chk.sv
../checkers/fb_linebuf_chk.sv
../checkers/fb_fifo_chk.sv
../checkers/fb_ctx_chk.sv
../checkers/fb_ctxmem_chk.sv
../checkers/fb_ctxmem_fv_chk.sv
../checkers/fb_ctx_loop_fv_chk.sv
../checkers/fb_ctxcolor_fv_chk.sv
../checkers/fb_run_chk.sv
../checkers/fb_genc_chk.sv
../checkers/fb_pack_chk.sv
../checkers/fb_txmux_chk.sv
../checkers/fb_txmux_fv_chk.sv
../checkers/fb_rxparse_chk.sv
../checkers/fb_rx_wait_chk.sv
../checkers/fb_dlane_chk.sv
../checkers/fb_dlane_fwd_chk.sv
../checkers/fb_dlane_kmem_chk.sv
../checkers/fb_dlanecolor_fv_chk.sv
../checkers/fb_wdma_chk.sv
../checkers/fb_rate_chk.sv
../checkers/fb_ctxstore_chk.sv
tb_top.sv
