[tasks]
lanes1
lanes2
lanes4
lanes8
cover4

[options]
lanes1: mode prove
lanes1: depth 8
lanes2: mode prove
lanes2: depth 8
lanes4: mode prove
lanes4: depth 8
lanes8: mode prove
lanes8: depth 8
cover4: mode cover
cover4: depth 30

[engines]
smtbmc bitwuzla

[script]
lanes1: read_slang -I rtl/include fb_txmux.v fb_txmux_fv.sv --top fb_txmux_fv -G LANES=1
lanes2: read_slang -I rtl/include fb_txmux.v fb_txmux_fv.sv --top fb_txmux_fv -G LANES=2
lanes4: read_slang -I rtl/include fb_txmux.v fb_txmux_fv.sv --top fb_txmux_fv -G LANES=4
cover4: read_slang -I rtl/include fb_txmux.v fb_txmux_fv.sv --top fb_txmux_fv -G LANES=4
lanes8: read_slang -I rtl/include fb_txmux.v fb_txmux_fv.sv --top fb_txmux_fv -G LANES=8
prep -top fb_txmux_fv
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/fb_bus.vh ../../rtl/include/fb_bus.vh
rtl/include/fb_cfg.vh ../../rtl/include/fb_cfg.vh
rtl/include/fb_defs.vh ../../rtl/include/fb_defs.vh
rtl/include/fb_pkt.vh ../../rtl/include/fb_pkt.vh
rtl/include/fb_regs.vh ../../rtl/include/fb_regs.vh
rtl/include/fb_sym.vh ../../rtl/include/fb_sym.vh
rtl/include/fb_widths.vh ../../rtl/include/fb_widths.vh
../../rtl/fb_txmux.v
fb_txmux_fv.sv
