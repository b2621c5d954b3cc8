// imports of the reference model used by this testbench; the argument of the NEAR setter is named
// near_value because one simulator turns an argument named near into broken C++
import "DPI-C" function int fbref_dpi_config(
  input int width,
  input int height,
  input int bits,
  input int lanes,
  input int t1,
  input int t2,
  input int t3,
  input int restart_lines,
  input int near_ceiling,
  input int lock_mask,
  input int frame_number
);
import "DPI-C" function void fbref_dpi_set_pixel(
  input int x,
  input int y,
  input int value
);
import "DPI-C" function void fbref_dpi_set_near(
  input int line,
  input int stripe,
  input int near_value
);
import "DPI-C" function int fbref_dpi_encode_frame();
import "DPI-C" function int fbref_dpi_packet_beats(input int packet);
import "DPI-C" function int fbref_dpi_beat_word(
  input int packet,
  input int beat,
  input int word
);
import "DPI-C" function int fbref_dpi_recon_pixel(
  input int x,
  input int y
);
import "DPI-C" function void fbref_dpi_rx_clear();
import "DPI-C" function void fbref_dpi_rx_beat(
  input int w0,
  input int w1,
  input int w2,
  input int w3,
  input int last
);
import "DPI-C" function int fbref_dpi_rx_decode(
  input int build_lanes,
  input int max_bits,
  input string ctxdump_path
);
import "DPI-C" function int fbref_dpi_dec_line_status(
  input int frame,
  input int line,
  input int stripe
);
import "DPI-C" function int fbref_dpi_counter(input int id);
`ifdef TB_COLOR
import "DPI-C" function int fbref_dpi_config_mode(input int mode);
import "DPI-C" function void fbref_dpi_set_sample(
  input int comp,
  input int x,
  input int y,
  input int value
);
import "DPI-C" function int fbref_dpi_recon_sample(
  input int comp,
  input int x,
  input int y
);
import "DPI-C" function int fbref_dpi_rx_decode_color(
  input int build_lanes,
  input int max_bits,
  input int build_color,
  input string ctxdump_path
);
import "DPI-C" function int fbref_dpi_dec_comp_line_status(
  input int frame,
  input int line,
  input int comp,
  input int stripe
);
`endif
