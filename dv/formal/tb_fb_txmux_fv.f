+incdir+rtl/include
rtl/fb_txmux.v
dv/checkers/fb_txmux_fv_chk.sv
dv/formal/tb_fb_txmux_fv.sv
