// widths of buses that appear in port lists, where body localparams are not yet visible
`ifndef FB_BUS_VH
`define FB_BUS_VH
`define FB_ENC_CFG_W(addr_w) (191 + 3 * (addr_w))
`define FB_DEC_CFG_W(addr_w) (34 + 3 * (addr_w))
`define FB_PKT_DESC_W 148
`define FB_SYM_W 60
`define FB_DLINE_W 31
`define FB_DEC_TAG_W 2
`define FB_DEC_COPIES 4
`define FB_HEIGHT_W 12
`define FB_WORD_W(max_bits) (8 * (max_bits))
`endif
