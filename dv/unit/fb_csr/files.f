+incdir+rtl/include
rtl/fb_csr.v
dv/checkers/fb_csr_chk.sv
dv/unit/fb_csr/tb_fb_csr.sv
