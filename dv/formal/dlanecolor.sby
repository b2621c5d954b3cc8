[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -f rtl/fb_rtl.f fb_ctxcolor_ref.sv fb_dlanecolor_ref.sv fb_dlanecolor_fv.sv --top fb_dlanecolor_fv -G MAX_BITS=8
prep -top fb_dlanecolor_fv
flatten
cutpoint w:u_dlane.line_start w:u_dlane.line_close
cutpoint w:u_dlane.line_comp_q w:u_dlane.line_color_q w:u_dlane.line_raw_q w:u_dlane.line_reset_q
cutpoint w:u_dlane.run_index_write w:u_dlane.run_index_next
# the lane logic behind the cut drives nothing that is checked, so it is dropped, registers kept for
# synthesis included
setattr -unset keep
opt_clean
# the J tables are ROMs, which the solver would otherwise leave free in the induction step
memory_map -rom-only
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl ../../rtl
fb_ctxcolor_ref.sv
fb_dlanecolor_ref.sv
fb_dlanecolor_fv.sv
