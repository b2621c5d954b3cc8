module fb_csr_chk #(
    parameter int ENC_W = 2,
    parameter int DEC_W = 2,
    parameter int COLOR = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [11:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic pready_o,
    input logic pslverr_o,
    input logic enc_en_o,
    input logic dec_en_o,
    input logic enc_start_o,
    input logic dec_start_o,
    input logic enc_busy_i,
    input logic [ENC_W-1:0] enc_cfg_o,
    input logic [DEC_W-1:0] dec_cfg_o,
    input logic enc_frame_start_i,
    input logic dec_frame_start_i,
    input logic evt_cfg_err_i,
    input logic enc_cfg_ok_o,
    input logic [1:0] frame_mode_d,
    input logic [7:0] irq_status_q,
    input logic [7:0] irq_enable_q,
    input logic irq_o
);

  // from the second edge of a reset, since a simulation from a random start state sees the
  // asynchronous reset of the internal net only at the first clock edge
  logic reset_held = 1'b0;
  always @(posedge clk_i) reset_held <= !rst_ni;

  // apb slave
  a_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_held |-> !pready_o && !irq_o && !enc_en_o && !dec_en_o);

  a_error_in_access_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i && pready_o);

  a_zero_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> pready_o);

  // apb master rules, checked where the bus enters the block
  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i);

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ));

  // enables and start pulses
  // the encoder starts only from idle
  a_enc_start_on_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_start_o == (enc_en_o && !$past(
      enc_en_o
  ) && !$past(
      enc_busy_i
  )));

  c_enc_enable_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enc_en_o && !$past(enc_en_o) && $past(enc_busy_i));

  a_dec_start_on_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_start_o == (dec_en_o && !$past(
      dec_en_o
  )));

  a_cfg_err_disables :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_cfg_err_i |=> !enc_en_o);

  // applied copies change only at a frame start of their side
  a_enc_copy_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enc_frame_start_i |=> $stable(
      enc_cfg_o
  ));

  a_dec_copy_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec_frame_start_i |=> $stable(
      dec_cfg_o
  ));

  // interrupt is a level of the enabled status bits
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  // a frame of MODE 3, or of any color mode without color, never passes the check
  a_mode_three_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_cfg_ok_o |-> frame_mode_d != 2'd3);

  a_color_refused_without_color :
  assert property (@(posedge clk_i) disable iff (!rst_ni) COLOR == 0 && enc_cfg_ok_o |-> frame_mode_d == 2'd0);

  c_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o);

  c_cfg_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_cfg_err_i && enc_en_o);

endmodule

bind fb_csr fb_csr_chk #(
    .ENC_W($bits(enc_cfg_o)),
    .DEC_W($bits(dec_cfg_o)),
    .COLOR(COLOR)
) u_csr_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .paddr_i(paddr_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .pwdata_i(pwdata_i),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .enc_en_o(enc_en_o),
    .dec_en_o(dec_en_o),
    .enc_start_o(enc_start_o),
    .dec_start_o(dec_start_o),
    .enc_busy_i(enc_busy_i),
    .enc_cfg_o(enc_cfg_o),
    .dec_cfg_o(dec_cfg_o),
    .enc_frame_start_i(enc_frame_start_i),
    .dec_frame_start_i(dec_frame_start_i),
    .evt_cfg_err_i(evt_cfg_err_i),
    .enc_cfg_ok_o(enc_cfg_ok_o),
    .frame_mode_d(frame_mode_d),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_o(irq_o)
);
