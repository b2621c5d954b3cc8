[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include fb_range.v fb_maxval_copy.v fb_gradq.v fb_gradq_bound.v fb_gradq_sel.v fb_ksel.v fb_jtab.v fb_resid_table.v fb_resid_weigh.v fb_resid_reduce.v fb_resid_sum.v fb_nearq.v fb_modred.v fb_ctxupd.v fb_ctxthr.v fb_ctxbias.v fb_riupd.v fb_ram_flops.v fb_ram_macros.v fb_ram_tile.v fb_ram_1r1w.v fb_ctxmem.v fb_ctx_recon.v fb_ctx_fwd.v fb_ctx_loop.v fb_run_quot.v fb_run.v fb_ctx_seq.v fb_ctx_walk.v fb_ctx.v fb_ctxmem_ref.sv fb_ctxcolor_ref.sv fb_ctxcolor_fv.sv --top fb_ctxcolor_fv -G MAX_BITS=8
prep -top fb_ctxcolor_fv
flatten
cutpoint w:u_ctx.line_start w:u_ctx.line_comp w:u_ctx.ctx_clear w:u_ctx.clear_bits w:u_ctx.clear_near
cutpoint w:u_ctx.ctx_rd_en w:u_ctx.ctx_rd_row w:u_ctx.ctx_wr_en w:u_ctx.ctx_wr_bank w:u_ctx.ctx_wr_row w:u_ctx.ctx_wr_ctx
cutpoint w:u_ctx.ri_wr_en w:u_ctx.ri_wr_type w:u_ctx.ri_wr_a w:u_ctx.ri_wr_n w:u_ctx.ri_wr_nn
cutpoint w:u_ctx.run_index_wr_en w:u_ctx.run_index_wr
# the lane logic behind the cut drives nothing that is checked, so its registers are dropped
delete c:$driver$u_ctx.* c:u_ctx.u_walk.* %u c:$driver$u_ctx.g_run_saved.* c:$driver$u_ctx.u_ctxmem.* %u %d
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/fb_bus.vh ../../rtl/include/fb_bus.vh
rtl/include/fb_cfg.vh ../../rtl/include/fb_cfg.vh
rtl/include/fb_defs.vh ../../rtl/include/fb_defs.vh
rtl/include/fb_mod.vh ../../rtl/include/fb_mod.vh
rtl/include/fb_pkt.vh ../../rtl/include/fb_pkt.vh
rtl/include/fb_regs.vh ../../rtl/include/fb_regs.vh
rtl/include/fb_sym.vh ../../rtl/include/fb_sym.vh
rtl/include/fb_widths.vh ../../rtl/include/fb_widths.vh
rtl/include/fb_dec.vh ../../rtl/include/fb_dec.vh
../../rtl/fb_range.v
../../rtl/fb_maxval_copy.v
../../rtl/fb_gradq.v
../../rtl/fb_gradq_bound.v
../../rtl/fb_gradq_sel.v
../../rtl/fb_ksel.v
../../rtl/fb_jtab.v
../../rtl/fb_resid_table.v
../../rtl/fb_resid_weigh.v
../../rtl/fb_resid_reduce.v
../../rtl/fb_resid_sum.v
../../rtl/fb_nearq.v
../../rtl/fb_modred.v
../../rtl/fb_ctxupd.v
../../rtl/fb_ctxthr.v
../../rtl/fb_ctxbias.v
../../rtl/fb_riupd.v
../../rtl/fb_ram_flops.v
../../rtl/fb_ram_macros.v
../../rtl/fb_ram_tile.v
../../rtl/fb_ram_1r1w.v
../../rtl/fb_ctxmem.v
../../rtl/fb_ctx_recon.v
../../rtl/fb_ctx_fwd.v
../../rtl/fb_ctx_loop.v
../../rtl/fb_run_quot.v
../../rtl/fb_run.v
../../rtl/fb_ctx_seq.v
../../rtl/fb_ctx_walk.v
../../rtl/fb_ctx.v
fb_ctxmem_ref.sv
fb_ctxcolor_ref.sv
fb_ctxcolor_fv.sv
