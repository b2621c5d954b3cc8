+incdir+../../../rtl/include
+incdir+.
../../tb/fb_tb_pkg.sv
tb_dlane_pkg.sv
../../../rtl/fb_ram_flops.v
../../../rtl/fb_ram_tile.v
../../../rtl/fb_ram_macros.v
../../../rtl/fb_ram_1r1w.v
../../../rtl/fb_range.v
../../../rtl/fb_maxval_copy.v
../../../rtl/fb_ksel.v
../../../rtl/fb_jtab.v
../../../rtl/fb_gradq.v
../../../rtl/fb_gradq_bound.v
../../../rtl/fb_gradq_sel.v
../../../rtl/fb_ctxupd.v
../../../rtl/fb_ctxmem.v
../../../rtl/fb_riupd.v
../../../rtl/fb_nearmul.v
../../../rtl/fb_nearrec.v
../../../rtl/fb_errunmap.v
../../../rtl/fb_dlane_fetch.v
../../../rtl/fb_dlane_above.v
../../../rtl/fb_dlane_nbr.v
../../../rtl/fb_dlane_row.v
../../../rtl/fb_dlane_kmem.v
../../../rtl/fb_dlane_fwd.v
../../../rtl/fb_dlane_code.v
../../../rtl/fb_dlane_rec.v
../../../rtl/fb_dlane_loop.v
../../../rtl/fb_dlane_run.v
../../../rtl/fb_dlane_ri.v
../../../rtl/fb_dlane_rint.v
../../../rtl/fb_dlane_line.v
../../../rtl/fb_dlane_seq.v
../../../rtl/fb_dlane_ctl.v
../../../rtl/fb_dlane.v
../../checkers/fb_dlane_chk.sv
../../checkers/fb_dlane_fwd_chk.sv
../../checkers/fb_dlane_kmem_chk.sv
../../checkers/fb_dlanecolor_fv_chk.sv
tb_dlane_lane.sv
tb_fb_dlane.sv
