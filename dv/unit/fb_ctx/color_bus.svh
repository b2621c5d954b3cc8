// the configuration copy as the register block gives it with the color fields (mode and the
// other planes' bases), read before the RTL so that the line unit sees the frame's mode
`ifndef FB_BUS_VH
`define FB_BUS_VH
`define FB_ENC_CFG_W(addr_w) (191 + 3 * (addr_w))
`define FB_DEC_CFG_W(addr_w) (34 + 3 * (addr_w))
`define FB_PKT_DESC_W 142
`define FB_SYM_W 60
`define FB_DLINE_W 42
`define FB_WORD_W(max_bits) (8 * (max_bits))
`endif
