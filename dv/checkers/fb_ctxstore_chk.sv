package fb_ctxstore_pkg;

  `include "fb_defs.vh"

  localparam int CONTEXTS = CTX_BANKS * CTX_ROWS;

  // coding state of one lane's store
  class fb_ctxstore_state;
    bit [CONTEXTS-1:0] valid;
    logic [CTX_W-1:0] ctx[CONTEXTS];
    bit ri_valid[2];
    logic [CTX_A_W-1:0] ri_a[2];
    logic [CTX_N_W-1:0] ri_n[2];
    logic [CTX_N_W-1:0] ri_nn[2];
    logic [RUN_INDEX_W-1:0] run_index;
    time taken;

    function void reset();
      valid = '0;
      ri_valid[0] = 1'b0;
      ri_valid[1] = 1'b0;
      run_index = '0;
    endfunction

    // anything beyond the state that reset() leaves
    function bit holds_state();
      return valid != '0 || ri_valid[0] || ri_valid[1] || run_index != '0;
    endfunction

    function fb_ctxstore_state copy();
      copy = new();
      copy.valid = valid;
      copy.ctx = ctx;
      copy.ri_valid = ri_valid;
      copy.ri_a = ri_a;
      copy.ri_n = ri_n;
      copy.ri_nn = ri_nn;
      copy.run_index = run_index;
      copy.taken = $time;
    endfunction
  endclass

  function automatic int words(input string text);
    int count = 0;
    bit in_word = 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      bit space = text.getc(i) == " " || text.getc(i) == "\t" || text.getc(i) == "\n" || text.getc(i) == "\r";
      if (!space && !in_word) count++;
      in_word = !space;
    end
    return count;
  endfunction

  // one line of the model's dump: "ctx F S Y bank row valid A B C N", "ri F S Y type valid A N Nn",
  // "runindex F S Y value" or, in a color frame, "runindex F S Y r0 r1 r2", after the enc or dec prefix. Each kind is scanned with its own format, because one
  // simulator reports end of input for conversions left over.
  function automatic bit parse_dump_line(input string text, output string kind, output int frame, output int stripe,
                                         output int last_line, output int values[7]);
    string prefix;
    foreach (values[i]) values[i] = 0;
    frame = 0;
    stripe = 0;
    last_line = 0;
    if ($sscanf(text, "%s %s", prefix, kind) != 2) return 1'b0;
    if (kind == "ctx") begin
      return $sscanf(text, "%s %s %d %d %d %d %d %d %d %d %d %d", prefix, kind, frame, stripe, last_line,
                     values[0], values[1], values[2], values[3], values[4], values[5], values[6]) == 12;
    end
    if (kind == "ri") begin
      return $sscanf(text, "%s %s %d %d %d %d %d %d %d %d", prefix, kind, frame, stripe, last_line, values[0],
                     values[1], values[2], values[3], values[4]) == 10;
    end
    if (kind == "runindex" && words(text) == 8) begin
      // a color frame's line gives the RUNindex of components 0 to 2, and after component 2 of the band's
      // last line the store holds that of component 2
      if ($sscanf(text, "%s %s %d %d %d %d %d %d", prefix, kind, frame, stripe, last_line, values[1], values[2],
                  values[0]) != 8)
        return 1'b0;
      return 1'b1;
    end
    if (kind == "runindex") begin
      return $sscanf(text, "%s %s %d %d %d %d", prefix, kind, frame, stripe, last_line, values[0]) == 6;
    end
    return 1'b0;
  endfunction

  function automatic string context_text(input fb_ctxstore_state state, input int index);
    return $sformatf("valid %0b A %0d B %0d C %0d N %0d", state.valid[index], state.ctx[index][CTX_A_LSB+:CTX_A_W],
                     $signed(state.ctx[index][CTX_B_LSB+:CTX_B_W]), $signed(state.ctx[index][CTX_C_LSB+:CTX_C_W]),
                     state.ctx[index][CTX_N_LSB+:CTX_N_W]);
  endfunction

  // differences of two states in the model's terms: valid bits, and fields where valid
  function automatic int differences(input fb_ctxstore_state left, input fb_ctxstore_state right,
                                     inout string first[$]);
    int count = 0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (left.valid[index] != right.valid[index] ||
          (left.valid[index] && left.ctx[index] !== right.ctx[index])) begin
        count++;
        if (first.size() < 3) begin
          first.push_back($sformatf("context bank %0d row %0d: %s against %s", index % CTX_BANKS, index / CTX_BANKS,
                                    context_text(left, index), context_text(right, index)));
        end
      end
    end
    for (int ri_type = 0; ri_type < 2; ri_type++) begin
      if (left.ri_valid[ri_type] != right.ri_valid[ri_type] ||
          (left.ri_valid[ri_type] && {left.ri_a[ri_type], left.ri_n[ri_type], left.ri_nn[ri_type]} !==
           {right.ri_a[ri_type], right.ri_n[ri_type], right.ri_nn[ri_type]})) begin
        count++;
        if (first.size() < 3) begin
          first.push_back($sformatf(
                          "interruption context %0d: valid %0b A %0d N %0d Nn %0d against valid %0b A %0d N %0d Nn %0d",
                          ri_type, left.ri_valid[ri_type], left.ri_a[ri_type], left.ri_n[ri_type],
                          left.ri_nn[ri_type], right.ri_valid[ri_type], right.ri_a[ri_type], right.ri_n[ri_type],
                          right.ri_nn[ri_type]));
        end
      end
    end
    if (left.run_index !== right.run_index) begin
      count++;
      if (first.size() < 3) begin
        first.push_back($sformatf("RUNindex %0d against %0d", left.run_index, right.run_index));
      end
    end
    return count;
  endfunction

endpackage

// follows one store through its ports and takes its state at every context reset
module fb_ctxstore_probe #(
    parameter bit DECODER = 1'b0,
    parameter int LANE = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic wr_en_i,
    input logic [fb_ctxstore_pkg::CTX_BANK_W-1:0] wr_bank_i,
    input logic [fb_ctxstore_pkg::CTX_ROW_W-1:0] wr_row_i,
    input logic [fb_ctxstore_pkg::CTX_W-1:0] wr_ctx_i,
    input logic ri_wr_en_i,
    input logic ri_wr_type_i,
    input logic [fb_ctxstore_pkg::CTX_A_W-1:0] ri_wr_a_i,
    input logic [fb_ctxstore_pkg::CTX_N_W-1:0] ri_wr_n_i,
    input logic [fb_ctxstore_pkg::CTX_N_W-1:0] ri_wr_nn_i,
    input logic run_index_wr_en_i,
    input logic [fb_ctxstore_pkg::RUN_INDEX_W-1:0] run_index_i,
    input logic [2*fb_ctxstore_pkg::CTX_A_W-1:0] ri_a_o,
    input logic [2*fb_ctxstore_pkg::CTX_N_W-1:0] ri_n_o,
    input logic [2*fb_ctxstore_pkg::CTX_N_W-1:0] ri_nn_o,
    input logic [fb_ctxstore_pkg::RUN_INDEX_W-1:0] run_index_o,
    input logic [fb_ctxstore_pkg::CONTEXTS-1:0] valid_q
);

  import fb_ctxstore_pkg::*;

  fb_ctxstore_state live = new();
  fb_ctxstore_state resets[$];
  int unsigned writes_in_reset = 0;
  int unsigned tracking_errors = 0;

  // A write in the reset cycle still belongs to the old contents, so it is part of the state taken. A reset
  // that finds the store in its reset state is not recorded, because the two ends may reset once or twice
  // between a raw line and a band start, and a color encoder writes the next component's RUNindex, zero after
  // a reset, into the store between two such resets.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live.reset();
      resets.delete();
    end else begin
      int index;
      bit tracked;
      index = int'(wr_row_i) * CTX_BANKS + int'(wr_bank_i);
      tracked = live.valid == valid_q && live.run_index == run_index_o;
      for (int ri_type = 0; ri_type < 2; ri_type++) begin
        if (live.ri_valid[ri_type] && {live.ri_a[ri_type], live.ri_n[ri_type], live.ri_nn[ri_type]} !==
            {ri_a_o[ri_type*CTX_A_W+:CTX_A_W], ri_n_o[ri_type*CTX_N_W+:CTX_N_W],
             ri_nn_o[ri_type*CTX_N_W+:CTX_N_W]}) begin
          tracked = 1'b0;
        end
      end
      if (!tracked) begin
        tracking_errors++;
        if (tracking_errors <= 3) begin
          fb_tb_pkg::fail("ctxstore", $sformatf(
                          "%s lane %0d: valid bits, RUNindex or interruption contexts differ from the store's writes",
                          DECODER ? "decoder" : "encoder", LANE));
        end
      end
      // the state taken is the store's own, with the values of its regular contexts from its write port
      live.valid = valid_q;
      live.run_index = run_index_o;
      for (int ri_type = 0; ri_type < 2; ri_type++) begin
        live.ri_a[ri_type] = ri_a_o[ri_type*CTX_A_W+:CTX_A_W];
        live.ri_n[ri_type] = ri_n_o[ri_type*CTX_N_W+:CTX_N_W];
        live.ri_nn[ri_type] = ri_nn_o[ri_type*CTX_N_W+:CTX_N_W];
      end
      if (wr_en_i) begin
        live.valid[index] = 1'b1;
        live.ctx[index] = wr_ctx_i;
      end
      if (ri_wr_en_i) begin
        live.ri_valid[ri_wr_type_i] = 1'b1;
        live.ri_a[ri_wr_type_i] = ri_wr_a_i;
        live.ri_n[ri_wr_type_i] = ri_wr_n_i;
        live.ri_nn[ri_wr_type_i] = ri_wr_nn_i;
      end
      if (run_index_wr_en_i) live.run_index = run_index_i;
      if (clear_i) begin
        if (wr_en_i || ri_wr_en_i || run_index_wr_en_i) writes_in_reset++;
        if (live.holds_state()) resets.push_back(live.copy());
        live.reset();
      end
    end
  end

endmodule

// encoder and decoder stores of every lane compared at every band end, keyed by the packet headers
module fb_ctxstore_chk #(
    parameter int LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [127:0] tx_tdata_o,
    input logic tx_tlast_o,
    input logic tx_tvalid_o,
    input logic tx_tready_i
);

  import fb_ctxstore_pkg::*;

  // header beat 0 fields of the interface specification
  localparam int FRAME_LSB = 24;
  localparam int LINE_LSB = 40;
  localparam int STRIPE_LSB = 52;
  localparam int RAW_BIT = 55;
  localparam int BAND_BIT = 56;
  localparam int CTXRST_BIT = 57;
  localparam int COMP_LSB = 58;

  // a component-line of a color frame is a line of its own here, and grayscale lines are component 0
  typedef struct {
    int frame;
    int line;
    int comp;
    bit raw;
    bit band;
    bit reset;
  } line_t;

  line_t sent[LANES][$];
  bit in_packet;

  // header beat 0 of every transmitted packet
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet <= 1'b0;
      foreach (sent[i]) sent[i].delete();
    end else if (tx_tvalid_o && tx_tready_i) begin
      if (!in_packet) begin
        line_t header;
        int stripe;
        header.frame = int'(tx_tdata_o[FRAME_LSB+:16]);
        header.line = int'(tx_tdata_o[LINE_LSB+:12]);
        header.comp = int'(tx_tdata_o[COMP_LSB+:2]);
        stripe = int'(tx_tdata_o[STRIPE_LSB+:3]);
        header.raw = tx_tdata_o[RAW_BIT];
        header.band = tx_tdata_o[BAND_BIT];
        header.reset = tx_tdata_o[CTXRST_BIT];
        if (stripe < LANES) sent[stripe].push_back(header);
      end
      in_packet <= !tx_tlast_o;
    end
  end

  fb_ctxstore_state enc_live[LANES];
  fb_ctxstore_state dec_live[LANES];
  fb_ctxstore_state enc_resets[LANES][$];
  fb_ctxstore_state dec_resets[LANES][$];
  int unsigned writes_in_reset[LANES];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      fb_ctxstore_probe #(
          .DECODER(1'b0),
          .LANE(lane)
      ) u_enc (
          .clk_i(clk_i),
          .rst_ni(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.rst_ni),
          .clear_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.clear_i),
          .wr_en_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.wr_en_i),
          .wr_bank_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.wr_bank_i),
          .wr_row_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.wr_row_i),
          .wr_ctx_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.wr_ctx_i),
          .ri_wr_en_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_wr_en_i),
          .ri_wr_type_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_wr_type_i),
          .ri_wr_a_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_wr_a_i),
          .ri_wr_n_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_wr_n_i),
          .ri_wr_nn_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_wr_nn_i),
          .run_index_wr_en_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.run_index_wr_en_i),
          .run_index_i(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.run_index_i),
          .ri_a_o(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_a_o),
          .ri_n_o(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_n_o),
          .ri_nn_o(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.ri_nn_o),
          .run_index_o(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.run_index_o),
          .valid_q(g_enc[lane].u_enc_lane.u_ctx.u_ctxmem.valid_q)
      );

      fb_ctxstore_probe #(
          .DECODER(1'b1),
          .LANE(lane)
      ) u_dec (
          .clk_i(clk_i),
          .rst_ni(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.rst_ni),
          .clear_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.clear_i),
          .wr_en_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.wr_en_i),
          .wr_bank_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.wr_bank_i),
          .wr_row_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.wr_row_i),
          .wr_ctx_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.wr_ctx_i),
          .ri_wr_en_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_wr_en_i),
          .ri_wr_type_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_wr_type_i),
          .ri_wr_a_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_wr_a_i),
          .ri_wr_n_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_wr_n_i),
          .ri_wr_nn_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_wr_nn_i),
          .run_index_wr_en_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.run_index_wr_en_i),
          .run_index_i(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.run_index_i),
          .ri_a_o(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_a_o),
          .ri_n_o(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_n_o),
          .ri_nn_o(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.ri_nn_o),
          .run_index_o(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.run_index_o),
          .valid_q(g_dec[lane].u_dec_lane.u_dlane.u_fwd.u_ctxmem.valid_q)
      );

      // the lane's records are handed to the final check through arrays indexed by lane
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          enc_resets[lane].delete();
          dec_resets[lane].delete();
        end else begin
          while (u_enc.resets.size() != 0) enc_resets[lane].push_back(u_enc.resets.pop_front());
          while (u_dec.resets.size() != 0) dec_resets[lane].push_back(u_dec.resets.pop_front());
        end
        enc_live[lane] = u_enc.live;
        dec_live[lane] = u_dec.live;
        writes_in_reset[lane] = u_enc.writes_in_reset + u_dec.writes_in_reset;
      end
    end
  endgenerate

  // states of one side at its band ends, keyed by frame, stripe and the band's last line
  typedef fb_ctxstore_state state_map_t[string];

  function automatic string band_key(input int frame, input int stripe, input int last_line);
    return $sformatf("%0d/%0d/%0d", frame, stripe, last_line);
  endfunction

  // model dump: states by band, false when the file cannot be read
  function automatic bit load_dump(input string path, inout state_map_t states);
    int fd;
    string text;
    int lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(text, fd) > 0) begin
      string kind;
      string key;
      int frame;
      int stripe;
      int last_line;
      int values[7];
      fb_ctxstore_state state;
      if (text.len() <= 1) continue;
      if (!parse_dump_line(text, kind, frame, stripe, last_line, values)) begin
        fb_tb_pkg::fail("ctxstore", {"unreadable line in ", path, ": ", text});
        continue;
      end
      lines++;
      key = band_key(frame, stripe, last_line);
      if (!states.exists(key)) begin
        states[key] = new();
        states[key].reset();
      end
      state = states[key];
      if (kind == "ctx") begin
        int index;
        index = values[1] * CTX_BANKS + values[0];
        state.valid[index] = values[2] != 0;
        state.ctx[index][CTX_A_LSB+:CTX_A_W] = values[3];
        state.ctx[index][CTX_B_LSB+:CTX_B_W] = values[4];
        state.ctx[index][CTX_C_LSB+:CTX_C_W] = values[5];
        state.ctx[index][CTX_N_LSB+:CTX_N_W] = values[6];
      end else if (kind == "ri") begin
        state.ri_valid[values[0]&1] = values[1] != 0;
        state.ri_a[values[0]&1] = values[2];
        state.ri_n[values[0]&1] = values[3];
        state.ri_nn[values[0]&1] = values[4];
      end else begin
        state.run_index = values[0];
      end
    end
    $fclose(fd);
    if (lines == 0) fb_tb_pkg::fail("ctxstore", {"empty dump ", path});
    return 1'b1;
  endfunction

  function automatic string line_key(input int frame, input int stripe, input int line, input int comp);
    return $sformatf("%0d/%0d/%0d/%0d", frame, stripe, line, comp);
  endfunction

  // decoded stripe-lines from the model's lines file, absent when every line was decoded. A color frame's
  // records carry the component as a sixth field
  function automatic bit load_decoded(input string path, inout bit decoded[string]);
    int fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(text, fd) > 0) begin
      int frame;
      int line;
      int stripe;
      int near;
      int status;
      int comp;
      int fields;
      if (text.len() <= 1) continue;
      comp = 0;
      // each width is scanned with its own format, as for the dump
      if (words(text) == 6) fields = $sscanf(text, "%d %d %d %d %d %d", frame, line, stripe, near, status, comp) - 1;
      else fields = $sscanf(text, "%d %d %d %d %d", frame, line, stripe, near, status);
      if (fields != 5) begin
        fb_tb_pkg::fail("ctxstore", {"unreadable line in ", path, ": ", text});
        continue;
      end
      decoded[line_key(frame, stripe, line, comp)] = status == 0;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Band ends of one side. The encoder writes on every line, raw lines included, and the decoder on the coded
  // lines that it decodes. A recorded reset therefore falls before every line with CTXRST that the side
  // decodes and that follows a write. A band's state is the first recorded reset after its last line, or the
  // store's state at the end when none followed.
  function automatic void band_ends(input string side, input int stripe, input bit encoder, input bit all_decoded,
                                    input line_t lines[$], input bit decoded[string],
                                    input fb_ctxstore_state resets[$], input fb_ctxstore_state live,
                                    inout state_map_t ends, inout int unsigned partial, inout int unsigned raw_ends);
    bit done[$];
    int reset_lines[$];
    int next_reset = 0;
    bit whole = 1'b1;
    bit written = 1'b0;
    foreach (lines[i]) begin
      string key;
      key = line_key(lines[i].frame, stripe, lines[i].line, lines[i].comp);
      done.push_back(all_decoded || (decoded.exists(key) && decoded[key]));
      if (lines[i].reset && done[i]) begin
        if (written) reset_lines.push_back(i);
        written = 1'b0;
      end
      if (done[i] && (encoder || !lines[i].raw)) written = 1'b1;
    end
    // the reset after a raw last line may come before the test ends
    if (written && lines.size() != 0 && lines[lines.size()-1].raw && resets.size() == reset_lines.size() + 1) begin
      reset_lines.push_back(lines.size());
    end
    if (resets.size() != reset_lines.size()) begin
      fb_tb_pkg::fail("ctxstore", $sformatf(
                      "%s lane %0d reset its written contexts %0d times, %0d resets expected from the lines sent",
                      side, stripe, resets.size(), reset_lines.size()));
      return;
    end
    // a band ends before the component 0 of a band's first line, the only band start that a color frame has
    foreach (lines[i]) begin
      if (lines[i].band && lines[i].comp == 0) whole = 1'b1;
      whole = whole && done[i];
      if (i == lines.size() - 1 || (lines[i+1].band && lines[i+1].comp == 0)) begin
        while (next_reset < reset_lines.size() && reset_lines[next_reset] <= i) next_reset++;
        if (!whole) begin
          partial++;
        end else if (lines[i].raw) begin
          raw_ends++;
        end else begin
          ends[band_key(lines[i].frame, stripe, lines[i].line)] =
              next_reset < resets.size() ? resets[next_reset] : live;
        end
      end
    end
  endfunction

  function automatic void compare(input string what, input string key, input fb_ctxstore_state left,
                                  input fb_ctxstore_state right, inout int unsigned compared);
    string first[$];
    int count;
    count = differences(left, right, first);
    compared++;
    if (count != 0) begin
      fb_tb_pkg::fail("ctxstore", $sformatf("band %s (frame/stripe/last line), %s: %0d differences, first: %s", key,
                                            what, count, first[0]));
      for (int i = 1; i < first.size(); i++) $display("  %s", first[i]);
    end
  endfunction

  // the testbench raises check_request at the end of a test that runs both sides and waits for check_done
  bit check_request = 1'b0;
  bit check_done = 1'b0;

  always @(posedge check_request) begin
    check_end();
    check_done = 1'b1;
  end

  function automatic void check_end();
    state_map_t enc_model;
    state_map_t dec_model;
    bit decoded[string];
    bit have_enc_model;
    bit have_dec_model;
    bit all_decoded;
    string path;
    int unsigned compared = 0;
    int unsigned model_compared = 0;
    int unsigned partial = 0;
    int unsigned raw_ends = 0;
    int unsigned writes_total = 0;
    int unsigned coded_ends = 0;
    string model_text = "";

    have_enc_model = $value$plusargs("ctx_enc=%s", path) && load_dump(path, enc_model);
    if (path != "" && !have_enc_model) fb_tb_pkg::fail("ctxstore", {"cannot read ", path});
    path = "";
    have_dec_model = $value$plusargs("ctx_dec=%s", path) && load_dump(path, dec_model);
    if (path != "" && !have_dec_model) fb_tb_pkg::fail("ctxstore", {"cannot read ", path});
    path = "";
    all_decoded = !($value$plusargs("ctx_lines=%s", path) && load_decoded(path, decoded));
    if (path != "" && all_decoded) fb_tb_pkg::fail("ctxstore", {"cannot read ", path});

    for (int stripe = 0; stripe < LANES; stripe++) begin
      state_map_t enc_ends;
      state_map_t dec_ends;
      int unsigned enc_partial = 0;
      int unsigned dec_partial = 0;
      int unsigned enc_raw = 0;
      int unsigned dec_raw = 0;
      if (enc_live[stripe] == null || dec_live[stripe] == null || sent[stripe].size() == 0) begin
        fb_tb_pkg::fail("ctxstore", $sformatf("lane %0d: no store was followed or no line was sent", stripe));
        continue;
      end
      band_ends("encoder", stripe, 1'b1, 1'b1, sent[stripe], decoded, enc_resets[stripe], enc_live[stripe],
                enc_ends, enc_partial, enc_raw);
      band_ends("decoder", stripe, 1'b0, all_decoded, sent[stripe], decoded, dec_resets[stripe], dec_live[stripe],
                dec_ends, dec_partial, dec_raw);
      raw_ends += enc_raw;
      coded_ends += enc_ends.size();
      partial += dec_partial;
      foreach (enc_ends[key]) begin
        if (dec_ends.exists(key)) begin
          compare("encoder against decoder", key, enc_ends[key], dec_ends[key], compared);
        end else if (all_decoded) begin
          fb_tb_pkg::fail("ctxstore", {"band ", key, " ended in the encoder but not in the decoder"});
        end
        if (have_enc_model) begin
          if (enc_model.exists(key)) begin
            compare("encoder against the model", key, enc_ends[key], enc_model[key], model_compared);
          end else begin
            fb_tb_pkg::fail("ctxstore", {"band ", key, " is missing from the model's encoder dump"});
          end
        end
      end
      foreach (dec_ends[key]) begin
        if (!enc_ends.exists(key)) begin
          fb_tb_pkg::fail("ctxstore", {"band ", key, " ended in the decoder but not in the encoder"});
        end
        if (all_decoded && have_enc_model && enc_model.exists(key)) begin
          compare("decoder against the model", key, dec_ends[key], enc_model[key], model_compared);
        end else if (have_dec_model) begin
          // the model's decoder dumps a band end only when it decodes the next band start, so a band
          // decoded whole before a lost band start is compared with the model's encoder
          if (dec_model.exists(key)) begin
            compare("decoder against the model", key, dec_ends[key], dec_model[key], model_compared);
          end else if (have_enc_model && enc_model.exists(key)) begin
            compare("decoder against the model's encoder", key, dec_ends[key], enc_model[key], model_compared);
          end else begin
            fb_tb_pkg::fail("ctxstore", {"band ", key, " is missing from the model's decoder dump"});
          end
        end
      end
    end
    foreach (writes_in_reset[stripe]) writes_total += writes_in_reset[stripe];
    if (!have_enc_model && !have_dec_model) model_text = " (no model dump given)";
    fb_tb_pkg::note("ctxstore", $sformatf(
                    "%0d band ends compared encoder against decoder, %0d against the model%s, %0d %s, %0d %s, %0d %s",
                    compared, model_compared, model_text, partial, "skipped as not decoded whole", raw_ends,
                    "not compared after a raw last line", writes_total, "writes in a reset cycle"));
    // a band that ends on a raw line leaves nothing to compare, since both ends discard their contexts
    if (compared == 0 && (coded_ends != 0 || raw_ends == 0)) begin
      fb_tb_pkg::fail("ctxstore", "no band end was compared");
    end else if (compared == 0) begin
      fb_tb_pkg::note("ctxstore", "every band ended on a raw line, nothing compared");
    end
  endfunction

endmodule

bind fb_top fb_ctxstore_chk #(
    .LANES(LANES)
) u_ctxstore_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tx_tdata_o(tx_tdata_o),
    .tx_tlast_o(tx_tlast_o),
    .tx_tvalid_o(tx_tvalid_o),
    .tx_tready_i(tx_tready_i)
);
