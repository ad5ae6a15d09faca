// ============================================================================
// tb_mbf_seq_checker.sv : random run of the sequencer queue properties
// ============================================================================

`timescale 1ns / 1ps

module tb_mbf_seq_checker;
  import mbf_pkg::*;

  localparam int CYCLES = 40000;
  localparam int PHASE = 4000;
  localparam int SATURATE = 70000;
  localparam int WATCHDOG = CYCLES + SATURATE + 1000;
  localparam int INTAKE_DEPTH = 5;

  logic                                clk = 1'b0;
  logic                                rst_n;
  regs_cfg_t                           cfg;
  logic                                tx_trigger;
  tx_desc_t                            tx_desc;
  timestamp_t                          sample_count;
  logic        [GAP_COUNT_W-1:0]       gap_count;
  logic                                req_valid;
  line_req_t                           req;
  logic                                req_ready;
  logic                                free_valid;
  line_tag_t                           free_tag;
  logic                                alloc;
  line_ctx_t                           alloc_ctx;
  line_event_t                         line_event;
  logic                                seq_lt_req;
  logic                                seq_lt_gnt;
  logic                                seq_yield;
  line_index_t                         seq_lt_index;
  logic        [            1:0][63:0] seq_lt_rdata;
  logic                                seq_lt_written;
  line_index_t                         seq_lt_written_index;
  logic        [            1:0][63:0] seq_entry0;
  bank_set_t                           bank_active;
  bank_set_t                           swap_pending;
  bank_set_t                           swap_frame;
  bank_set_t                           swap_apply;
  logic                                walk_we;
  line_index_t                         walk_wdata;
  line_index_t                         walk_pos;
  logic                                early_trigger;
  logic                                trigger_lost;
  logic        [            2:0]       queue_count;
  logic        [            2:0]       options;
  logic                                track;
  logic                                lossless;
  logic                                spaced;

  always #5 clk = ~clk;

  mbf_seq #(
      .INTAKE_DEPTH(INTAKE_DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_tx_trigger    (tx_trigger),
      .i_tx_desc       (tx_desc),
      .i_sample_count  (sample_count),
      .i_gap_count     (gap_count),
      .i_adc_valid     (1'b1),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_free_valid    (free_valid),
      .i_free_tag      (free_tag),
      .o_alloc         (alloc),
      .o_alloc_ctx     (alloc_ctx),
      .o_event         (line_event),
      .o_seq_lt_req    (seq_lt_req),
      .o_seq_lt_index  (seq_lt_index),
      .i_seq_lt_gnt    (seq_lt_gnt),
      .i_seq_yield     (seq_yield),
      .i_seq_lt_rdata  (seq_lt_rdata),
      .i_seq_lt_written(seq_lt_written),
      .i_seq_lt_written_index(seq_lt_written_index),
      .i_seq_entry0    (seq_entry0),
      .i_bank_active   (bank_active),
      .i_swap_pending  (swap_pending),
      .i_swap_frame    (swap_frame),
      .o_swap_apply    (swap_apply),
      .i_walk_we       (walk_we),
      .i_walk_wdata    (walk_wdata),
      .o_walk_pos      (walk_pos),
      .o_early_trigger (early_trigger),
      .o_trigger_lost  (trigger_lost),
      .o_queue_count   (queue_count),
      .o_options       (options)
  );

  mbf_seq_checker #(
      .INTAKE_DEPTH(INTAKE_DEPTH)
  ) u_check (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (cfg.enable),
      .i_tx_trigger    (tx_trigger),
      .i_tx_desc       (tx_desc),
      .i_sample_count  (sample_count),
      .i_gap_count     (gap_count),
      .i_req_valid     (req_valid),
      .i_req           (req),
      .i_req_ready     (req_ready),
      .i_free_valid    (free_valid),
      .i_free_tag      (free_tag),
      .i_alloc         (alloc),
      .i_alloc_ctx     (alloc_ctx),
      .i_seq_lt_written(seq_lt_written),
      .i_seq_lt_req    (seq_lt_req),
      .i_seq_lt_gnt    (seq_lt_gnt),
      .i_seq_yield     (seq_yield),
      .i_event         (line_event),
      .i_walk_we       (walk_we),
      .i_trigger_lost  (trigger_lost),
      .i_queue_count   (queue_count),
      .i_decide        (u_dut.decide),
      .i_frame_changed (u_dut.u_walk.frame_changed),
      .i_carry         (u_dut.u_decide.carry),
      .i_walk_pos      (walk_pos),
      .i_stream_owned  (u_dut.u_walk.owned),
      .i_stream_head   (u_dut.u_walk.head_valid),
      .i_restart_valid (u_dut.u_walk.restart_valid_r),
      .i_restart_index (u_dut.u_walk.restart_index_r),
      .i_restart_target(u_dut.u_walk.restart_target),
      .i_track         (track),
      .i_lossless      (lossless),
      .i_spaced        (spaced)
  );

  // --------------------------------------------------------------------------
  // Line-table words: few descriptors, so that entries match and mismatch
  // --------------------------------------------------------------------------
  function automatic logic [63:0] random_word0();
    logic [63:0] word;
    word        = {$urandom, $urandom};
    word[0]     = ($urandom_range(7) != 0);
    word[8:1]   = 8'($urandom_range(3));
    word[10:9]  = ($urandom_range(3) == 0) ? 2'($urandom) : 2'd0;
    word[21:18] = ($urandom_range(3) == 0) ? 4'($urandom) : 4'd0;
    word[49:34] = 16'($urandom_range(1, 64));
    word[63:50] = 14'h2000 | 14'($urandom);
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int   cycle;
  int   accepts = 0;
  int   tokens = 0;
  int   busy_runs = 0;
  int   saturated_runs = 0;
  int   losses = 0;
  int   run_items = 0;
  int   undecided = 0;
  int   refused = 0;
  int   lossless_triggers = 0;
  int   back_to_back = 0;
  int   drained = 0;
  int   spaced_triggers = 0;
  int   spaced_waits = 0;
  logic trigger_last = 1'b0;
  logic written_last = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
    end else begin
      sample_count <= sample_count + 1'b1;
      accepts += int'(alloc);
      tokens += int'(alloc && (alloc_ctx.cause != DROP_NONE));
      busy_runs += int'(alloc && (u_dut.u_decide.tail_ctx_r.rejects != '0));
      saturated_runs += int'(!alloc && (alloc_ctx.rejects == '1));
      losses += int'(trigger_lost);
      run_items += int'(alloc && (alloc_ctx.cause == DROP_BUSY));
      undecided += int'(u_dut.overflow);
      refused += int'(seq_lt_req && !seq_lt_gnt);
      lossless_triggers += int'(lossless && tx_trigger);
      back_to_back += int'(lossless && tx_trigger && trigger_last);
      drained += int'(lossless && u_check.drained_r);
      spaced_triggers += int'(spaced && tx_trigger && cfg.enable);
      spaced_waits += int'(spaced && tx_trigger && cfg.enable && (u_check.intake_count != '0));
      trigger_last <= tx_trigger;
      written_last <= seq_lt_written;
    end
  end

  task automatic drive(int mode);
    // mode 0: dense triggers, 1: consumer stalled, 2: triggers in bursts down
    // to one per cycle under the interface rules, which lose nothing
    logic quiet;
    logic spacing;
    lossless <= (mode == 2);

    // The last lossless phase keeps triggers two or more cycles apart, lets
    // the walk and frame writes meet waiting triggers and paces the register
    // bus. Its check starts once the phase before has drained.
    spacing = (mode == 2) && ((cycle / PHASE) == 8);
    spaced <= spacing && ((cycle % PHASE) >= 200);

    if (spacing) begin
      tx_trigger <= !trigger_last && ($urandom_range(3) != 0);
    end else if (mode == 2) begin
      // Bursts of triggers every cycle or every second cycle, then pauses.
      // In the phase after the mid-run reset the triggers also stop ahead of
      // each walk write, so that the intake has drained when it comes.
      quiet = (((cycle / 40) % 3) == 2)
          || (((cycle / PHASE) == 5) && ((cycle % 400) >= 88) && ((cycle % 400) < 103));
      tx_trigger <= !quiet && (((cycle / 80) % 2 == 0) || (cycle % 2 == 0));
    end else begin
      tx_trigger <= ($urandom_range(99) < ((mode == 1) ? 30 : 15));
    end
    tx_desc   <= tx_desc_t'($urandom_range(3));
    gap_count <= GAP_COUNT_W'($urandom);

    // A stall of most of the phase grows BUSY runs past saturation
    if (mode == 1) begin
      req_ready <= ((cycle % PHASE) > (PHASE - 500)) && ($urandom_range(1) == 0);
    end else begin
      req_ready <= ($urandom_range(99) < 60);
    end
    free_tag <= line_tag_t'($urandom);
    if ((mode == 2) && (queue_count == '0)) begin
      free_valid <= 1'b1;
    end else begin
      free_valid <= ($urandom_range(99) < 85);
    end

    // Line setup takes the table for 16 cycles at a time, and the register
    // bus makes the sequencer pause now and then
    if (mode == 2) begin
      seq_lt_gnt <= 1'b1;
      seq_yield  <= 1'b0;
    end else begin
      seq_lt_gnt <= ((cycle % 64) >= 16) || ((cycle / 64) % 3 != 0);
      seq_yield  <= ($urandom_range(49) == 0);
    end

    seq_lt_rdata <= {random_word0(), random_word0()};
    seq_entry0   <= {random_word0(), random_word0()};

    // The register file takes no table write while the sequencer reads, and
    // flags a word 0 write in the cycle after it lands
    seq_lt_written_index <= line_index_t'($urandom_range(3));
    if (spacing) begin
      seq_lt_written <= !seq_lt_req && !written_last && ($urandom_range(1) == 0);
    end else if (mode == 2) begin
      seq_lt_written <= !seq_lt_req && ($urandom_range(3) == 0);
    end else begin
      seq_lt_written <= ($urandom_range(19) == 0);
    end

    bank_active  <= bank_set_t'($urandom);
    swap_pending <= ($urandom_range(7) == 0) ? bank_set_t'($urandom) : '0;
    swap_frame   <= bank_set_t'($urandom);
    track        <= ($urandom_range(3) == 0);
    walk_wdata   <= line_index_t'($urandom_range(7));

    // Walk writes only while disabled, and the enable write follows at least
    // two cycles later, as APB transfers do
    if (mode != 2) begin
      walk_we <= ($urandom_range(199) == 0);
      if ($urandom_range(499) == 0) begin
        cfg.enable       <= 1'b0;
        cfg.frame_length <= 9'($urandom_range(1, 12));
      end else begin
        cfg.enable <= 1'b1;
      end
    end else if ((cycle % 400) == 100) begin
      cfg.enable <= 1'b0;
      walk_we    <= 1'b0;
    end else if ((cycle % 400) == 102) begin
      walk_we <= 1'b1;
    end else if ((cycle % 400) == 103) begin
      walk_we <= 1'b0;
    end else if (spacing && ((cycle % 400) == 104)) begin
      cfg.frame_length <= 9'($urandom_range(1, 12));
    end else if ((cycle % 400) == 105) begin
      cfg.enable <= !spacing;
    end else if ((cycle % 400) == 106) begin
      cfg.enable <= 1'b1;
    end else begin
      walk_we <= 1'b0;
    end
  endtask

  initial begin
    // Losses are part of the stimulus here, so the sequencer's own loss
    // assertions are off and the checker compares the loss flag instead
    $assertoff(0, u_dut.u_decide.a_trigger_recorded);

    rst_n            = 1'b0;
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.frame_length = 9'd8;
    tx_trigger       = 1'b0;
    tx_desc          = '0;
    gap_count        = '0;
    req_ready        = 1'b0;
    free_valid       = 1'b0;
    free_tag         = '0;
    seq_lt_rdata     = '0;
    seq_lt_written   = 1'b0;
    seq_lt_written_index = '0;
    seq_lt_gnt       = 1'b1;
    seq_yield        = 1'b0;
    seq_entry0       = '0;
    bank_active      = '0;
    swap_pending     = '0;
    swap_frame       = '0;
    walk_we          = 1'b0;
    walk_wdata       = '0;
    track            = 1'b0;
    lossless         = 1'b0;
    spaced           = 1'b0;
    repeat (4) @(posedge clk);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n <= ((cycle % (5 * PHASE)) != (5 * PHASE - 1));
      drive((cycle / PHASE) % 3);
    end
    // A trigger in every cycle into a full queue for longer than a run can
    // count: the newest line's run saturates and later triggers are lost
    for (int n = 0; n < SATURATE; n++) begin
      @(negedge clk);
      rst_n          <= 1'b1;
      lossless       <= 1'b0;
      spaced         <= 1'b0;
      cfg.enable     <= 1'b1;
      walk_we        <= 1'b0;
      seq_lt_written <= 1'b0;
      seq_lt_gnt     <= 1'b1;
      seq_yield      <= 1'b0;
      free_valid     <= 1'b1;
      req_ready      <= 1'b0;
      tx_trigger     <= 1'b1;
    end
    @(negedge clk);
    tx_trigger <= 1'b0;
    repeat (4) @(posedge clk);

    $display(
        "accepts %0d, tokens %0d, BUSY runs %0d, saturated runs %0d, losses %0d, run items %0d, undecided %0d, refused reads %0d, lossless triggers %0d, back to back %0d, drained cycles %0d, spaced triggers %0d, spaced triggers that wait %0d",
        accepts, tokens, busy_runs, saturated_runs, losses, run_items, undecided, refused,
        lossless_triggers, back_to_back, drained, spaced_triggers, spaced_waits);
    if ((accepts < 1000) || (tokens == 0) || (busy_runs == 0) || (saturated_runs == 0)
        || (losses == 0) || (run_items == 0) || (undecided == 0) || (refused == 0)
        || (lossless_triggers < 1000) || (back_to_back < 1000) || (drained < 3000)
        || (spaced_triggers < 1000) || (spaced_waits < 100)) begin
      $display("FAIL tb_mbf_seq_checker stimulus missed a case");
      $fatal(1);
    end
    $display("PASS tb_mbf_seq_checker");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("FAIL tb_mbf_seq_checker watchdog");
    $fatal(1);
  end

endmodule
