module fb_ctx_chk #(
    parameter int MAX_BITS = 16,
    localparam int PX_STEPS = $clog2(MAX_BITS),
    localparam int PX_WEIGHTS_W = MAX_BITS * 5,
    localparam int PX_MULTIPLES_W = ((1 << PX_STEPS) - 1) * (5 + PX_STEPS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lb_line_valid_i,
    input logic lb_line_start_o,
    input logic lb_word_valid_i,
    input logic lb_word_ready_o,
    input logic lb_wr_en_o,
    input logic [7:0] lb_wr_mask_o,
    input logic lb_line_done_o,
    input logic ctx_sym_valid_o,
    input logic genc_sym_ready_i,
    input logic [59:0] ctx_sym_o,
    input logic ctx_px_valid_o,
    input logic pack_px_ready_i,
    input logic [3:0] ctx_px_count_o,
    input logic [8*MAX_BITS-1:0] ctx_px_data_o,
    input logic pack_half_free_i,
    input logic ctx_half_claim_o,
    input logic pack_line_done_i,
    input logic rate_near_req_o,
    input logic rate_near_parity_o,
    input logic rate_near_ack_i,
    input logic head_symbol,
    input logic eol_symbol,
    input logic loop_sym_valid,
    input logic run_sym_valid,
    input logic recon_valid,
    input logic fill_valid,
    input logic ri_recon_valid,
    input logic run_taken,
    input logic run_fast,
    input logic run_keep,
    input logic run_second,
    input logic [1:0] window_count_q,
    input logic advance,
    input logic issue,
    input logic [3:0] line_near,
    input logic [15:0] line_t1,
    input logic [MAX_BITS-1:0] line_maxval,
    input logic [4:0] line_maxval_res,
    input logic line_band,
    input logic [MAX_BITS-1:0] line_p0,
    input logic [4:0] walk_p0_res,
    input logic walk_take,
    input logic walk_push,
    input logic [PX_WEIGHTS_W-1:0] walk_src_weights,
    input logic [PX_MULTIPLES_W-1:0] walk_src_multiples,
    input logic [PX_WEIGHTS_W-1:0] walk_above_weights,
    input logic [PX_MULTIPLES_W-1:0] walk_above_multiples,
    input logic [3:0] walk_grad_near,
    input logic [15:0] walk_t1_copy,
    input logic p1_valid,
    input logic [39:0] loop_c_weights,
    input logic [62:0] loop_c_multiples,
    input logic [3:0] loop_bound_near,
    input logic l_valid,
    input logic [3:0] loop_near_copy,
    input logic [MAX_BITS-1:0] loop_maxval_copy,
    input logic [4:0] loop_maxval_res_copy,
    input logic run_start,
    input logic [2:0] walk_pos,
    input logic [2:0] walk_pos_src,
    input logic [2:0] walk_pos_above,
    input logic walk_ahead,
    input logic walk_ahead_src,
    input logic walk_ahead_above,
    input logic [3:0] run_scan_near,
    input logic [3:0] run_ri_near,
    input logic [MAX_BITS-1:0] run_maxval_copy,
    input logic run_swap,
    input logic run_busy,
    input logic run_index_wr_en,
    input logic seq_head,
    input logic seq_first_comp
);

  logic line_open;
  logic result_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open   <= 1'b0;
      result_open <= 1'b0;
    end else begin
      if (lb_line_start_o) line_open <= 1'b1;
      if (lb_line_done_o) begin
        line_open   <= 1'b0;
        result_open <= 1'b1;
      end
      if (pack_line_done_i) result_open <= 1'b0;
    end
  end

  // symbol handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ctx_sym_valid_o))
  else $error("ctx: unknown symbol valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_sym_valid_o && !genc_sym_ready_i |=> ctx_sym_valid_o && $stable(
      ctx_sym_o
  ))
  else $error("ctx: symbol dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_sym_valid_o |-> ctx_sym_o[59:57] <= 3'd6)
  else $error("ctx: unknown symbol type");

  // pixel handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ctx_px_valid_o))
  else $error("ctx: unknown pixel valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_px_valid_o && !pack_px_ready_i |=>
      ctx_px_valid_o && $stable(
      ctx_px_count_o
  ) && $stable(
      ctx_px_data_o
  ))
  else $error("ctx: pixels dropped or changed before they were taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_px_valid_o |-> ctx_px_count_o >= 4'd1 && ctx_px_count_o <= 4'd8)
  else $error("ctx: pixel count out of range");

  // line buffer side: one line at a time, words and writes only inside it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_line_start_o |-> lb_line_valid_i && !line_open)
  else $error("ctx: line started without a line, or inside one");
  // a line may start before the last result, but its line symbol waits for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_sym_valid_o && ctx_sym_o[59:57] == 3'd0 |-> !result_open)
  else $error("ctx: line symbol before the last line's result");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_start_o |=> !lb_line_start_o)
  else $error("ctx: line start is not a pulse");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_word_ready_o |-> line_open)
  else $error("ctx: word taken outside a line");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lb_wr_en_o |-> line_open && lb_wr_mask_o != 8'd0)
  else $error("ctx: write outside a line or with no pixel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_line_done_o |-> line_open)
  else $error("ctx: line done without a line");

  // packet half and NEAR
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_half_claim_o |-> $past(
      pack_half_free_i
  ))
  else $error("ctx: half claimed while none was free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_half_claim_o == lb_line_start_o)
  else $error("ctx: half claim apart from the line start");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_near_req_o && !rate_near_ack_i |=> rate_near_req_o && $stable(
      rate_near_parity_o
  ))
  else $error("ctx: NEAR request withdrawn");

  // one symbol and one pixel source a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {head_symbol, eol_symbol, loop_sym_valid, run_sym_valid}
  ))
  else $error("ctx: two symbol sources at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {recon_valid, fill_valid, ri_recon_valid}
  ))
  else $error("ctx: two pixel sources at once");
  // a run coded in the loop's own cycle stops at its first pixel
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_fast |-> run_taken && run_keep)
  else $error("ctx: fast run start that does not stop at its first pixel");
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance && run_fast);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_second |-> window_count_q == 2'd2)
  else $error("ctx: run word ahead without a full window");

  // the walker's copies of its pointer move with it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_pos_src == walk_pos && walk_pos_above == walk_pos && walk_ahead_src == walk_ahead &&
      walk_ahead_above == walk_ahead)
  else $error("ctx: copy of the walker's pointer differs from it");

  // the copies of the line constants have settled wherever they are read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> walk_grad_near == line_near && walk_t1_copy == line_t1)
  else $error("ctx: constant copy of the walker read before it settled");
  // residue of the constant row above a band's first line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && line_band |-> int'(walk_p0_res) == int'(line_p0) % (2 * int'(line_near) + 1))
  else $error("ctx: residue of the first pixel taken as the row above is wrong");

  // tables of the residue units, against the tables of the line's NEAR
  logic [PX_WEIGHTS_W-1:0] px_weights;
  logic [PX_MULTIPLES_W-1:0] px_multiples;
  logic [39:0] c_weights;
  logic [62:0] c_multiples;

  fb_resid_table #(
      .VALUE_W(MAX_BITS)
  ) u_px_table (
      .near_i(line_near),
      .weights_o(px_weights),
      .multiples_o(px_multiples)
  );

  fb_resid_table #(
      .VALUE_W(8),
      .SIGNED (1)
  ) u_c_table (
      .near_i(line_near),
      .weights_o(c_weights),
      .multiples_o(c_multiples)
  );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_take || walk_push |-> walk_src_weights == px_weights && walk_src_multiples == px_multiples &&
      walk_above_weights == px_weights && walk_above_multiples == px_multiples)
  else $error("ctx: word residues of the walker formed before their tables settled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p1_valid |-> loop_c_weights == c_weights && loop_c_multiples == c_multiples &&
      loop_bound_near == line_near)
  else $error("ctx: constant copy of the loop's first stage read before it settled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l_valid |-> loop_near_copy == line_near && loop_maxval_copy == line_maxval &&
      loop_maxval_res_copy == line_maxval_res)
  else $error("ctx: constant copy of the loop stage read before it settled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_start |-> run_scan_near == line_near && run_ri_near == line_near &&
      run_maxval_copy == line_maxval)
  else $error("ctx: constant copy of the run unit read before it settled");

  // a component's RUNindex is swapped into the store in the line head, before any run of the line
  a_run_index_swap_in_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_swap |-> seq_head && !run_busy && !run_index_wr_en)
  else $error("ctx: RUNindex swapped outside the line head or beside a run's write");

  // components 1 and 2 keep the NEAR of their stripe-line's component 0
  a_near_for_component_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $rose(rate_near_req_o) |-> $past(seq_first_comp))
  else $error("ctx: NEAR asked for a component-line other than component 0");

  c_run_index_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) run_swap);

endmodule

module fb_ctx_loop_chk #(
    parameter int MAX_BITS = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic [3:0] near_i,
    input logic u_valid_q,
    input logic u_step_down,
    input logic u_step_up,
    input logic [43:0] u_ctx_new,
    input logic [43:0] u_ctx_q,
    input logic [4:0] u_c_res_q,
    input logic l_regular,
    input logic l_valid_q,
    input logic p1_valid_q,
    input logic p1_first_q,
    input logic ra_load_i,
    input logic fast_i,
    input logic [12:0] select,
    input logic [8:0] level,
    input logic [MAX_BITS-1:0] ra_q,
    input logic [MAX_BITS-1:0] ra_bound_q,
    input logic [MAX_BITS-1:0] ra_run_q,
    input logic [MAX_BITS-1:0] l_ix_q,
    input logic [MAX_BITS-1:0] rx,
    input logic [4:0] rx_res,
    input logic hit_u,
    input logic hit_w
);

  function automatic int residue(input int value, input int modulus);
    int r = value % modulus;
    return (r < 0) ? r + modulus : r;
  endfunction

  // the compare-only C seen by the next pixel equals the full update
  logic [7:0] u_c_fast;
  assign u_c_fast = u_step_down ? u_ctx_q[36:29] - 8'd1 :
      (u_step_up ? u_ctx_q[36:29] + 8'd1 : u_ctx_q[36:29]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_valid_q |-> u_c_fast == u_ctx_new[36:29] && !(u_step_down && u_step_up))
  else $error("ctx loop: forwarded C differs from the update");

  // one candidate context and one q3 level, and the copies of Ra move together
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_valid_q |-> $onehot(select))
  else $error("ctx loop: candidate select is not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_valid_q |-> $onehot(level))
  else $error("ctx loop: q3 level is not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ra_bound_q == ra_q && ra_run_q == ra_q)
  else $error("ctx loop: copy of Ra differs from it");
  // the first pixel of a line loads Ra from the row above with nothing else writing it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && p1_valid_q && p1_first_q |-> !l_valid_q && !ra_load_i && !fast_i)
  else $error("ctx loop: first pixel of a line enters the loop stage behind another pixel");

  // residues carried through the loop
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_valid_q |-> int'(u_c_res_q) == residue(
      $signed(u_ctx_q[36:29]), 2 * near_i + 1
  ))
  else $error("ctx loop: residue of C is wrong");
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_regular |-> int'(rx_res) == residue(
      int'(rx), 2 * near_i + 1
  ))
  else $error("ctx loop: residue of the reconstruction is wrong");

  // every reconstruction lies within NEAR of its source
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l_regular |-> (int'(rx) - int'(l_ix_q) <= int'(near_i)) &&
      (int'(l_ix_q) - int'(rx) <= int'(near_i)))
  else $error("ctx loop: reconstruction outside NEAR");

  // forwarding cases that the tests must reach: a context halving in the update stage on the
  // cycle it is forwarded to the next pixel, and a hit on the write in flight
  c_halving_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance_i && l_regular && hit_u && u_ctx_q[43:37] == 7'd64);
  c_write_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance_i && l_regular && hit_w);

endmodule

bind fb_ctx fb_ctx_chk #(
    .MAX_BITS(MAX_BITS)
) u_ctx_chk (
    .run_second(u_walk.run_second),
    .window_count_q(u_walk.window_count_q),
    .walk_p0_res(u_walk.p0_res_q),
    .walk_take(u_walk.take),
    .walk_push(u_walk.push),
    .walk_src_weights(u_walk.src_weights_q),
    .walk_src_multiples(u_walk.src_multiples_q),
    .walk_above_weights(u_walk.above_weights_q),
    .walk_above_multiples(u_walk.above_multiples_q),
    .walk_grad_near(u_walk.grad_near_q),
    .walk_t1_copy(u_walk.grad_t1_q),
    .p1_valid(u_loop.p1_valid_q),
    .loop_c_weights(u_loop.res_weights_q),
    .loop_c_multiples(u_loop.res_multiples_q),
    .loop_bound_near(u_loop.bound_near_q),
    .l_valid(u_loop.l_valid_q),
    .loop_near_copy(u_loop.loop_near_q),
    .loop_maxval_copy(u_loop.loop_maxval),
    .loop_maxval_res_copy(u_loop.loop_maxval_res_q),
    .run_start(run_taken),
    .walk_pos(u_walk.pos_q),
    .walk_pos_src(u_walk.pos_src_q),
    .walk_pos_above(u_walk.pos_above_q),
    .walk_ahead(u_walk.ahead_q),
    .walk_ahead_src(u_walk.ahead_src_q),
    .walk_ahead_above(u_walk.ahead_above_q),
    .run_scan_near(u_run.scan_near_q),
    .run_ri_near(u_run.ri_near_q),
    .run_maxval_copy(u_run.ri_maxval),
    .run_swap(run_swap),
    .run_busy(run_busy),
    .run_index_wr_en(run_index_wr_en),
    .seq_head(seq_head),
    .seq_first_comp(u_seq.first_comp),
    .*
);
bind fb_ctx_loop fb_ctx_loop_chk #(.MAX_BITS(MAX_BITS)) u_loop_chk (.*);
