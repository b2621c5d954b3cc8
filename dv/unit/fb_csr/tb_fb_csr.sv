module tb_fb_csr #(
    parameter int LANES = 8,
    parameter int MAX_BITS = 16,
    parameter int ADDR_W = 32,
    parameter int COLOR = 1
);

  `include "fb_defs.vh"
  `include "fb_widths.vh"
  `include "fb_cfg.vh"
  `include "fb_dec.vh"

  logic clk;
  logic rst_n;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic enc_en;
  logic dec_en;
  logic enc_start;
  logic dec_start;
  logic [2*ENC_CFG_W-1:0] enc_cfg;
  logic [DEC_COPIES*DEC_CFG_W-1:0] dec_cfg;
  logic enc_cfg_ok;
  logic [11:0] enc_height;
  logic enc_frame_start;
  logic enc_frame_parity;
  logic dec_frame_start;
  logic [DEC_TAG_W-1:0] dec_frame_tag;
  logic enc_busy;
  logic dec_busy;

  // events, in the order of the event vector below
  localparam int EVENTS = 15;
  localparam int E_CFG_ERR = 0;
  localparam int E_SYNC_ERR = 1;
  localparam int E_RD_ERR = 2;
  localparam int E_WR_ERR = 3;
  localparam int E_ENC_LINE = 4;
  localparam int E_ENC_FRAME = 5;
  localparam int E_DEC_LINE = 6;
  localparam int E_DEC_FRAME = 7;
  localparam int E_CRC_ERR = 8;
  localparam int E_HDR_ERR = 9;
  localparam int E_CONCEAL = 10;
  localparam int E_RAW = 11;
  localparam int E_LOST = 12;
  localparam int E_NEAR = 13;
  localparam int E_NONE = 14;

  logic [EVENTS-1:0] events;
  logic [LANES-1:0] raw_lanes;
  logic [LANES-1:0] lost_lanes;
  logic [3:0] rx_near;
  logic irq;

  fb_csr #(
      .LANES(LANES),
      .MAX_BITS(MAX_BITS),
      .ADDR_W(ADDR_W),
      .COLOR(COLOR)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .enc_en_o(enc_en),
      .dec_en_o(dec_en),
      .enc_start_o(enc_start),
      .dec_start_o(dec_start),
      .enc_cfg_o(enc_cfg),
      .dec_cfg_o(dec_cfg),
      .enc_cfg_ok_o(enc_cfg_ok),
      .enc_height_o(enc_height),
      .enc_frame_start_i(enc_frame_start),
      .enc_frame_parity_i(enc_frame_parity),
      .dec_frame_start_i(dec_frame_start),
      .dec_frame_tag_i(dec_frame_tag),
      .enc_busy_i(enc_busy),
      .dec_busy_i(dec_busy),
      .evt_cfg_err_i(events[E_CFG_ERR]),
      .evt_sync_err_i(events[E_SYNC_ERR]),
      .evt_rd_err_i(events[E_RD_ERR]),
      .evt_wr_err_i(events[E_WR_ERR]),
      .evt_enc_line_i(events[E_ENC_LINE]),
      .evt_enc_frame_i(events[E_ENC_FRAME]),
      .evt_dec_line_i(events[E_DEC_LINE]),
      .evt_dec_frame_i(events[E_DEC_FRAME]),
      .evt_raw_i(raw_lanes),
      .evt_crc_err_i(events[E_CRC_ERR]),
      .evt_hdr_err_i(events[E_HDR_ERR]),
      .evt_lost_i(lost_lanes),
      .evt_conceal_i(events[E_CONCEAL]),
      .rx_near_valid_i(events[E_NEAR]),
      .rx_near_i(rx_near),
      .irq_o(irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // register table: offset, reset value, readable and writable bits, kind
  typedef enum {
    RO,
    RW,
    W1C,
    CNT
  } kind_t;
  typedef struct {
    logic [11:0] offset;
    string name;
    logic [31:0] reset_value;
    logic [31:0] bits;
    kind_t kind;
  } reg_t;

  localparam logic [31:0] BUILD_VALUE = {
    8'd1, 8'(ADDR_W), 3'd0, 5'(MAX_BITS), 3'd0, 1'(COLOR != 0), 4'(LANES)
  };
  localparam logic [31:0] HI_BITS = (ADDR_W > 32) ? ((64'd1 << (ADDR_W - 32)) - 1) : 32'd0;
  localparam logic [31:0] LOCK_BITS = ((32'd1 << LANES) - 1) << 8;

  reg_t table_regs[$];

  function automatic void add(input logic [11:0] offset, input string name,
                              input logic [31:0] reset_value, input logic [31:0] bits,
                              input kind_t kind);
    reg_t r;
    r.offset = offset;
    r.name = name;
    r.reset_value = reset_value;
    r.bits = bits;
    r.kind = kind;
    table_regs.push_back(r);
  endfunction

  initial begin
    add(12'h000, "ID", 32'h46424C53, 32'h0, RO);
    add(12'h004, "BUILD", BUILD_VALUE, 32'h0, RO);
    add(12'h008, "CTRL", 32'h0, 32'h3, RW);
    add(12'h00C, "STATUS", 32'hC, 32'h0, RO);
    add(12'h010, "IRQ_STATUS", 32'h0, 32'hFF, W1C);
    add(12'h014, "IRQ_ENABLE", 32'h0, 32'hFF, RW);
    add(12'h020, "FRAME_SIZE", 32'h0, 32'h0FFF_1FFF, RW);
    add(12'h024, "FRAME_FMT", 32'h0, 32'h31F, RW);
    add(12'h030, "SRC_BASE_LO", 32'h0, 32'hFFFF_FFE0, RW);
    add(12'h034, "SRC_BASE_HI", 32'h0, HI_BITS, RW);
    add(12'h038, "SRC_STRIDE", 32'h0, 32'hFFFF_FFE0, RW);
    add(12'h03C, "SRC_FMT", 32'h0, 32'h3, RW);
    add(12'h040, "DST_BASE_LO", 32'h0, 32'hFFFF_FFE0, RW);
    add(12'h044, "DST_BASE_HI", 32'h0, HI_BITS, RW);
    add(12'h048, "DST_STRIDE", 32'h0, 32'hFFFF_FFE0, RW);
    add(12'h04C, "DST_FMT", 32'h0, 32'h3, RW);
    add(12'h050, "NEAR", 32'h0, LOCK_BITS | 32'hF, RW);
    add(12'h054, "BUDGET", 32'h0, 32'h00FF_FFFF, RW);
    add(12'h058, "RATE", 32'h0, 32'h0000_FF01, RW);
    add(12'h05C, "RATE_THRESH", 32'h0, 32'hFFFF_FFFF, RW);
    add(12'h060, "THRESH_A", 32'h0, 32'hFFFF_FFFF, RW);
    add(12'h064, "THRESH_B", 32'h0, 32'h0000_FFFF, RW);
    add(12'h080, "ENC_LINES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h084, "DEC_LINES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h088, "ENC_FRAMES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h08C, "DEC_FRAMES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h090, "RAW_LINES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h094, "CRC_ERRORS", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h098, "HDR_ERRORS", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h09C, "LOST_LINES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h0A0, "CONCEALED_LINES", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h0A4, "RD_ERRORS", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h0A8, "WR_ERRORS", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h0AC, "SYNC_ERRORS", 32'h0, 32'hFFFF_FFFF, CNT);
    add(12'h0B0, "NEAR_MAX_SEEN", 32'h0, 32'hF, CNT);
    if (COLOR != 0) begin
      add(12'h0C0, "SRC_BASE1_LO", 32'h0, 32'hFFFF_FFE0, RW);
      add(12'h0C4, "SRC_BASE1_HI", 32'h0, HI_BITS, RW);
      add(12'h0C8, "SRC_BASE2_LO", 32'h0, 32'hFFFF_FFE0, RW);
      add(12'h0CC, "SRC_BASE2_HI", 32'h0, HI_BITS, RW);
      add(12'h0D0, "DST_BASE1_LO", 32'h0, 32'hFFFF_FFE0, RW);
      add(12'h0D4, "DST_BASE1_HI", 32'h0, HI_BITS, RW);
      add(12'h0D8, "DST_BASE2_LO", 32'h0, 32'hFFFF_FFE0, RW);
      add(12'h0DC, "DST_BASE2_HI", 32'h0, HI_BITS, RW);
    end
  end

  function automatic int find(input logic [11:0] offset);
    foreach (table_regs[i]) if (table_regs[i].offset == offset) return i;
    return -1;
  endfunction

  // apb master: inputs change on the falling edge, the design samples on the rising edge
  logic [EVENTS-1:0] access_events = '0;

  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(negedge clk);
    penable <= 1'b1;
    events  <= access_events;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    events <= '0;
    paddr <= $urandom;
    pwdata <= $urandom;
    pwrite <= $urandom;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, unused, error);
    check(!error, $sformatf("write %h: unexpected PSLVERR", address));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb(1'b0, address, 32'h0, data, error);
    check(!error, $sformatf("read %h: unexpected PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] value,
                            input string what);
    logic [31:0] data;
    read_reg(address, data);
    check(data === value, $sformatf(
          "%s: register %h reads %h, expected %h", what, address, data, value));
  endtask

  task automatic pulse(input int event_index);
    @(negedge clk);
    events[event_index] <= 1'b1;
    @(negedge clk);
    events[event_index] <= 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    events <= '0;
    @(negedge clk);
    check(!pready && !irq && !enc_en && !dec_en, "ports idle in reset");
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // expected thresholds per the bitstream specification
  function automatic logic [47:0] default_thresholds(input int bits);
    int maxval;
    int factor;
    maxval = (1 << bits) - 1;
    factor = ((maxval < 4095 ? maxval : 4095) + 128) >> 8;
    return {16'(17 * factor + 4), 16'(4 * factor + 3), 16'(factor + 2)};
  endfunction

  typedef struct {
    logic [31:0] frame_size;
    logic [31:0] frame_fmt;
    logic [63:0] src_base;
    logic [63:0] src_base1;
    logic [63:0] src_base2;
    logic [31:0] src_stride;
    logic [31:0] src_fmt;
    logic [31:0] near;
    logic [31:0] budget;
    logic [31:0] rate;
    logic [31:0] rate_thresh;
    logic [31:0] thresh_a;
    logic [31:0] thresh_b;
  } enc_regs_t;

  function automatic logic [63:0] address_field(input logic [63:0] value);
    logic [63:0] a;
    a = value & ~64'h1F;
    if (ADDR_W < 64) a &= (64'd1 << ADDR_W) - 1;
    return a;
  endfunction

  function automatic logic [ENC_CFG_W-1:0] enc_expected(input enc_regs_t r);
    logic [ENC_CFG_W-1:0] c;
    logic [47:0] d;
    logic [15:0] t1, t2, t3;
    logic [63:0] base;
    logic [63:0] base1;
    logic [63:0] base2;
    int bits;
    bits = r.frame_fmt[4:0];
    d = default_thresholds(bits < 8 ? 8 : bits);
    t1 = r.thresh_a[15:0] == 0 ? d[15:0] : r.thresh_a[15:0];
    t2 = r.thresh_a[31:16] == 0 ? d[31:16] : r.thresh_a[31:16];
    t3 = r.thresh_b[15:0] == 0 ? d[47:32] : r.thresh_b[15:0];
    base = address_field(r.src_base);
    base1 = (COLOR != 0) ? address_field(r.src_base1) : 64'h0;
    base2 = (COLOR != 0) ? address_field(r.src_base2) : 64'h0;
    c = '0;
    c[EC_WIDTH_LSB+:13] = r.frame_size[12:0];
    c[EC_HEIGHT_LSB+:12] = r.frame_size[27:16];
    c[EC_BITS_LSB+:5] = r.frame_fmt[4:0];
    c[EC_CONTAINER_LSB+:2] = r.src_fmt[1:0];
    c[EC_T1_LSB+:16] = t1;
    c[EC_T2_LSB+:16] = t2;
    c[EC_T3_LSB+:16] = t3;
    c[EC_CEIL_LSB+:4] = r.near[3:0];
    c[EC_LOCK_LSB+:8] = r.near[15:8] & 8'((1 << LANES) - 1);
    c[EC_RESTART_LSB+:8] = r.budget[23:16];
    c[EC_BUDGET_LSB+:16] = r.budget[15:0];
    c[EC_RATE_EN_BIT] = r.rate[0];
    c[EC_RATE_LO_LSB+:16] = r.rate_thresh[15:0];
    c[EC_RATE_HI_LSB+:16] = r.rate_thresh[31:16];
    c[EC_WATERMARK_LSB+:8] = r.rate[15:8];
    c[EC_STRIDE_LSB+:32] = r.src_stride & ~32'h1F;
    c[EC_BASE_LSB+:ADDR_W] = base[ADDR_W-1:0];
    c[EC_MODE_LSB+:2] = r.frame_fmt[9:8];
    c[EC_BASE1_LSB+:ADDR_W] = base1[ADDR_W-1:0];
    c[EC_BASE2_LSB+:ADDR_W] = base2[ADDR_W-1:0];
    return c;
  endfunction

  task automatic write_enc_regs(input enc_regs_t r);
    write_reg(12'h020, r.frame_size);
    write_reg(12'h024, r.frame_fmt);
    write_reg(12'h030, r.src_base[31:0]);
    write_reg(12'h034, r.src_base[63:32]);
    if (COLOR != 0) begin
      write_reg(12'h0C0, r.src_base1[31:0]);
      write_reg(12'h0C4, r.src_base1[63:32]);
      write_reg(12'h0C8, r.src_base2[31:0]);
      write_reg(12'h0CC, r.src_base2[63:32]);
    end
    write_reg(12'h038, r.src_stride);
    write_reg(12'h03C, r.src_fmt);
    write_reg(12'h050, r.near);
    write_reg(12'h054, r.budget);
    write_reg(12'h058, r.rate);
    write_reg(12'h05C, r.rate_thresh);
    write_reg(12'h060, r.thresh_a);
    write_reg(12'h064, r.thresh_b);
  endtask

  function automatic enc_regs_t random_enc_regs();
    enc_regs_t r;
    r.frame_size = $urandom;
    r.frame_fmt = $urandom;
    r.src_base = {$urandom, $urandom};
    r.src_base1 = {$urandom, $urandom};
    r.src_base2 = {$urandom, $urandom};
    r.src_stride = $urandom;
    r.src_fmt = $urandom;
    r.near = $urandom;
    r.budget = $urandom;
    r.rate = $urandom;
    r.rate_thresh = $urandom;
    r.thresh_a = ($urandom_range(1, 0) == 1) ?
        $urandom : {$urandom_range(1, 0) == 1 ? 16'h0 : 16'($urandom), 16'h0};
    r.thresh_b = ($urandom_range(1, 0) == 1) ? $urandom : 32'h0;
    return r;
  endfunction

  task automatic frame_start(input bit encoder, input bit parity);
    @(negedge clk);
    if (encoder) begin
      enc_frame_start  <= 1'b1;
      enc_frame_parity <= parity;
    end else begin
      dec_frame_start <= 1'b1;
      dec_frame_tag   <= parity;
    end
    @(negedge clk);
    enc_frame_start  <= 1'b0;
    dec_frame_start  <= 1'b0;
    enc_frame_parity <= $urandom;
    dec_frame_tag    <= $urandom;
  endtask

  task automatic dec_frame_start_tag(input logic [DEC_TAG_W-1:0] tag);
    @(negedge clk);
    dec_frame_start <= 1'b1;
    dec_frame_tag   <= tag;
    @(negedge clk);
    dec_frame_start <= 1'b0;
    dec_frame_tag   <= $urandom;
  endtask

  // tests
  task automatic test_first_access();
    logic [31:0] data;
    logic error;
    // setup phase already during reset: held until pready
    @(negedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= 12'h000;
    @(negedge clk);
    penable <= 1'b1;
    check(!pready, "pready low in reset");
    @(negedge clk);
    check(!pready, "pready low in reset");
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    check(prdata === 32'h46424C53 && !pslverr, "access held over reset reads ID");
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;

    // setup phase in the first cycle after reset, a write
    @(negedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    rst_n  <= 1'b1;
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= 12'h014;
    pwdata <= 32'hA5;
    @(negedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    check(!pslverr, "first write after reset");
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    expect_reg(12'h014, 32'hA5, "first write after reset");
    apply_reset();
  endtask

  task automatic test_reset_values();
    foreach (table_regs[i]) begin
      expect_reg(table_regs[i].offset, table_regs[i].reset_value, {
                 "reset value of ", table_regs[i].name});
    end
    check(enc_cfg === '0 && dec_cfg === '0, "applied copies reset to zero");
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    logic [31:0] previous;
    foreach (table_regs[i]) begin
      reg_t r;
      r = table_regs[i];
      if (r.offset == 12'h008) continue;
      value = $urandom;
      case (r.kind)
        RW: begin
          write_reg(r.offset, value);
          expect_reg(r.offset, value & r.bits, {"read back ", r.name});
          write_reg(r.offset, ~value);
          expect_reg(r.offset, ~value & r.bits, {"read back inverted ", r.name});
          write_reg(r.offset, 32'h0);
          expect_reg(r.offset, 32'h0, {"read back zero ", r.name});
        end
        RO: begin
          read_reg(r.offset, previous);
          write_reg(r.offset, value);
          expect_reg(r.offset, previous, {"read-only ", r.name});
        end
        default: begin
          write_reg(r.offset, value);
          expect_reg(r.offset, 32'h0, {"write to ", r.name});
        end
      endcase
    end
    // the byte offset within a word is ignored
    expect_reg(12'h001, 32'h46424C53, "byte offset 1");
    expect_reg(12'h007, BUILD_VALUE, "byte offset 3");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic error;
    logic [11:0] address;
    int unmapped = 0;
    for (int a = 0; a < 4096; a += 4) begin
      if (find(a) >= 0) continue;
      if (a >= 12'h100 && $urandom_range(15, 0) != 0) continue;
      unmapped++;
      apb(1'b0, a, 32'h0, data, error);
      check(error === 1'b1, $sformatf("read of unmapped %h: no PSLVERR", a));
      apb(1'b1, a, 32'hFFFF_FFFF, data, error);
      check(error === 1'b1, $sformatf("write of unmapped %h: no PSLVERR", a));
    end
    check(unmapped > 60, "enough unmapped addresses tried");
    // no write to an unmapped address changes a register
    foreach (table_regs[i]) begin
      if (table_regs[i].offset == 12'h00C) continue;
      expect_reg(table_regs[i].offset, table_regs[i].reset_value, {
                 "after unmapped writes ", table_regs[i].name});
    end
  endtask

  task automatic test_ctrl();
    int starts;
    // enc_start_o pulses once on a 0 to 1 write
    fork
      begin
        write_reg(12'h008, 32'h1);
        write_reg(12'h008, 32'h1);
        write_reg(12'h008, 32'h3);
        idle(2);
      end
      begin
        starts = 0;
        repeat (30) begin
          @(posedge clk);
          if (enc_start) starts++;
        end
      end
    join
    check(starts == 1, $sformatf("one encoder start pulse, saw %0d", starts));

    // an enable while the encoder is busy lets the frame continue, so it is no start
    for (int busy = 1; busy >= 0; busy--) begin
      write_reg(12'h008, 32'h2);
      @(negedge clk);
      enc_busy <= busy[0];
      fork
        write_reg(12'h008, 32'h3);
        begin
          starts = 0;
          repeat (6) begin
            @(posedge clk);
            if (enc_start) starts++;
          end
        end
      join
      enc_busy <= 1'b0;
      check(starts == 1 - busy, $sformatf("%0d encoder start pulses on an enable with busy %0d", starts, busy));
      check(enc_en, "the enable is set whether or not the encoder was busy");
    end
    check(enc_en && dec_en, "enables follow CTRL");
    expect_reg(12'h00C, 32'h0, "status with both enabled and idle");

    // a configuration error disables the encoder
    pulse(E_CFG_ERR);
    check(!enc_en && dec_en, "configuration error clears ENC_EN only");
    expect_reg(12'h008, 32'h2, "CTRL after configuration error");
    expect_reg(12'h00C, 32'h14, "STATUS after configuration error");
    expect_reg(12'h010, 32'h20, "IRQ CFG_ERR");
    write_reg(12'h010, 32'h20);
    write_reg(12'h008, 32'h3);
    expect_reg(12'h00C, 32'h0, "ENC_CFG_ERR cleared by ENC_EN");

    // the error wins over a write of ENC_EN in the same cycle
    write_reg(12'h008, 32'h0);
    access_events = '0;
    access_events[E_CFG_ERR] = 1'b1;
    write_reg(12'h008, 32'h1);
    access_events = '0;
    expect_reg(12'h008, 32'h0, "configuration error wins over ENC_EN write");
    expect_reg(12'h00C, 32'h1C, "STATUS after error with write");
    write_reg(12'h010, 32'hFF);

    // busy inputs
    @(negedge clk);
    enc_busy <= 1'b1;
    expect_reg(12'h00C, 32'h19, "encoder busy");
    @(negedge clk);
    enc_busy <= 1'b0;
    dec_busy <= 1'b1;
    write_reg(12'h008, 32'h0);
    expect_reg(12'h00C, 32'h16, "decoder busy while disabled");
    @(negedge clk);
    dec_busy <= 1'b0;
    write_reg(12'h008, 32'h1);
    expect_reg(12'h00C, 32'h08, "encoder enabled, error cleared");
    write_reg(12'h008, 32'h0);
  endtask

  task automatic test_shadowing();
    enc_regs_t r0;
    enc_regs_t r1;
    logic [ENC_CFG_W-1:0] copy0;
    logic [ENC_CFG_W-1:0] copy1;
    logic [63:0] dst_base;
    logic [63:0] dst_base1;
    logic [63:0] dst_base2;
    logic [31:0] dst_stride;
    logic [1:0] dst_fmt;
    logic [DEC_CFG_W-1:0] dec_expect;

    for (int round = 0; round < 6; round++) begin
      r0 = random_enc_regs();
      copy0 = enc_cfg[0+:ENC_CFG_W];
      copy1 = enc_cfg[ENC_CFG_W+:ENC_CFG_W];
      write_enc_regs(r0);
      idle(3);
      check(enc_cfg === {copy1, copy0}, "encoder copies unchanged before a frame start");
      frame_start(1'b1, round[0]);
      if (round[0]) copy1 = enc_expected(r0);
      else copy0 = enc_expected(r0);
      check(enc_cfg[0+:ENC_CFG_W] === copy0, $sformatf(
            "encoder copy 0 round %0d: %h, expected %h", round, enc_cfg[0+:ENC_CFG_W], copy0));
      check(enc_cfg[ENC_CFG_W+:ENC_CFG_W] === copy1, $sformatf("encoder copy 1 round %0d", round));
      check(dec_cfg === '0 || round > 0, "decoder copies untouched by an encoder frame start");
    end

    // a write in the cycle of the frame start is applied with its new value
    r1 = r0;
    r1.frame_size = 32'h0123_0456;
    fork
      write_reg(12'h020, r1.frame_size);
      begin
        @(negedge clk);
        @(negedge clk);
        enc_frame_start  <= 1'b1;
        enc_frame_parity <= 1'b0;
        @(negedge clk);
        enc_frame_start <= 1'b0;
      end
    join
    check(enc_cfg[0+:ENC_CFG_W] === enc_expected(r1), "write in the frame start cycle is applied");

    // decoder copies, one a tag, each taken in turn and at random
    for (int round = 0; round < 12; round++) begin
      logic [DEC_COPIES*DEC_CFG_W-1:0] copies_before;
      int unsigned tag;
      tag = (round < DEC_COPIES) ? round : $urandom_range(DEC_COPIES - 1, 0);
      dst_base = {$urandom, $urandom};
      dst_stride = $urandom;
      dst_fmt = $urandom;
      write_reg(12'h040, dst_base[31:0]);
      write_reg(12'h044, dst_base[63:32]);
      write_reg(12'h048, dst_stride);
      write_reg(12'h04C, {30'h0, dst_fmt});
      dst_base1 = {$urandom, $urandom};
      dst_base2 = {$urandom, $urandom};
      if (COLOR != 0) begin
        write_reg(12'h0D0, dst_base1[31:0]);
        write_reg(12'h0D4, dst_base1[63:32]);
        write_reg(12'h0D8, dst_base2[31:0]);
        write_reg(12'h0DC, dst_base2[63:32]);
      end
      if (ADDR_W < 64) dst_base &= (64'd1 << ADDR_W) - 1;
      dec_expect = '0;
      if (COLOR != 0) begin
        dec_expect[DC_BASE1_LSB+:ADDR_W] = ADDR_W'(address_field(dst_base1));
        dec_expect[DC_BASE2_LSB+:ADDR_W] = ADDR_W'(address_field(dst_base2));
      end
      dec_expect[DC_CONTAINER_LSB+:2] = dst_fmt;
      dec_expect[DC_STRIDE_LSB+:32] = dst_stride & ~32'h1F;
      dec_expect[DC_BASE_LSB+:ADDR_W] = dst_base[ADDR_W-1:0] & ~32'h1F;
      copies_before = dec_cfg;
      check(dec_cfg[tag*DEC_CFG_W+:DEC_CFG_W] !== dec_expect || round >= DEC_COPIES,
            "decoder copy not yet applied");
      dec_frame_start_tag(tag);
      check(dec_cfg[tag*DEC_CFG_W+:DEC_CFG_W] === dec_expect, $sformatf(
            "decoder copy %0d round %0d", tag, round));
      for (int c = 0; c < DEC_COPIES; c++)
        if (c != tag)
          check(dec_cfg[c*DEC_CFG_W+:DEC_CFG_W] === copies_before[c*DEC_CFG_W+:DEC_CFG_W], $sformatf(
                "decoder copy %0d unchanged by a frame start of tag %0d", c, tag));
    end
  endtask

  task automatic test_cfg_ok();
    int widths[] = '{8 * LANES, 480 * LANES, 8 * LANES + 8, 488 * LANES, 64 * LANES, 0, 4 * LANES};
    int heights[] = '{8, 4095, 7, 0, 1080};
    int bits_list[] = '{8, MAX_BITS, 7, MAX_BITS + 1, 10, 12, 9};
    bit expected;
    for (int t = 0; t < 160; t++) begin
      int w;
      int h;
      int b;
      int container;
      int mode;
      bit mode_ok;
      w = widths[$urandom_range(widths.size()-1, 0)];
      h = heights[$urandom_range(heights.size()-1, 0)];
      b = bits_list[$urandom_range(bits_list.size()-1, 0)];
      container = $urandom_range(3, 0);
      mode = ($urandom_range(1, 0) == 1) ? 0 : $urandom_range(3, 0);
      write_reg(12'h020, {4'h0, 12'(h), 3'h0, 13'(w)});
      check(enc_height === 12'(h), $sformatf("HEIGHT %0d to the read master: %0d", h, enc_height));
      write_reg(12'h024, {22'h0, 2'(mode), 3'h0, 5'(b)});
      write_reg(12'h03C, 32'(container));
      expected = (w % (8 * LANES) == 0) && (w / LANES >= 8) && (w / LANES <= 480) && (w < 8192) &&
                 (h >= 8) && (h <= 4095) && (b >= 8) && (b <= MAX_BITS) &&
                 (container == 3 || (container == 2 && b <= 12) || (container == 1 && b <= 10) ||
                  (container == 0 && b == 8));
      mode_ok = (mode == 0) || ((COLOR != 0) && (mode == 1 || mode == 2));
      expected = expected && mode_ok;
      check(enc_cfg_ok === expected, $sformatf(
            "enc_cfg_ok for W %0d H %0d B %0d container %0d MODE %0d: %b", w, h, b, container, mode,
            enc_cfg_ok));
    end
  endtask

  // each MODE on an otherwise valid configuration; a write in the cycle of the check counts
  task automatic test_modes();
    bit mode_ok;
    write_reg(12'h020, {4'h0, 12'd64, 3'h0, 13'(64 * LANES)});
    write_reg(12'h03C, 32'h3);
    for (int mode = 3; mode >= 0; mode--) begin
      write_reg(12'h024, {22'h0, 2'(mode), 3'h0, 5'd8});
      expect_reg(12'h024, {22'h0, 2'(mode), 3'h0, 5'd8}, "MODE reads back as written");
      mode_ok = (mode == 0) || ((COLOR != 0) && (mode == 1 || mode == 2));
      check(enc_cfg_ok === mode_ok, $sformatf("enc_cfg_ok for MODE %0d: %b", mode, enc_cfg_ok));
      fork
        write_reg(12'h024, {22'h0, 2'(3 - mode), 3'h0, 5'd8});
        begin
          @(negedge clk);
          @(negedge clk);
          #1;
          check(enc_cfg_ok === ((3 - mode) == 0 ||
                                ((COLOR != 0) && ((3 - mode) == 1 || (3 - mode) == 2))),
                $sformatf("enc_cfg_ok in the write cycle of MODE %0d", 3 - mode));
        end
      join
    end
    write_reg(12'h024, 32'h0);
  endtask

  // plane registers are unmapped without color, and never alias plane 0
  task automatic test_planes();
    logic [31:0] data;
    logic error;
    write_reg(12'h030, 32'h0);
    write_reg(12'h040, 32'h0);
    if (COLOR != 0) for (int a = 12'h0C0; a < 12'h0E0; a += 4) write_reg(a, 32'h0);
    for (int plane = 0; plane < 4; plane++) begin
      logic [11:0] lo;
      lo = 12'h0C0 + 12'(8 * plane);
      if (COLOR != 0) begin
        write_reg(lo, 32'hFFFF_FFFF);
        write_reg(lo + 12'h4, 32'hFFFF_FFFF);
        for (int other = 0; other < 4; other++) begin
          if (other == plane) continue;
          expect_reg(12'h0C0 + 12'(8 * other), 32'h0, "other plane base untouched");
        end
        expect_reg(12'h030, 32'h0, "SRC_BASE_LO untouched by a plane base");
        expect_reg(12'h040, 32'h0, "DST_BASE_LO untouched by a plane base");
        expect_reg(lo, 32'hFFFF_FFE0, "plane base low word");
        expect_reg(lo + 12'h4, HI_BITS, "plane base high word");
        write_reg(lo, 32'h0);
        write_reg(lo + 12'h4, 32'h0);
      end else begin
        apb(1'b1, lo, 32'hFFFF_FFFF, data, error);
        check(error === 1'b1, $sformatf("write of plane base %h without color: no PSLVERR", lo));
        apb(1'b0, lo, 32'h0, data, error);
        check(error === 1'b1 && data === 32'h0, $sformatf(
              "read of plane base %h without color: no PSLVERR", lo));
        apb(1'b0, lo + 12'h4, 32'h0, data, error);
        check(error === 1'b1, $sformatf("read of plane base %h without color: no PSLVERR", lo + 4));
      end
    end
  endtask

  task automatic test_irq();
    logic [7:0] expected_status;
    int map[8] = '{
        E_ENC_FRAME,
        E_DEC_FRAME,
        E_CRC_ERR,
        E_CONCEAL,
        E_RD_ERR,
        E_CFG_ERR,
        E_SYNC_ERR,
        E_HDR_ERR
    };
    write_reg(12'h010, 32'hFF);
    write_reg(12'h014, 32'h0);
    expected_status = 0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      pulse(map[bit_index]);
      expected_status[bit_index] = 1'b1;
      expect_reg(12'h010, {24'h0, expected_status}, $sformatf("IRQ bit %0d set", bit_index));
      check(!irq, "no interrupt while disabled");
    end
    // the other sources of LOST and AXI_ERR
    write_reg(12'h010, 32'hFF);
    pulse(E_WR_ERR);
    expect_reg(12'h010, 32'h10, "AXI_ERR from a write error");
    write_reg(12'h010, 32'hFF);
    @(negedge clk);
    lost_lanes <= LANES'(1) << (LANES - 1);
    @(negedge clk);
    lost_lanes <= '0;
    expect_reg(12'h010, 32'h08, "LOST from a lost line");
    write_reg(12'h010, 32'hFF);
    expect_reg(12'h010, 32'h00, "all cleared");

    // enable and clear one at a time
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      write_reg(12'h014, 32'(1) << bit_index);
      pulse(map[(bit_index+1)%8]);
      idle(1);
      check(!irq, "no interrupt from a disabled bit");
      pulse(map[bit_index]);
      idle(1);
      check(irq, $sformatf("interrupt from bit %0d", bit_index));
      write_reg(12'h010, 32'(1) << ((bit_index + 1) % 8));
      check(irq, "interrupt stays while its bit is set");
      write_reg(12'h010, 32'(1) << bit_index);
      idle(1);
      check(!irq, "interrupt falls when its bit is cleared");
    end

    // an event in the cycle of its clear leaves the bit set
    write_reg(12'h014, 32'hFF);
    pulse(E_CRC_ERR);
    access_events = '0;
    access_events[E_CRC_ERR] = 1'b1;
    write_reg(12'h010, 32'h04);
    access_events = '0;
    expect_reg(12'h010, 32'h04, "event in the clear cycle keeps the bit");
    check(irq, "interrupt stays");
    write_reg(12'h010, 32'h04);
    write_reg(12'h014, 32'h0);
    check(!irq, "interrupt low at the end");
  endtask

  task automatic test_counters();
    int expected[12];
    int offsets[12];
    int single[12] = '{
        E_ENC_LINE,
        E_DEC_LINE,
        E_ENC_FRAME,
        E_DEC_FRAME,
        E_RAW,
        E_CRC_ERR,
        E_HDR_ERR,
        E_LOST,
        E_CONCEAL,
        E_RD_ERR,
        E_WR_ERR,
        E_SYNC_ERR
    };
    int near_max;
    for (int c = 0; c < 12; c++) begin
      offsets[c] = 12'h080 + 4 * c;
      write_reg(offsets[c], 32'h0);
      expected[c] = 0;
    end
    write_reg(12'h0B0, 32'h0);
    near_max = 0;

    // random events over many cycles, several in one cycle
    for (int cycle = 0; cycle < 400; cycle++) begin
      logic [EVENTS-1:0] e;
      logic [LANES-1:0] raw;
      logic [LANES-1:0] lost;
      logic [3:0] near;
      e = $urandom;
      e[E_RAW] = 1'b0;
      e[E_LOST] = 1'b0;
      e[E_NONE] = 1'b0;
      raw = ($urandom_range(2, 0) == 0) ? '1 : LANES'($urandom);
      lost = LANES'($urandom);
      near = $urandom;
      @(negedge clk);
      events <= e;
      raw_lanes <= raw;
      lost_lanes <= lost;
      rx_near <= near;
      for (int c = 0; c < 12; c++) begin
        if (single[c] == E_RAW) expected[c] += $countones(raw);
        else if (single[c] == E_LOST) expected[c] += $countones(lost);
        else expected[c] += e[single[c]];
      end
      if (e[E_NEAR] && near > near_max) near_max = near;
    end
    @(negedge clk);
    events <= '0;
    raw_lanes <= '0;
    lost_lanes <= '0;
    for (int c = 0; c < 12; c++)
      expect_reg(offsets[c], expected[c], $sformatf("counter %h", offsets[c]));
    expect_reg(12'h0B0, near_max, "NEAR_MAX_SEEN");

    // a write that clears a counter loses an event of the same cycle
    access_events = '0;
    access_events[E_ENC_LINE] = 1'b1;
    access_events[E_DEC_LINE] = 1'b1;
    write_reg(12'h080, 32'h1234);
    access_events = '0;
    expect_reg(12'h080, 32'h0, "clear wins over an event");
    expect_reg(12'h084, expected[1] + 1, "other counter counts the event");
    access_events[E_NEAR] = 1'b1;
    rx_near = 4'hF;
    write_reg(12'h0B0, 32'h0);
    access_events = '0;
    expect_reg(12'h0B0, 32'h0, "NEAR_MAX_SEEN clear wins");
    pulse(E_NEAR);
    expect_reg(12'h0B0, 32'hF, "NEAR_MAX_SEEN after clear");
    rx_near = 4'h3;
    pulse(E_NEAR);
    expect_reg(12'h0B0, 32'hF, "NEAR_MAX_SEEN keeps the largest");
    write_reg(12'h0B0, 32'h0);
    pulse(E_NEAR);
    expect_reg(12'h0B0, 32'h3, "NEAR_MAX_SEEN after second clear");
  endtask

  task automatic test_saturation();
    longint expected;
    // preload a counter close to its limit through the simulator
    @(negedge clk);
    u_dut.g_counter[4].value_q = 32'hFFFF_FFFC;
    expected = 64'hFFFF_FFFC;
    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      raw_lanes <= '1;
      @(negedge clk);
      raw_lanes <= '0;
      expected = expected + LANES;
      if (expected > 64'hFFFF_FFFF) expected = 64'hFFFF_FFFF;
      expect_reg(12'h090, expected[31:0], $sformatf("RAW_LINES near its limit, step %0d", step));
    end
    check(expected == 64'hFFFF_FFFF, "RAW_LINES reached saturation");
    write_reg(12'h090, 32'h0);
    expect_reg(12'h090, 32'h0, "saturated counter cleared");
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic error;
    write_reg(12'h014, 32'hFF);
    write_reg(12'h020, 32'h0100_0200);
    write_reg(12'h008, 32'h3);
    frame_start(1'b1, 1'b0);
    // reset while an access is in its access phase and events arrive
    fork
      apb(1'b1, 12'h054, 32'hFFFF_FFFF, data, error);
      begin
        @(negedge clk);
        events <= '1;
        @(negedge clk);
        rst_n <= 1'b0;
        @(negedge clk);
        check(!pready && !irq && !enc_en && !enc_start, "ports idle in reset during traffic");
        rst_n <= 1'b1;
      end
    join
    @(negedge clk);
    events <= '0;
    idle(1);
    // the access that was cut by the reset completed after it; read everything afresh
    apply_reset();
    test_reset_values();
  endtask

  initial begin
    // a falling edge, so asynchronous resets act before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    events = '0;
    raw_lanes = '0;
    lost_lanes = '0;
    rx_near = '0;
    enc_frame_start = 1'b0;
    enc_frame_parity = 1'b0;
    dec_frame_start = 1'b0;
    dec_frame_tag = '0;
    enc_busy = 1'b0;
    dec_busy = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_first_access();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_ctrl();
    test_irq();
    test_counters();
    test_saturation();
    test_shadowing();
    test_cfg_ok();
    test_modes();
    test_planes();
    test_reset_in_traffic();

    if (errors == 0 && checks > 500) $display("PASS tb_fb_csr: %0d checks", checks);
    else $display("FAIL tb_fb_csr: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL tb_fb_csr: time-out");
    $finish;
  end

endmodule
