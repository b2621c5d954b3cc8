+incdir+../../../rtl/include
../../tb/fb_tb_pkg.sv
../../../rtl/fb_range.v
../../../rtl/fb_gradq.v
../../../rtl/fb_gradq_bound.v
../../../rtl/fb_gradq_sel.v
../../../rtl/fb_ksel.v
../../../rtl/fb_jtab.v
../../../rtl/fb_resid_table.v
../../../rtl/fb_resid_weigh.v
../../../rtl/fb_resid_reduce.v
../../../rtl/fb_resid_sum.v
../../formal/fb_resid_ref.sv
../../../rtl/fb_nearq.v
../../../rtl/fb_nearrec.v
../../../rtl/fb_nearmul.v
../../../rtl/fb_modred.v
../../../rtl/fb_ctxupd.v
../../../rtl/fb_ctxthr.v
../../../rtl/fb_ctxbias.v
../../../rtl/fb_riupd.v
../../../rtl/fb_ctx_recon.v
tb_fb_leaves.sv
