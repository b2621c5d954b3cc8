[tasks]
prove
cover
xform
coverxform

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
xform: mode prove
xform: depth 4
coverxform: mode cover
coverxform: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I rtl/include fb_range.v fb_maxval_copy.v fb_resid_table.v fb_resid_weigh.v fb_resid_reduce.v fb_resid_sum.v fb_resid_ref.sv fb_gradq_bound.v fb_gradq_sel.v fb_nearq.v fb_modred.v fb_ctxbias.v fb_ctxthr.v fb_ctxupd.v fb_ctx_recon.v fb_ctx_fwd.v fb_ctx_loop.v fb_ctxloop_fv.sv --top fb_ctxloop_fv -G MAX_BITS=8
cover: read_slang -I rtl/include fb_range.v fb_maxval_copy.v fb_resid_table.v fb_resid_weigh.v fb_resid_reduce.v fb_resid_sum.v fb_resid_ref.sv fb_gradq_bound.v fb_gradq_sel.v fb_nearq.v fb_modred.v fb_ctxbias.v fb_ctxthr.v fb_ctxupd.v fb_ctx_recon.v fb_ctx_fwd.v fb_ctx_loop.v fb_ctxloop_fv.sv --top fb_ctxloop_fv -G MAX_BITS=8
xform: read_slang -I rtl/include fb_range.v fb_maxval_copy.v fb_resid_table.v fb_resid_weigh.v fb_resid_reduce.v fb_resid_sum.v fb_resid_ref.sv fb_gradq_bound.v fb_gradq_sel.v fb_nearq.v fb_modred.v fb_ctxbias.v fb_ctxthr.v fb_ctxupd.v fb_ctx_recon.v fb_ctx_fwd.v fb_ctx_loop.v fb_ctxloop_fv.sv --top fb_ctxloop_fv -G MAX_BITS=8 -G XFORM=1
coverxform: read_slang -I rtl/include fb_range.v fb_maxval_copy.v fb_resid_table.v fb_resid_weigh.v fb_resid_reduce.v fb_resid_sum.v fb_resid_ref.sv fb_gradq_bound.v fb_gradq_sel.v fb_nearq.v fb_modred.v fb_ctxbias.v fb_ctxthr.v fb_ctxupd.v fb_ctx_recon.v fb_ctx_fwd.v fb_ctx_loop.v fb_ctxloop_fv.sv --top fb_ctxloop_fv -G MAX_BITS=8 -G XFORM=1
prep -top fb_ctxloop_fv
flatten
cutpoint w:u_loop.err_scaled w:u_loop.rx w:u_loop.rx_res w:u_loop.u_fwd.quotient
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
../../rtl/fb_range.v
../../rtl/fb_maxval_copy.v
../../rtl/fb_resid_table.v
../../rtl/fb_resid_weigh.v
../../rtl/fb_resid_reduce.v
../../rtl/fb_resid_sum.v
fb_resid_ref.sv
../../rtl/fb_gradq_bound.v
../../rtl/fb_gradq_sel.v
../../rtl/fb_nearq.v
../../rtl/fb_modred.v
../../rtl/fb_ctxbias.v
../../rtl/fb_ctxthr.v
../../rtl/fb_ctxupd.v
../../rtl/fb_ctx_recon.v
../../rtl/fb_ctx_fwd.v
../../rtl/fb_ctx_loop.v
fb_ctxloop_fv.sv
