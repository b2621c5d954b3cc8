[tasks]
bits8
bits16
cover

[options]
bits8: mode prove
bits8: depth 4
bits16: mode prove
bits16: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
bits8: read_slang -I rtl/include fb_range.v fb_ram_flops.v fb_ram_tile.v fb_ram_macros.v fb_ram_1r1w.v fb_ctxmem.v fb_ctxmem_ref.sv fb_ctxmem_fv.sv --top fb_ctxmem_fv -G MAX_BITS=8
cover: read_slang -I rtl/include fb_range.v fb_ram_flops.v fb_ram_tile.v fb_ram_macros.v fb_ram_1r1w.v fb_ctxmem.v fb_ctxmem_ref.sv fb_ctxmem_fv.sv --top fb_ctxmem_fv -G MAX_BITS=8
bits16: read_slang -I rtl/include fb_range.v fb_ram_flops.v fb_ram_tile.v fb_ram_macros.v fb_ram_1r1w.v fb_ctxmem.v fb_ctxmem_ref.sv fb_ctxmem_fv.sv --top fb_ctxmem_fv -G MAX_BITS=16
prep -top fb_ctxmem_fv
opt -fast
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
../../rtl/fb_range.v
../../rtl/fb_ram_flops.v
../../rtl/fb_ram_tile.v
../../rtl/fb_ram_macros.v
../../rtl/fb_ram_1r1w.v
../../rtl/fb_ctxmem.v
fb_ctxmem_ref.sv
fb_ctxmem_fv.sv
