// ============================================================================
// tb_mbf_dma_checker.sv : random run of the DMA descriptor order properties
// ============================================================================

`timescale 1ns / 1ps

module tb_mbf_dma_checker;
  import mbf_pkg::*;
  import mbf_dma_pkg::*;

  localparam int FIFO_DEPTH = 32;
  localparam int RECORDS = 4;
  localparam int MAX_BEATS = 128;
  localparam int LINES = 1500;
  localparam int PHASES = 3;
  localparam int WATCHDOG = 400000;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  regs_cfg_t                           cfg;
  line_ctx_t    [       LINE_TAGS-1:0] line_ctx;
  line_cfg_t    [       LINE_TAGS-1:0] line_cfg;
  line_status_t [       LINE_TAGS-1:0] line_status;
  logic                                beam_valid;
  marker_t                             beam_marker;
  iq_pair_t     [       NUM_BEAMS-1:0] beam_iq;
  logic                                tap_valid;
  marker_t                             tap_marker;
  ring_sample_t [NUM_TAP_CHANNELS-1:0] tap_samples;
  logic         [        AXI_ID_W-1:0] awid;
  logic         [      AXI_ADDR_W-1:0] awaddr;
  logic         [                 7:0] awlen;
  logic         [                 2:0] awsize;
  logic         [                 1:0] awburst;
  logic                                awlock;
  logic         [                 3:0] awcache;
  logic         [                 2:0] awprot;
  logic         [                 3:0] awqos;
  logic                                awvalid;
  logic                                awready;
  logic         [      AXI_DATA_W-1:0] wdata;
  logic         [      AXI_STRB_W-1:0] wstrb;
  logic                                wlast;
  logic                                wvalid;
  logic                                wready;
  logic         [        AXI_ID_W-1:0] bid;
  logic         [                 1:0] bresp;
  logic                                bvalid;
  logic                                bready;
  line_event_t                         line_event;
  desc_event_t                         desc_event;
  logic                                release_valid;
  line_tag_t                           release_tag;

  always #5 clk = ~clk;

  mbf_dma #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .RECORDS   (RECORDS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_line_ctx     (line_ctx),
      .i_line_cfg     (line_cfg),
      .i_line_status  (line_status),
      .i_valid        (beam_valid),
      .i_marker       (beam_marker),
      .i_iq           (beam_iq),
      .i_tap_valid    (tap_valid),
      .i_tap_marker   (tap_marker),
      .i_tap_samples  (tap_samples),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awlock       (awlock),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awqos        (awqos),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .o_event        (line_event),
      .o_desc_event   (desc_event),
      .o_release_valid(release_valid),
      .o_release_tag  (release_tag)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic    beat;
  marker_t beat_marker;
  logic    final_grant;
  logic    busy_grant;

  assign beat        = beam_valid || tap_valid;
  assign beat_marker = tap_valid ? tap_marker : beam_marker;
  assign final_grant = u_dut.u_issue.f_grant && (u_dut.u_issue.o_resp_entry.kind == RESP_FINAL);
  assign busy_grant  = u_dut.u_issue.f_grant && (u_dut.u_issue.o_resp_entry.kind == RESP_BUSY);

  mbf_dma_checker #(
      .RECORDS(RECORDS)
  ) u_checker (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_beat       (beat),
      .i_marker     (beat_marker),
      .i_busy       (line_ctx[beat_marker.tag].rejects != '0),
      .i_ipd_grant  (u_dut.u_issue.a_grant_ipd),
      .i_data_grant (u_dut.u_issue.a_grant_data),
      .i_final_grant(final_grant),
      .i_busy_grant (busy_grant),
      .i_issue_rec  (u_dut.u_issue.a_index),
      .i_final_rec  (u_dut.u_issue.f_index),
      .i_ipd_desc   (u_dut.u_issue.a_desc_r),
      .i_final_desc (u_dut.u_issue.f_desc_r),
      .i_aw_fire    (awvalid && awready),
      .i_wlast_fire (wvalid && wready && wlast),
      .i_b_fire     (bvalid && bready),
      .i_b_error    (bresp[1]),
      .i_release    (release_valid)
  );

  // --------------------------------------------------------------------------
  // Watchdog and counts
  // --------------------------------------------------------------------------
  int cycle = 0;
  int finals = 0;
  int busy_descs = 0;
  int data_bursts = 0;
  int errors_sent = 0;
  int full_cycles = 0;
  int in_flight = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL tb_mbf_dma_checker watchdog");
    if (rst_n) begin
      finals      <= finals + int'(final_grant);
      busy_descs  <= busy_descs + int'(busy_grant);
      data_bursts <= data_bursts + int'(u_dut.u_issue.a_grant_data);
    end
  end

  // --------------------------------------------------------------------------
  // AXI slave: random ready, responses held back in phases, some errors
  // --------------------------------------------------------------------------
  int     aw_count;
  int     wlast_count;
  int     b_count;
  int     hold;
  int     peak = 0;
  int     error_pct;
  longint b_ready_at  [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count    = 0;
      wlast_count = 0;
      b_count     = 0;
      b_ready_at.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
    end else begin
      if (awvalid && awready) begin
        aw_count++;
        b_ready_at.push_back(cycle + $urandom_range(2, 40));
      end
      if (wvalid && wready && wlast) wlast_count++;
      if (bvalid && bready) begin
        b_count++;
        void'(b_ready_at.pop_front());
      end
      if (aw_count - b_count == AXI_MAX_OUTSTANDING) full_cycles++;
      if (aw_count - b_count > peak) peak = aw_count - b_count;
      if (hold > 0) hold--;
      else if ($urandom_range(0, 299) == 0) hold = $urandom_range(100, 600);
      // A response only for a write whose address and last beat are in
      if ((hold == 0) && (b_ready_at.size() != 0) && (b_ready_at[0] <= cycle)
          && (wlast_count > b_count)) begin
        bvalid <= 1'b1;
        bresp  <= ($urandom_range(0, 99) < error_pct) ? 2'b10 : 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
      awready <= ($urandom_range(0, 99) < 70);
      wready  <= ($urandom_range(0, 99) < 70);
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp[1]) errors_sent <= errors_sent + 1;
  end

  assign bid = '0;

  // --------------------------------------------------------------------------
  // Back end: whole lines, tokens and BUSY runs, at most RECORDS in flight
  // --------------------------------------------------------------------------
  bit       tag_used     [LINE_TAGS];
  seq_num_t ctx_seq = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight = 0;
    end else if (release_valid) begin
      in_flight--;
      tag_used[release_tag] = 1'b0;
    end
  end

  task automatic idle_streams();
    beam_valid  = 1'b0;
    tap_valid   = 1'b0;
    beam_marker = '0;
    tap_marker  = '0;
    beam_iq     = '0;
    tap_samples = '0;
  endtask

  task automatic send_line();
    int tag;
    int length;
    bit token;
    bit tap;
    bit long_line;
    int drop_at;
    while (in_flight >= RECORDS) @(negedge clk);
    tag = -1;
    for (int t = 0; t < LINE_TAGS; t++) begin
      if (!tag_used[t] && ((tag < 0) || ($urandom_range(0, 3) == 0))) tag = t;
    end
    tag_used[tag] = 1'b1;
    in_flight++;
    token = ($urandom_range(0, 99) < 10);
    long_line = !token && ($urandom_range(0, 99) < 25);
    tap = ($urandom_range(0, 99) < 20) && !long_line;
    length = token ?
        1 : (long_line ? $urandom_range(MAX_BEATS - 24, MAX_BEATS) : $urandom_range(1, MAX_BEATS));
    drop_at = ($urandom_range(0, 99) < 10) ? $urandom_range(0, length - 1) : -1;
    line_ctx[tag] = line_ctx_t'({$urandom, $urandom, $urandom, $urandom});
    line_ctx[tag].seq = ctx_seq;
    ctx_seq = ctx_seq + 1'b1;
    line_ctx[tag].rejects = ($urandom_range(0, 99) < 20) ? 8'($urandom_range(1, 255)) : '0;
    line_ctx[tag].cause = token ? drop_cause_e'($urandom_range(1, 3)) : DROP_NONE;
    line_cfg[tag] = line_cfg_t'($urandom);
    line_cfg[tag].beams_minus_one = long_line ? BEAM_W'(3) : BEAM_W'($urandom_range(0, 3));
    line_cfg[tag].out_mode = tap ? OUT_TAP : OUT_BEAM;
    line_status[tag] = '0;
    for (int k = 0; k < length; k++) begin
      marker_t marker;
      marker = '{start: k == 0, last: k == length - 1, token: token, tag: line_tag_t'(tag)};
      if (k == drop_at) line_status[tag].cause = DROP_WINDOW;
      if (tap) begin
        tap_valid   = 1'b1;
        tap_marker  = marker;
        tap_samples = {$urandom, $urandom};
      end else begin
        beam_valid  = 1'b1;
        beam_marker = marker;
        beam_iq     = {$urandom, $urandom, $urandom, $urandom};
      end
      @(negedge clk);
      idle_streams();
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Phases, each after a reset with its own ring and error rate
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_streams();
    line_ctx    = '0;
    line_cfg    = '0;
    line_status = '0;
    hold        = 0;
    error_pct   = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      rst_n = 1'b0;
      for (int t = 0; t < LINE_TAGS; t++) tag_used[t] = 1'b0;
      cfg             = '0;
      cfg.enable      = 1'b1;
      cfg.ring_base   = 32'h0001_0000;
      cfg.slot_stride = (phase == 1) ? 32'h400 : 32'h1000;
      cfg.slot_count  = 16'(phase + 2);
      cfg.desc_base   = 32'h8000_0000;
      error_pct       = (phase == 2) ? 8 : 2;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      for (int n = 0; n < LINES / PHASES; n++) begin
        send_line();
        repeat ($urandom_range(0, 6)) @(negedge clk);
      end
      repeat (2000) @(negedge clk);
    end
    $display(
        "INFO tb_mbf_dma_checker %0d final, %0d BUSY descriptors, %0d data bursts, %0d error responses, %0d cycles at eight outstanding, peak %0d",
        finals, busy_descs, data_bursts, errors_sent, full_cycles, peak);
    if ((finals < LINES / 2) || (busy_descs < 50) || (data_bursts < 500) || (errors_sent < 20)
        || (full_cycles < 50)) begin
      $fatal(1, "FAIL tb_mbf_dma_checker too few events");
    end
    $display("PASS tb_mbf_dma_checker");
    $finish;
  end

endmodule
