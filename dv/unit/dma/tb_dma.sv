// ============================================================================
// tb_dma.sv : output DMA unit testbench
// ============================================================================

`timescale 1ns / 1ps

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_dma;

  import mbf_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int MAX_LINES = 1024;
  localparam int MAX_DESC = 2048;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 200_000;
  // The last burst of a line holds up to 16 words that go out only once
  // the line has ended, behind a pipeline of a few cycles
  localparam int LATENCY_LIMIT = AXI_BURST_BEATS + 8;

  // Descriptor fields as software reads them
  localparam int D_SEQ = 0;
  localparam int D_TIMESTAMP = 32;
  localparam int D_SAMPLES = 64;
  localparam int D_OVR = 80;
  localparam int D_INDEX = 96;
  localparam int D_STATE = 104;
  localparam int D_CAUSE = 106;
  localparam int D_FLAGS = 110;
  localparam int D_MEMBERS = 114;
  localparam int D_BEAMS = 118;
  localparam int D_MODE = 120;

  localparam int ST_IN_PROGRESS = 1;
  localparam int ST_COMPLETE = 2;
  localparam int ST_DROPPED = 3;

  localparam int KIND_BEAM = 0;
  localparam int KIND_TAP = 1;
  localparam int KIND_TOKEN = 2;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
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
  line_event_t                         dma_event;
  desc_event_t                         desc_event;
  logic                                restart_skipped;
  logic                                release_valid;
  line_tag_t                           release_tag;

  always #5 clk = !clk;

  mbf_dma u_dut (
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
      .o_event        (dma_event),
      .o_desc_event   (desc_event),
      .o_restart_skipped(restart_skipped),
      .o_release_valid(release_valid),
      .o_release_tag  (release_tag)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  string  test_name = "dma";
  int     errors = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $error("FAIL %s %s", test_name, msg);
    $fatal(1, "FAIL %s %s", test_name, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
    end
  end

  // Expected lines, in the order they are sent
  int             line_count;
  int             line_kind        [MAX_LINES];
  int             line_tag         [MAX_LINES];
  int             line_beams       [MAX_LINES];
  int             line_samples     [MAX_LINES];
  int             line_lanes       [MAX_LINES];
  int             line_lane_base   [MAX_LINES];
  int             line_rate        [MAX_LINES];
  int             line_desc        [MAX_LINES];
  int             line_up_cause    [MAX_LINES];
  int             line_up_at       [MAX_LINES];
  int             line_tok_cause   [MAX_LINES];
  int             line_index       [MAX_LINES];
  int             line_ts          [MAX_LINES];
  int             line_members     [MAX_LINES];
  int             line_flags       [MAX_LINES];
  int             line_ovr         [MAX_LINES];
  int             line_rejects     [MAX_LINES];
  int             line_rej_ts      [MAX_LINES];
  int             line_rej_index   [MAX_LINES];
  bit             line_axi_error   [MAX_LINES];
  bit             line_may_ovf     [MAX_LINES];
  int             line_event       [MAX_LINES];
  int             line_bursts      [MAX_LINES];
  bit             line_released    [MAX_LINES];
  longint         line_last_beat   [MAX_LINES];
  longint         line_last_write  [MAX_LINES];
  logic   [ 31:0] lane_store       [        $];

  // Expected descriptors by number
  int             desc_count;
  int             desc_line        [ MAX_DESC];
  bit             desc_busy        [ MAX_DESC];
  bit             desc_ipd_seen    [ MAX_DESC];
  bit             desc_final_seen  [ MAX_DESC];
  int             desc_cause_seen  [ MAX_DESC];
  int             next_final;
  int             next_ipd;

  // Error injection by descriptor number
  bit             err_ipd          [int];
  bit             err_final        [int];
  int             err_data         [int];

  // Ring settings the unit is expected to write with
  regs_cfg_t      ring_cfg;

  // Outcome counters
  int             restart_skips;
  int             overflow_drops;
  int             complete_lines;
  int             overflow_events;

  // Tags
  bit             tag_busy         [LINE_TAGS];
  int             tag_line         [LINE_TAGS];
  int             seq_ctx;

  // Expected descriptor events
  logic   [  8:0] desc_event_queue [        $];

  // ==========================================================================
  // AXI slave memory
  // ==========================================================================
  logic   [127:0] mem              [longint];
  int             aw_low_pct;
  int             w_low_pct;
  int             resp_latency;
  int             resp_jitter;
  bit             stall;
  bit             hold_b;
  bit             keep_b;
  int             open_peak;
  int             full_cycles;
  int             aw_at_full;
  int             aw_after_release;
  longint         release_cycle;
  longint         lanes_sent;
  longint         words_written;

  typedef struct {
    longint addr;
    int     len;
  } aw_t;

  typedef struct {
    longint ready_at;
    logic [1:0] resp;
    int line;
  } b_t;

  // Error responses on line data, and the first cycle of each address
  longint         line_error_at[MAX_LINES];
  int             write_line;
  longint         aw_first;
  bit             aw_pending;

  aw_t            aw_queue     [        $];
  logic   [128:0] w_queue      [        $];
  b_t             b_queue      [        $];
  longint         last_b_time;
  int             open_writes;

  function automatic logic [127:0] mem_read(longint addr);
    longint key = addr >> 4;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic int field(logic [127:0] desc, int lsb, int width);
    logic [127:0] shifted = desc >> lsb;
    return int'(shifted & ((128'(1) << width) - 1));
  endfunction

  function automatic longint ring_base();
    return longint'({ring_cfg.ring_base[31:8], 8'h00});
  endfunction

  function automatic longint slot_stride();
    return longint'({ring_cfg.slot_stride[31:8], 8'h00});
  endfunction

  function automatic longint desc_base();
    return longint'({ring_cfg.desc_base[31:4], 4'h0});
  endfunction

  function automatic int slot_count();
    return (ring_cfg.slot_count == 0) ? 1 : int'(ring_cfg.slot_count);
  endfunction

  function automatic int line_words(int line);
    return (line_samples[line] * line_lanes[line] + 3) / 4;
  endfunction

  function automatic logic [127:0] expected_word(int line, int word);
    logic [127:0] value = '0;
    for (int l = 0; l < 4; l++) begin
      int lane = word * 4 + l;
      if (lane < line_samples[line] * line_lanes[line]) begin
        value[l*32+:32] = lane_store[line_lane_base[line]+lane];
      end
    end
    return value;
  endfunction

  // Expected final state of a line; OVERFLOW is accepted where the test
  // allows it, and the slot-size rule is checked exactly.
  function automatic int expected_cause(int line);
    if (line_kind[line] == KIND_TOKEN) return line_tok_cause[line];
    if (line_up_cause[line] != 0) return line_up_cause[line];
    if (line_axi_error[line]) return int'(DROP_AXI);
    if (longint'(line_words(line)) * 16 > slot_stride()) return int'(DROP_OVERFLOW);
    return 0;
  endfunction

  task automatic check_ipd(int seq, logic [127:0] desc);
    int line;
    if (seq >= desc_count) begin
      fail($sformatf("in-progress descriptor %0d not expected", seq));
      return;
    end
    line = desc_line[seq];
    if (desc_busy[seq] || line_kind[line] == KIND_TOKEN) begin
      fail($sformatf("in-progress descriptor %0d for a token or BUSY descriptor", seq));
    end
    if (desc_ipd_seen[seq] || desc_final_seen[seq]) begin
      fail($sformatf("in-progress descriptor %0d written twice or late", seq));
    end
    if (seq < next_ipd) begin
      fail($sformatf("in-progress descriptor %0d out of order", seq));
    end
    next_ipd = seq + 1;
    desc_ipd_seen[seq] = 1'b1;
    if (field(
            desc, D_TIMESTAMP, 32
        ) != line_ts[line] || field(
            desc, D_INDEX, 8
        ) != line_index[line] || field(
            desc, D_SAMPLES, 16
        ) != 0 || field(
            desc, D_OVR, 16
        ) != 0 || field(
            desc, D_CAUSE, 4
        ) != 0 || field(
            desc, D_FLAGS, 4
        ) != 0 || field(
            desc, D_MEMBERS, 4
        ) != line_members[line] || field(
            desc, D_BEAMS, 2
        ) != line_beams[line] - 1 || field(
            desc, D_MODE, 1
        ) != (line_kind[line] == KIND_TAP) || field(
            desc, 121, 7
        ) != 0) begin
      fail($sformatf("in-progress descriptor %0d fields %h", seq, desc));
    end
  endtask

  task automatic check_final(int seq, logic [127:0] desc, bit error_response);
    int line;
    int state;
    int cause;
    int want;
    if (seq >= desc_count) begin
      fail($sformatf("final descriptor %0d not expected", seq));
      return;
    end
    if (seq != next_final) begin
      fail($sformatf("final descriptor %0d written, %0d expected next", seq, next_final));
    end
    next_final = seq + 1;
    line = desc_line[seq];
    state = field(desc, D_STATE, 2);
    cause = field(desc, D_CAUSE, 4);
    desc_final_seen[seq] = 1'b1;
    desc_cause_seen[seq] = cause;

    if (desc_busy[seq]) begin
      if (state != ST_DROPPED || cause != int'(DROP_BUSY) || field(
              desc, D_TIMESTAMP, 32
          ) != line_rej_ts[line] || field(
              desc, D_INDEX, 8
          ) != line_rej_index[line] || field(
              desc, D_OVR, 16
          ) != line_rejects[line] || field(
              desc, D_SAMPLES, 16
          ) != 0 || field(
              desc, D_FLAGS, 4
          ) != 0 || field(
              desc, D_MEMBERS, 4
          ) != 0 || field(
              desc, D_BEAMS, 3
          ) != 0 || field(
              desc, 121, 7
          ) != 0) begin
        fail($sformatf("BUSY descriptor %0d fields %h", seq, desc));
      end
      desc_event_queue.push_back({4'(DROP_BUSY), error_response, 4'd0});
      return;
    end

    want = expected_cause(line);
    if (want == 0 && line_may_ovf[line] && cause == int'(DROP_OVERFLOW)) begin
      want = cause;
    end
    if (cause != want || state != (want == 0 ? ST_COMPLETE : ST_DROPPED)) begin
      fail($sformatf(
           "descriptor %0d (line %0d) state %0d cause %0d, expected cause %0d",
           seq,
           line,
           state,
           cause,
           want
           ));
    end
    if (line_kind[line] != KIND_TOKEN && !desc_ipd_seen[seq] && !line_axi_error[line]) begin
      fail($sformatf("final descriptor %0d without an in-progress one", seq));
    end
    if (field(
            desc, D_TIMESTAMP, 32
        ) != line_ts[line] || field(
            desc, D_INDEX, 8
        ) != line_index[line] || field(
            desc, D_SAMPLES, 16
        ) != line_samples[line] || field(
            desc, D_OVR, 16
        ) != line_ovr[line] || field(
            desc, D_FLAGS, 4
        ) != line_flags[line] || field(
            desc, 121, 7
        ) != 0) begin
      fail($sformatf("final descriptor %0d fields %h", seq, desc));
    end
    if (line_kind[line] == KIND_TOKEN) begin
      if (field(desc, D_MEMBERS, 4) != 0 || field(desc, D_BEAMS, 3) != 0) begin
        fail($sformatf("token descriptor %0d fields %h", seq, desc));
      end
    end else if (field(
            desc, D_MEMBERS, 4
        ) != line_members[line] || field(
            desc, D_BEAMS, 2
        ) != line_beams[line] - 1 || field(
            desc, D_MODE, 1
        ) != (line_kind[line] == KIND_TAP)) begin
      fail($sformatf("final descriptor %0d settings %h", seq, desc));
    end

    // A local drop is reported to the context store before the descriptor
    if ((cause == int'(DROP_OVERFLOW) || cause == int'(DROP_AXI)) && line_event[line] != cause) begin
      fail($sformatf("line %0d dropped with cause %0d without its event", line, cause));
    end
    if (cause == int'(DROP_OVERFLOW)) overflow_drops++;

    // A complete line has all its data in the slot
    if (state == ST_COMPLETE) begin
      longint start = ring_base() + longint'(seq % slot_count()) * slot_stride();
      complete_lines++;
      for (int w = 0; w < line_words(line); w++) begin
        logic [127:0] got = mem_read(start + 16 * w);
        if (got !== expected_word(line, w)) begin
          fail($sformatf("line %0d word %0d: %h, expected %h", line, w, got, expected_word(line, w)
               ));
          break;
        end
      end
    end
    desc_event_queue.push_back({4'(cause), error_response, 4'(line_flags[line])});
  endtask

  // One write burst, checked against the slot and descriptor rules
  task automatic do_write(aw_t aw, logic [127:0] beats[$], output logic [1:0] resp);
    longint addr = aw.addr;
    bit     error = 1'b0;
    resp = 2'b00;
    write_line = -1;
    if (addr % 16 != 0) fail($sformatf("unaligned address %h", addr));

    if (addr >= desc_base() && addr < desc_base() + 16 * slot_count()) begin
      int seq;
      int state;
      if (aw.len != 0) fail("descriptor burst longer than one beat");
      seq   = field(beats[0], D_SEQ, 32);
      state = field(beats[0], D_STATE, 2);
      if ((addr - desc_base()) / 16 != seq % slot_count()) begin
        fail($sformatf("descriptor %0d at the wrong entry %h", seq, addr));
      end
      if (state == ST_IN_PROGRESS) begin
        check_ipd(seq, beats[0]);
        error = err_ipd.exists(seq);
      end else if (state == ST_COMPLETE || state == ST_DROPPED) begin
        error = err_final.exists(seq);
        check_final(seq, beats[0], error);
      end else begin
        fail($sformatf("descriptor %0d with state %0d", seq, state));
      end
    end else begin
      longint offset = addr - ring_base();
      longint slot = offset / slot_stride();
      longint in_slot = offset % slot_stride();
      logic [127:0] desc;
      int seq;
      int line;
      if (offset < 0 || slot >= slot_count()) begin
        fail($sformatf("data write outside the frame ring at %h", addr));
        return;
      end
      if (addr % 256 != 0 && in_slot != 0)
        fail($sformatf("burst at %h not aligned to 256 bytes", addr));
      if ((addr % 4096) + 16 * (aw.len + 1) > 4096) fail("burst crosses 4 KB");
      desc = mem_read(desc_base() + 16 * slot);
      seq  = field(desc, D_SEQ, 32);
      if (field(desc, D_STATE, 2) != ST_IN_PROGRESS) begin
        fail($sformatf(
             "slot %0d written while its descriptor shows state %0d", slot, field(desc, D_STATE, 2)
             ));
        return;
      end
      if (seq >= desc_count || desc_final_seen[seq]) begin
        fail($sformatf("slot %0d written for descriptor %0d", slot, seq));
        return;
      end
      line = desc_line[seq];
      write_line = line;
      if (in_slot + 16 * (aw.len + 1) > slot_stride())
        fail($sformatf("burst at %h passes its slot", addr));
      if (in_slot + 16 * (aw.len + 1) > 16 * line_words(line)) begin
        fail($sformatf("line %0d written past its data at %h", line, addr));
      end
      // Samples from the one that shows an upstream drop on are discarded
      if (line_up_cause[line] != 0 &&
          in_slot + 16 * (aw.len + 1) > 16 * ((line_up_at[line] * line_lanes[line]) / 4)) begin
        fail($sformatf("line %0d written past its upstream drop at %h", line, addr));
      end
      if (err_data.exists(seq) && err_data[seq] == line_bursts[line]) error = 1'b1;
      if (in_slot + 16 * (aw.len + 1) == 16 * line_words(line)) line_last_write[line] = cycle;
      words_written += aw.len + 1;
      line_bursts[line]++;
    end

    if (error) begin
      resp = 2'b10;
      return;
    end
    for (int b = 0; b <= aw.len; b++) begin
      mem[(addr>>4)+b] = beats[b];
    end
  endtask

  // An address loaded after a data error response of its line must not be
  // a burst of that line. One loaded in the cycle after is granted with it.
  task automatic check_data_after_error(longint addr);
    longint offset = addr - ring_base();
    longint slot;
    logic [127:0] desc;
    int seq;
    if (addr >= desc_base() && addr < desc_base() + 16 * slot_count()) return;
    if (offset < 0) return;
    slot = offset / slot_stride();
    if (slot >= slot_count()) return;
    desc = mem_read(desc_base() + 16 * slot);
    seq  = field(desc, D_SEQ, 32);
    if (field(desc, D_STATE, 2) != ST_IN_PROGRESS || seq >= desc_count) return;
    if (line_error_at[desc_line[seq]] >= 0 && aw_first > line_error_at[desc_line[seq]] + 1) begin
      fail($sformatf("line %0d burst at %h issued after its error response", desc_line[seq], addr));
    end
  endtask

  initial begin
    aw_pending       = 1'b0;
    aw_first         = 0;
    hold_b           = 1'b0;
    keep_b           = 1'b0;
    open_peak        = 0;
    full_cycles      = 0;
    aw_at_full       = 0;
    aw_after_release = 0;
    release_cycle    = 0;
    lanes_sent       = 0;
    words_written    = 0;
    awready          = 1'b0;
    wready           = 1'b0;
    bvalid           = 1'b0;
    bresp            = 2'b00;
    bid              = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pending = 1'b0;
      aw_queue.delete();
      w_queue.delete();
      // A slave left out of the reset still owes its responses
      if (keep_b) begin
        open_writes = b_queue.size();
      end else begin
        b_queue.delete();
        open_writes = 0;
      end
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Handshakes of this edge
      if (awvalid && !aw_pending) aw_first = cycle;
      if (bvalid && bready && bresp[1] && b_queue.size() != 0 && b_queue[0].line >= 0) begin
        if (line_error_at[b_queue[0].line] < 0) line_error_at[b_queue[0].line] = cycle;
      end
      if (awvalid && awready) begin
        check_data_after_error(longint'(awaddr));
      end
      aw_pending = awvalid && !awready;
      if (awvalid && awready) begin
        aw_t aw;
        if (awsize != 3'd4 || awburst != 2'b01 || awid != '0 || awlock || awcache != 4'b0010 ||
            awprot != 3'b000 || awqos != 4'd0) begin
          fail("address channel attributes");
        end
        if (awlen > 8'd15) fail("burst longer than 16 beats");
        aw.addr = longint'(awaddr);
        aw.len  = int'(awlen);
        aw_queue.push_back(aw);
        if (open_writes == AXI_MAX_OUTSTANDING) aw_at_full++;
        if (hold_b == 1'b0 && release_cycle != 0 && aw_after_release == 0) begin
          aw_after_release = 1;
        end
        open_writes++;
        if (open_writes > AXI_MAX_OUTSTANDING) fail("more than eight writes outstanding");
        if (open_writes > open_peak) open_peak = open_writes;
      end
      if (wvalid && wready) begin
        if (wstrb != '1) fail("partial write strobes");
        w_queue.push_back({wlast, wdata});
      end
      if (bvalid && bready) begin
        void'(b_queue.pop_front());
        open_writes--;
      end

      // Complete bursts with their data
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        aw_t          aw;
        logic [127:0] beats[$];
        logic [  1:0] resp;
        b_t           b;
        aw = aw_queue.pop_front();
        beats.delete();
        for (int i = 0; i <= aw.len; i++) begin
          logic [128:0] beat;
          beat = w_queue.pop_front();
          if (beat[128] != (i == aw.len))
            fail($sformatf("WLAST on beat %0d of %0d", i, aw.len + 1));
          beats.push_back(beat[127:0]);
        end
        do_write(aw, beats, resp);
        b.ready_at = cycle + resp_latency + $urandom_range(resp_jitter);
        if (b.ready_at < last_b_time) b.ready_at = last_b_time;
        last_b_time = b.ready_at;
        b.resp = resp;
        b.line = write_line;
        b_queue.push_back(b);
      end

      if (open_writes == AXI_MAX_OUTSTANDING) full_cycles++;

      // Next cycle's outputs
      if (!hold_b && b_queue.size() != 0 && b_queue[0].ready_at <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
      end else begin
        bvalid <= 1'b0;
      end
      awready <= !stall && ($urandom_range(99) >= aw_low_pct);
      wready  <= !stall && ($urandom_range(99) >= w_low_pct);
    end
  end

  // ==========================================================================
  // Context store model and unit outputs
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_event.valid) begin
        int line;
        line = tag_line[dma_event.tag];
        if (!tag_busy[dma_event.tag]) fail("event for a free tag");
        if (dma_event.cause != DROP_OVERFLOW && dma_event.cause != DROP_AXI) fail("event cause");
        if (line_event[line] != 0) fail($sformatf("second event for line %0d", line));
        if (dma_event.cause == DROP_AXI && !line_axi_error[line])
          fail($sformatf("AXI event for line %0d", line));
        if (dma_event.cause == DROP_OVERFLOW) overflow_events++;
        line_event[line] = int'(dma_event.cause);
        if (line_status[dma_event.tag].cause == DROP_NONE) begin
          line_status[dma_event.tag].cause = dma_event.cause;
        end
      end

      if (restart_skipped) restart_skips++;

      if (desc_event.valid) begin
        logic [8:0] want;
        if (desc_event_queue.size() == 0) begin
          fail("descriptor event without a descriptor");
        end else begin
          want = desc_event_queue.pop_front();
          if ({4'(desc_event.cause), desc_event.desc_error, 4'(desc_event.flags)} != want) begin
            fail($sformatf(
                 "descriptor event %h, expected %h",
                 {
                   desc_event.cause, desc_event.desc_error, desc_event.flags
                 },
                 want
                 ));
          end
        end
      end

      if (release_valid) begin
        int line;
        line = tag_line[release_tag];
        if (!tag_busy[release_tag]) fail("release of a free tag");
        if (!desc_final_seen[line_desc[line]] ||
            (line_rejects[line] != 0 && !desc_final_seen[line_desc[line]+1])) begin
          fail($sformatf("tag of line %0d released before its descriptors", line));
        end
        line_released[line]   = 1'b1;
        tag_busy[release_tag] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle_streams();
    beam_valid  = 1'b0;
    tap_valid   = 1'b0;
    beam_marker = '0;
    tap_marker  = '0;
    beam_iq     = '0;
    tap_samples = '0;
  endtask

  task automatic reset_model();
    line_count = 0;
    desc_count = 0;
    next_final = 0;
    next_ipd = 0;
    overflow_drops = 0;
    complete_lines = 0;
    overflow_events = 0;
    lane_store.delete();
    desc_event_queue.delete();
    err_ipd.delete();
    err_final.delete();
    err_data.delete();
    for (int d = 0; d < MAX_DESC; d++) begin
      desc_ipd_seen[d]   = 1'b0;
      desc_final_seen[d] = 1'b0;
    end
  endtask

  task automatic do_reset();
    idle_streams();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    for (int t = 0; t < LINE_TAGS; t++) tag_busy[t] = 1'b0;
    line_status = '0;
    line_ctx = '0;
    line_cfg = '0;
    mem.delete();
    last_b_time = 0;
    reset_model();
    restart_skips = 0;
    rst_n = 1'b1;
  endtask

  task automatic set_ring(int count, int stride);
    cfg             = '0;
    cfg.enable      = 1'b1;
    cfg.ring_base   = 32'h1000_0000 + 32'h0000_00a5;
    cfg.slot_stride = stride;
    cfg.slot_count  = 16'(count);
    cfg.desc_base   = 32'h2000_0100 + 32'h0000_0007;
    ring_cfg        = cfg;
  endtask

  // Disabled, the ring registers rewritten to a ring of its own, enabled
  task automatic move_ring(int round);
    cfg.enable = 1'b0;
    repeat (3) @(negedge clk);
    cfg.ring_base   = 32'h3000_0000 + 32'(round) * 32'h0100_0000;
    cfg.slot_stride = 2048;
    cfg.slot_count  = 16'(3 + round);
    cfg.desc_base   = 32'h4000_0040 + 32'(round) * 32'h0000_1000;
    repeat (3) @(negedge clk);
    cfg.enable = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Plans one line and gives it a tag, a descriptor number and its samples
  task automatic plan_line(int kind, int beams, int samples, int rate, int up_cause, int rejects,
                           output int line);
    int tag;
    line = line_count++;
    while (1) begin
      tag = -1;
      for (int t = 0; t < LINE_TAGS; t++) begin
        if (!tag_busy[t] && tag < 0) tag = t;
      end
      if (tag >= 0) break;
      @(negedge clk);
    end
    tag_busy[tag]         = 1'b1;
    tag_line[tag]         = line;
    line_kind[line]       = kind;
    line_tag[line]        = tag;
    line_beams[line]      = (kind == KIND_BEAM) ? beams : 1;
    line_samples[line]    = (kind == KIND_TOKEN) ? 0 : samples;
    line_lanes[line]      = (kind == KIND_TAP) ? 2 : beams;
    line_rate[line]       = rate;
    line_up_cause[line]   = (kind == KIND_TOKEN) ? 0 : up_cause;
    line_up_at[line]      = (samples > 0) ? $urandom_range(samples - 1) : 0;
    line_tok_cause[line]  = (kind == KIND_TOKEN) ? $urandom_range(3, 1) : 0;
    line_index[line]      = $urandom_range(255);
    line_ts[line]         = $urandom;
    line_members[line]    = (kind == KIND_TOKEN) ? 0 : $urandom_range(15);
    line_flags[line]      = (kind == KIND_TOKEN) ? 0 : $urandom_range(15);
    line_ovr[line]        = (kind == KIND_TOKEN) ? 0 : $urandom_range(65535);
    line_rejects[line]    = rejects;
    line_rej_ts[line]     = $urandom;
    line_rej_index[line]  = $urandom_range(255);
    line_axi_error[line]  = 1'b0;
    line_may_ovf[line]    = 1'b0;
    line_event[line]      = 0;
    line_bursts[line]     = 0;
    line_released[line]   = 1'b0;
    line_error_at[line]   = -1;
    line_desc[line]       = desc_count;
    line_lane_base[line]  = lane_store.size();
    desc_line[desc_count] = line;
    desc_busy[desc_count] = 1'b0;
    desc_count++;
    if (rejects != 0) begin
      desc_line[desc_count] = line;
      desc_busy[desc_count] = 1'b1;
      desc_count++;
    end
    for (int k = 0; k < line_samples[line]; k++) begin
      for (int l = 0; l < line_lanes[line]; l++) begin
        lane_store.push_back($urandom);
      end
    end
  endtask

  task automatic send_line(int line);
    int        tag = line_tag[line];
    line_ctx_t ctx;
    line_cfg_t lcfg;
    ctx                         = '0;
    ctx.seq                     = seq_num_t'(seq_ctx);
    ctx.index                   = line_index_t'(line_index[line]);
    ctx.timestamp               = timestamp_t'(line_ts[line]);
    ctx.cause                   = drop_cause_e'(line_tok_cause[line]);
    ctx.rejects                 = REJECT_COUNT_W'(line_rejects[line]);
    ctx.reject_timestamp        = timestamp_t'(line_rej_ts[line]);
    ctx.reject_index            = line_index_t'(line_rej_index[line]);
    seq_ctx                     = seq_ctx + 1 + $urandom_range(1);
    line_ctx[tag]               = ctx;
    lcfg                        = line_cfg_t'($urandom);
    lcfg.beams_minus_one        = BEAM_W'(line_beams[line] - 1);
    lcfg.out_mode               = (line_kind[line] == KIND_TAP) ? OUT_TAP : OUT_BEAM;
    lcfg.comp_members_minus_one = COMP_COUNT_W'(line_members[line]);
    if (line_kind[line] != KIND_TOKEN) line_cfg[tag] = lcfg;
    line_status[tag]                 = '0;
    line_status[tag].flags           = line_flags_t'(line_flags[line]);
    line_status[tag].overrange_count = OVR_COUNT_W'(line_ovr[line]);

    if (line_kind[line] == KIND_TOKEN) begin
      if ($urandom_range(1)) begin
        beam_valid  = 1'b1;
        beam_marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: line_tag_t'(tag)};
      end else begin
        tap_valid  = 1'b1;
        tap_marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: line_tag_t'(tag)};
      end
      @(negedge clk);
      idle_streams();
      return;
    end

    for (int k = 0; k < line_samples[line]; k++) begin
      marker_t marker;
      if (line_up_cause[line] != 0 && k == line_up_at[line]) begin
        if (line_status[tag].cause == DROP_NONE)
          line_status[tag].cause = drop_cause_e'(line_up_cause[line]);
      end
      marker = '{
          start: k == 0,
          last: k == line_samples[line] - 1,
          token: 1'b0,
          tag: line_tag_t'(tag)
      };
      if (line_kind[line] == KIND_TAP) begin
        logic [31:0] lane0 = lane_store[line_lane_base[line]+2*k];
        logic [31:0] lane1 = lane_store[line_lane_base[line]+2*k+1];
        tap_valid   = 1'b1;
        tap_marker  = marker;
        tap_samples = {lane1[31:16], lane1[15:0], lane0[31:16], lane0[15:0]};
      end else begin
        beam_valid  = 1'b1;
        beam_marker = marker;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          logic [31:0] lane = $urandom;
          if (b < line_beams[line]) lane = lane_store[line_lane_base[line]+line_beams[line]*k+b];
          beam_iq[b].i = lane[15:0];
          beam_iq[b].q = lane[31:16];
        end
      end
      @(negedge clk);
      idle_streams();
      lanes_sent += line_lanes[line];
      if (k == line_samples[line] - 1) line_last_beat[line] = cycle;
      repeat (line_rate[line] - 1) @(negedge clk);
    end
  endtask

  task automatic random_line(int max_samples, int token_pct, int busy_pct, int drop_pct,
                             output int line);
    int kind;
    int beams;
    int rate;
    int samples;
    int up_cause;
    int rejects;
    int pick = $urandom_range(99);
    if (pick < token_pct) kind = KIND_TOKEN;
    else if (pick < token_pct + 15) kind = KIND_TAP;
    else kind = KIND_BEAM;
    beams = $urandom_range(4, 1);
    if (kind == KIND_TAP) rate = 1;
    else if (beams > 2) rate = 2 * $urandom_range(2, 1);
    else rate = $urandom_range(3, 1);
    samples  = $urandom_range(max_samples, 1);
    up_cause = ($urandom_range(99) < drop_pct) ? int'(DROP_WINDOW) + $urandom_range(2) : 0;
    rejects  = ($urandom_range(99) < busy_pct) ? $urandom_range(255, 1) : 0;
    plan_line(kind, beams, samples, rate, up_cause, rejects, line);
  endtask

  task automatic gap();
    repeat ($urandom_range(12)) @(negedge clk);
  endtask

  task automatic wait_drained(string what);
    int waited = 0;
    while (waited < DRAIN_CYCLES) begin
      bit busy = 1'b0;
      for (int t = 0; t < LINE_TAGS; t++) busy |= tag_busy[t];
      if (!busy && open_writes == 0 && desc_event_queue.size() == 0) break;
      @(negedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail($sformatf("%s: not drained", what));
    repeat (20) @(negedge clk);
    for (int d = 0; d < desc_count; d++) begin
      if (!desc_final_seen[d]) fail($sformatf("%s: descriptor %0d never written", what, d));
    end
    for (int l = 0; l < line_count; l++) begin
      if (!line_released[l]) fail($sformatf("%s: line %0d never released", what, l));
      if (line_axi_error[l] && line_event[l] != int'(DROP_AXI))
        fail($sformatf("%s: line %0d AXI event", what, l));
    end
    if (overflow_events != overflow_drops)
      fail($sformatf("%s: %0d OVERFLOW events for %0d drops", what, overflow_events, overflow_drops
           ));
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic scenario_mixed();
    int line;
    do_reset();
    set_ring(8, 4096);
    resp_latency = 32;
    resp_jitter  = 4;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    stall        = 1'b0;
    for (int n = 0; n < 80; n++) begin
      random_line(256, 10, 10, 10, line);
      send_line(line);
      gap();
    end
    wait_drained("mixed");
    $display("mixed: %0d lines, %0d complete", line_count, complete_lines);
  endtask

  // Every beam count and the tap, with lengths around word boundaries
  task automatic scenario_shapes();
    int line;
    do_reset();
    set_ring(16, 2048);
    resp_latency = 4;
    resp_jitter  = 0;
    aw_low_pct   = 0;
    w_low_pct    = 0;
    stall        = 1'b0;
    for (int b = 1; b <= 5; b++) begin
      for (int n = 1; n <= 9; n++) begin
        plan_line((b == 5) ? KIND_TAP : KIND_BEAM, (b == 5) ? 1 : b, n, (b > 2 && b < 5) ? 2 : 1, 0,
                  0, line);
        send_line(line);
      end
    end
    wait_drained("shapes");
    if (complete_lines != line_count) fail("shapes: not every line complete");
  endtask

  task automatic scenario_ring4();
    int line;
    do_reset();
    set_ring(4, 1024);
    resp_latency = 20;
    resp_jitter  = 20;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    stall        = 1'b0;
    for (int n = 0; n < 150; n++) begin
      random_line(40, 10, 5, 5, line);
      send_line(line);
      if ($urandom_range(3) == 0) gap();
    end
    wait_drained("ring4");
    $display("ring4: %0d lines, %0d complete", line_count, complete_lines);
  endtask

  task automatic scenario_errors();
    int line;
    int kinds;
    int axi_lines = 0;
    do_reset();
    set_ring(8, 4096);
    resp_latency = 16;
    resp_jitter  = 8;
    aw_low_pct   = 20;
    w_low_pct    = 20;
    stall        = 1'b0;
    for (int n = 0; n < 60; n++) begin
      random_line(200, 5, 10, 0, line);
      kinds = $urandom_range(5);
      if (line_kind[line] != KIND_TOKEN) begin
        if (kinds == 0) begin
          err_ipd[line_desc[line]] = 1'b1;
          line_axi_error[line] = 1'b1;
        end else if (kinds == 1 && line_words(line) > 16) begin
          err_data[line_desc[line]] = $urandom_range((line_words(line) - 1) / 16);
          line_axi_error[line] = 1'b1;
        end else if (kinds == 2) begin
          err_data[line_desc[line]] = 0;
          line_axi_error[line] = 1'b1;
        end
      end
      if (kinds == 3) err_final[line_desc[line]] = 1'b1;
      if (kinds == 4 && line_rejects[line] != 0) err_final[line_desc[line]+1] = 1'b1;
      send_line(line);
      gap();
    end
    wait_drained("errors");
    for (int l = 0; l < line_count; l++) begin
      int seq;
      seq = line_desc[l];
      if (err_ipd.exists(seq) && (line_bursts[l] != 0 || !desc_ipd_seen[seq])) begin
        fail($sformatf("errors: line %0d in-progress error not taken as the only write", l));
      end
      if (err_data.exists(seq) && line_bursts[l] <= err_data[seq]) begin
        fail($sformatf("errors: line %0d burst %0d never written", l, err_data[seq]));
      end
      if (line_axi_error[l]) axi_lines++;
    end
    $display("errors: %0d lines, %0d AXI drops, %0d descriptor errors", line_count, axi_lines,
             err_final.size());
    if (axi_lines == 0 || err_final.size() == 0 || err_ipd.size() == 0)
      fail("errors: an error kind was not injected");
  endtask

  // The slave stalls while long lines stream in, so the FIFO overflows
  task automatic scenario_overflow();
    int line;
    do_reset();
    set_ring(8, 32768);
    resp_latency = 32;
    resp_jitter  = 0;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    stall        = 1'b0;
    fork
      begin
        repeat (1500) @(negedge clk);
        stall = 1'b1;
        repeat (2500) @(negedge clk);
        stall = 1'b0;
      end
      begin
        for (int n = 0; n < 12; n++) begin
          plan_line(KIND_BEAM, 4, 700, 2, 0, 0, line);
          line_may_ovf[line] = 1'b1;
          send_line(line);
          if (n == 6) begin
            plan_line(KIND_TOKEN, 1, 0, 1, 0, 0, line);
            send_line(line);
          end
        end
      end
    join
    wait_drained("overflow");
    if (overflow_drops == 0) fail("overflow: no line overflowed");
    if (!desc_final_seen[desc_count-1] || desc_cause_seen[desc_count-1] != 0) begin
      fail("overflow: last line not complete after the stall");
    end
    $display("overflow: %0d of %0d lines dropped", overflow_drops, line_count);
  endtask

  // Lines longer than their slot are dropped before they pass its end
  task automatic scenario_slot_size();
    int line;
    do_reset();
    set_ring(6, 512);
    resp_latency = 8;
    resp_jitter  = 4;
    aw_low_pct   = 10;
    w_low_pct    = 10;
    stall        = 1'b0;
    for (int n = 0; n < 40; n++) begin
      plan_line(KIND_BEAM, $urandom_range(4, 1), $urandom_range(60, 1), 2, 0, 0, line);
      send_line(line);
    end
    wait_drained("slot size");
    if (overflow_drops == 0 || complete_lines == 0) fail("slot size: no mix of drops and lines");
  endtask

  // Disable and enable again without a reset: numbering starts over
  task automatic scenario_restart();
    int line;
    do_reset();
    set_ring(5, 1024);
    resp_latency = 10;
    resp_jitter  = 10;
    aw_low_pct   = 20;
    w_low_pct    = 20;
    stall        = 1'b0;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 12; n++) begin
        random_line(50, 10, 10, 5, line);
        send_line(line);
        gap();
      end
      wait_drained("restart");
      cfg.enable = 1'b0;
      repeat (4) @(negedge clk);
      reset_model();
      cfg.enable = 1'b1;
      repeat (2) @(negedge clk);
    end
    if (restart_skips != 0) fail("restart: a restart after draining was reported as skipped");
  endtask

  // Enabled again while descriptors are owed, with the ring registers
  // rewritten while disabled. Rounds 0 and 2 send the first line of the new
  // run while responses are held: numbering and ring go on and the skip is
  // reported once. Round 1 lets the debt drain after the enable and before
  // the first line: numbering restarts in the new ring.
  task automatic scenario_restart_owed();
    int line;
    int skips_before;
    do_reset();
    set_ring(5, 1024);
    resp_latency = 10;
    resp_jitter  = 10;
    aw_low_pct   = 20;
    w_low_pct    = 20;
    stall        = 1'b0;
    for (int round = 0; round < 3; round++) begin
      hold_b = 1'b1;
      for (int n = 0; n < 3; n++) begin
        random_line(24, 10, 10, 0, line);
        send_line(line);
      end
      repeat (20) @(negedge clk);
      if (open_writes == 0) fail($sformatf("restart owed: round %0d owes nothing", round));
      skips_before = restart_skips;
      move_ring(round);

      if (round == 1) begin
        hold_b = 1'b0;
        wait_drained("restart owed, drained");
        reset_model();
        ring_cfg = cfg;
      end

      // First line of the new run
      random_line(24, 10, 10, 0, line);
      send_line(line);
      repeat (10) @(negedge clk);
      if (restart_skips != skips_before + ((round == 1) ? 0 : 1)) begin
        fail($sformatf("restart owed: round %0d reported %0d skips", round,
                       restart_skips - skips_before));
      end
      hold_b = 1'b0;

      for (int n = 0; n < 8; n++) begin
        random_line(50, 10, 10, 5, line);
        send_line(line);
        gap();
      end
      wait_drained("restart owed");
      if (restart_skips != skips_before + ((round == 1) ? 0 : 1)) begin
        fail($sformatf("restart owed: round %0d skips counted late", round));
      end
      $display("restart owed: round %0d, %0d descriptors, %0d skips", round, desc_count,
               restart_skips);
    end
  endtask

  // Back-to-back long lines at the highest input rates and the slowest
  // slave of the throughput target lose nothing
  task automatic scenario_throughput();
    int line;
    longint worst = 0;
    do_reset();
    set_ring(8, 65536);
    resp_latency = 32;
    resp_jitter  = 0;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    stall        = 1'b0;
    for (int n = 0; n < 6; n++) begin
      case (n % 3)
        0: plan_line(KIND_BEAM, 4, 2500, 2, 0, 0, line);
        1: plan_line(KIND_TAP, 1, 5000, 1, 0, 0, line);
        default: plan_line(KIND_BEAM, 2, 5000, 1, 0, 0, line);
      endcase
      send_line(line);
      repeat (16) @(negedge clk);
    end
    wait_drained("throughput");
    if (complete_lines != line_count) fail("throughput: lines dropped");
    for (int l = 0; l < line_count; l++) begin
      if (line_last_write[l] - line_last_beat[l] > worst)
        worst = line_last_write[l] - line_last_beat[l];
    end
    $display("throughput: %0d lines complete, last sample to last data write at most %0d cycles",
             line_count, worst);
  endtask

  // Latency through an idle unit to a slave that is always ready
  task automatic scenario_latency();
    int line;
    longint worst = 0;
    do_reset();
    set_ring(8, 8192);
    resp_latency = 2;
    resp_jitter  = 0;
    aw_low_pct   = 0;
    w_low_pct    = 0;
    stall        = 1'b0;
    for (int n = 1; n <= 4; n++) begin
      plan_line(KIND_BEAM, n, 301, 2, 0, 0, line);
      send_line(line);
      repeat (40) @(negedge clk);
    end
    wait_drained("latency");
    for (int l = 0; l < line_count; l++) begin
      if (line_last_write[l] - line_last_beat[l] > worst)
        worst = line_last_write[l] - line_last_beat[l];
    end
    $display("latency: last sample to its last data beat accepted in %0d cycles", worst);
    if (worst > LATENCY_LIMIT) fail($sformatf("latency %0d cycles", worst));
  endtask

  // Responses held back: eight transactions go out, the ninth waits until a
  // response returns, and data and descriptors stay in order
  task automatic scenario_outstanding();
    int line;
    int first_line;
    do_reset();
    set_ring(4, 8192);
    resp_latency = 2;
    resp_jitter  = 0;
    aw_low_pct   = 0;
    w_low_pct    = 0;
    stall        = 1'b0;
    for (int round = 0; round < 3; round++) begin
      open_peak        = 0;
      lanes_sent       = 0;
      words_written    = 0;
      full_cycles      = 0;
      aw_at_full       = 0;
      aw_after_release = 0;
      release_cycle    = 0;
      hold_b           = 1'b0;
      fork
        begin
          for (int n = 0; n < 3; n++) begin
            plan_line((n == 1) ? KIND_TAP : KIND_BEAM, 4, 160 + 40 * round, 2, 0, 0, line);
            if (n == 0) first_line = line;
            send_line(line);
          end
        end
        begin
          // The in-progress descriptor is acknowledged, then responses are
          // held until eight writes are out and more data is buffered
          int waited = 0;
          while (line_count == 0 || line_bursts[first_line] == 0) @(negedge clk);
          hold_b = 1'b1;
          while ((open_writes < AXI_MAX_OUTSTANDING || full_cycles < 150) && waited < 5000) begin
            @(negedge clk);
            waited++;
          end
          if (open_writes != AXI_MAX_OUTSTANDING) begin
            fail($sformatf("outstanding: %0d writes outstanding with responses held", open_writes));
          end
          // A whole burst is buffered behind the eight, so the ninth waited
          if (lanes_sent / 4 - words_written < AXI_BURST_BEATS) begin
            fail($sformatf("outstanding: only %0d words waiting", lanes_sent / 4 - words_written));
          end
          $display("outstanding: %0d words buffered behind eight writes",
                   lanes_sent / 4 - words_written);
          release_cycle = cycle;
          hold_b = 1'b0;
        end
      join
      wait_drained("outstanding");
      if (open_peak != AXI_MAX_OUTSTANDING || full_cycles < 150) begin
        fail($sformatf("outstanding: peak %0d, %0d cycles at eight", open_peak, full_cycles));
      end
      if (aw_at_full != 0) fail("outstanding: a ninth address was accepted");
      if (aw_after_release == 0) fail("outstanding: no address after the responses returned");
      if (complete_lines != line_count) fail("outstanding: lines dropped");
      $display(
          "outstanding: round %0d, %0d cycles with eight writes outstanding, %0d lines complete",
          round, full_cycles, complete_lines);
    end
  endtask

  // Reset in the middle of a line, then normal traffic
  task automatic scenario_reset();
    int line;
    do_reset();
    set_ring(8, 4096);
    resp_latency = 32;
    resp_jitter  = 0;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    stall        = 1'b0;
    fork
      begin
        for (int n = 0; n < 20; n++) begin
          random_line(200, 10, 10, 10, line);
          send_line(line);
        end
      end
      begin
        repeat (700) @(negedge clk);
      end
    join_any
    disable fork;
    do_reset();
    for (int n = 0; n < 20; n++) begin
      random_line(200, 10, 10, 10, line);
      send_line(line);
      gap();
    end
    wait_drained("reset");
  endtask

  // Responses owed across a reset of the block alone are taken and dropped
  task automatic scenario_stray();
    int line;
    int owed;
    do_reset();
    set_ring(8, 4096);
    resp_latency = 200;
    resp_jitter  = 0;
    aw_low_pct   = 0;
    w_low_pct    = 0;
    stall        = 1'b0;
    for (int n = 0; n < 3; n++) begin
      random_line(64, 0, 0, 0, line);
      send_line(line);
    end
    for (int c = 0; c < 2000 && b_queue.size() < 2; c++) @(negedge clk);
    keep_b = 1'b1;
    do_reset();
    keep_b = 1'b0;
    owed = b_queue.size();
    if (owed < 2) fail($sformatf("%0d responses owed across the reset", owed));
    $display("stray: %0d responses owed across the reset", owed);
    for (int c = 0; c < 2000 && b_queue.size() != 0; c++) @(negedge clk);
    if (b_queue.size() != 0) fail("owed responses not taken after reset");
    if (bready !== 1'b1) fail("BREADY low after the owed responses");
    resp_latency = 32;
    aw_low_pct   = 30;
    w_low_pct    = 30;
    for (int n = 0; n < 10; n++) begin
      random_line(200, 10, 10, 10, line);
      send_line(line);
      gap();
    end
    wait_drained("stray");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    seq_ctx = 0;
    set_ring(8, 4096);
    do_reset();

    test_name = "dma_shapes";
    scenario_shapes();
    test_name = "dma_mixed";
    scenario_mixed();
    test_name = "dma_ring4";
    scenario_ring4();
    test_name = "dma_errors";
    scenario_errors();
    test_name = "dma_overflow";
    scenario_overflow();
    test_name = "dma_slot_size";
    scenario_slot_size();
    test_name = "dma_restart";
    scenario_restart();
    test_name = "dma_restart_owed";
    scenario_restart_owed();
    test_name = "dma_throughput";
    scenario_throughput();
    test_name = "dma_latency";
    scenario_latency();
    test_name = "dma_outstanding";
    scenario_outstanding();
    test_name = "dma_reset";
    scenario_reset();
    test_name = "dma_stray";
    scenario_stray();

    test_name = "dma";
    $display("cycles %0d", cycle);
    if (errors == 0) $display("PASS dma");
    $finish;
  end

endmodule
/*verilator coverage_on*/
