+incdir+rtl/include
rtl/fb_rst_sync.v
rtl/fb_ram_flops.v
rtl/fb_ram_tile.v
rtl/fb_ram_macros.v
rtl/fb_ram_1r1w.v
rtl/fb_fifo.v
rtl/fb_csr.v
rtl/fb_range.v
rtl/fb_maxval_copy.v
rtl/fb_jtab.v
rtl/fb_gradq.v
rtl/fb_gradq_bound.v
rtl/fb_gradq_sel.v
rtl/fb_ksel.v
rtl/fb_modred.v
rtl/fb_resid_table.v
rtl/fb_resid_weigh.v
rtl/fb_resid_reduce.v
rtl/fb_resid_sum.v
rtl/fb_nearq.v
rtl/fb_nearrec.v
rtl/fb_nearmul.v
rtl/fb_ctxupd.v
rtl/fb_ctxthr.v
rtl/fb_ctxbias.v
rtl/fb_riupd.v
rtl/fb_errmap.v
rtl/fb_errunmap.v
rtl/fb_ctxmem.v
rtl/fb_rdma_seq.v
rtl/fb_rdma_burst.v
rtl/fb_rdma.v
rtl/fb_linebuf_banks.v
rtl/fb_linebuf.v
rtl/fb_run_quot.v
rtl/fb_run.v
rtl/fb_ctx_recon.v
rtl/fb_ctx_fwd.v
rtl/fb_ctx_loop.v
rtl/fb_ctx_seq.v
rtl/fb_ctx_walk.v
rtl/fb_ctx.v
rtl/fb_genc.v
rtl/fb_crc32.v
rtl/fb_pack_coded.v
rtl/fb_pack_raw.v
rtl/fb_pack_header.v
rtl/fb_pack_read.v
rtl/fb_pack.v
rtl/fb_rate.v
rtl/fb_txmux.v
rtl/fb_enc_lane.v
rtl/fb_rxparse_lane.v
rtl/fb_rxparse.v
rtl/fb_dlane_fetch.v
rtl/fb_dlane_above.v
rtl/fb_dlane_nbr.v
rtl/fb_dlane_row.v
rtl/fb_dlane_kmem.v
rtl/fb_dlane_fwd.v
rtl/fb_dlane_code.v
rtl/fb_dlane_rec.v
rtl/fb_dlane_loop.v
rtl/fb_dlane_ri.v
rtl/fb_dlane_rint.v
rtl/fb_dlane_run.v
rtl/fb_dlane_owe.v
rtl/fb_dlane_line.v
rtl/fb_dlane_seq.v
rtl/fb_dlane_ctl.v
rtl/fb_dlane.v
rtl/fb_dec_lane.v
rtl/fb_wdma_setup.v
rtl/fb_wdma_pack.v
rtl/fb_wdma.v
rtl/fb_top.v
