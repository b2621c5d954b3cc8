+incdir+../../../rtl/include
../../tb/fb_tb_pkg.sv
fb_ctx_model.sv
../../../rtl/fb_range.v
../../../rtl/fb_maxval_copy.v
../../../rtl/fb_gradq.v
../../../rtl/fb_gradq_bound.v
../../../rtl/fb_gradq_sel.v
../../../rtl/fb_ksel.v
../../../rtl/fb_jtab.v
../../../rtl/fb_resid_table.v
../../../rtl/fb_resid_weigh.v
../../../rtl/fb_resid_reduce.v
../../../rtl/fb_resid_sum.v
../../../rtl/fb_nearq.v
../../../rtl/fb_modred.v
../../../rtl/fb_ctxupd.v
../../../rtl/fb_ctxthr.v
../../../rtl/fb_ctxbias.v
../../../rtl/fb_riupd.v
../../../rtl/fb_ram_flops.v
../../../rtl/fb_ram_macros.v
../../../rtl/fb_ram_tile.v
../../../rtl/fb_ram_1r1w.v
../../../rtl/fb_ctxmem.v
../../../rtl/fb_ctx_recon.v
../../../rtl/fb_ctx_fwd.v
../../../rtl/fb_ctx_loop.v
../../../rtl/fb_run_quot.v
../../../rtl/fb_run.v
../../../rtl/fb_ctx_seq.v
../../../rtl/fb_ctx_walk.v
../../../rtl/fb_ctx.v
../../checkers/fb_ctxmem_chk.sv
../../checkers/fb_ctx_chk.sv
../../checkers/fb_run_chk.sv
../../checkers/fb_ctxmem_fv_chk.sv
../../checkers/fb_ctx_loop_fv_chk.sv
../../checkers/fb_ctxcolor_fv_chk.sv
tb_fb_ctx.sv
