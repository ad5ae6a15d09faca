// ============================================================================
// mbf_seq.sv : scan sequencer, trigger intake and firing queue
// ============================================================================

module mbf_seq
  import mbf_pkg::*;
  import mbf_seq_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1,
    // Covers the decisions lost to one line setup at a trigger per cycle
    parameter int INTAKE_DEPTH = 20
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the enable and the frame length are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_cfg_t                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Transmit sequencer and time base
    input  logic                                i_tx_trigger,
    input  tx_desc_t                            i_tx_desc,
    input  timestamp_t                          i_sample_count,
    input  logic        [GAP_COUNT_W-1:0]       i_gap_count,
    input  logic                                i_adc_valid,
    // Firing queue head
    output logic                                o_req_valid,
    output line_req_t                           o_req,
    input  logic                                i_req_ready,
    // Tag allocation
    input  logic                                i_free_valid,
    input  line_tag_t                           i_free_tag,
    output logic                                o_alloc,
    output line_ctx_t                           o_alloc_ctx,
    output line_event_t                         o_event,
    // Line-table word 0 of both banks, data two cycles after the grant
    output logic                                o_seq_lt_req,
    output line_index_t                         o_seq_lt_index,
    input  logic                                i_seq_lt_gnt,
    input  logic                                i_seq_yield,
    input  logic        [            1:0][63:0] i_seq_lt_rdata,
    input  logic                                i_seq_lt_written,
    input  line_index_t                         i_seq_lt_written_index,
    input  logic        [            1:0][63:0] i_seq_entry0,
    // Banks
    input  bank_set_t                           i_bank_active,
    input  bank_set_t                           i_swap_pending,
    input  bank_set_t                           i_swap_frame,
    output bank_set_t                           o_swap_apply,
    // Walk position
    input  logic                                i_walk_we,
    input  line_index_t                         i_walk_wdata,
    output line_index_t                         o_walk_pos,
    // Status
    output logic                                o_early_trigger,
    output logic                                o_trigger_lost,
    output logic        [            2:0]       o_queue_count,
    output logic        [            2:0]       o_options,
    output logic                                o_trigger_waiting
);

  // ==========================================================================
  // Trigger intake
  // ==========================================================================
  logic      intake_valid;
  trigger_t  head;
  overflow_t head_overflow;
  logic      overflow_lost;
  logic      decide;

  // Read by the unit testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      overflow;
  logic      written_hit;
  run_t      own_r;
  /* verilator lint_on UNUSEDSIGNAL */

  mbf_seq_intake #(
      .INTAKE_DEPTH(INTAKE_DEPTH)
  ) u_intake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_cfg.enable),
      .i_tx_trigger   (i_tx_trigger),
      .i_tx_desc      (i_tx_desc),
      .i_sample_count (i_sample_count),
      .i_gap_count    (i_gap_count),
      .i_adc_valid    (i_adc_valid),
      .i_decide       (decide),
      .o_valid        (intake_valid),
      .o_head         (head),
      .o_head_overflow(head_overflow),
      .o_overflow     (overflow),
      .o_overflow_lost(overflow_lost)
  );

  // ==========================================================================
  // Walk and word 0 of its entry
  // ==========================================================================
  logic                    restart;
  line_index_t             walk_next;
  logic        [1:0][63:0] walk_word;
  logic                    word_ready;

  mbf_seq_walk u_walk (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_frame_length        (i_cfg.frame_length),
      .i_decide              (decide),
      .i_restart             (restart),
      .o_seq_lt_req          (o_seq_lt_req),
      .o_seq_lt_index        (o_seq_lt_index),
      .i_seq_lt_gnt          (i_seq_lt_gnt),
      .i_seq_yield           (i_seq_yield),
      .i_seq_lt_rdata        (i_seq_lt_rdata),
      .i_seq_lt_written      (i_seq_lt_written),
      .i_seq_lt_written_index(i_seq_lt_written_index),
      .i_walk_we             (i_walk_we),
      .i_walk_wdata          (i_walk_wdata),
      .o_walk_pos            (o_walk_pos),
      .o_walk_next           (walk_next),
      .o_word                (walk_word),
      .o_word_ready          (word_ready),
      .o_written_hit         (written_hit)
  );

  // ==========================================================================
  // Decision, BUSY runs and contexts
  // ==========================================================================
  logic      [QUEUE_PTR_W:0] queue_count;
  logic                      alloc;
  line_req_t                 queue_entry;

  mbf_seq_decide #(
      .HAS_COMPOUND(HAS_COMPOUND),
      .HAS_TAP     (HAS_TAP),
      .HAS_WAVE_TX (HAS_WAVE_TX)
  ) u_decide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_cfg.enable),
      .i_intake_valid (intake_valid),
      .i_head         (head),
      .i_head_overflow(head_overflow),
      .i_overflow_lost(overflow_lost),
      .i_walk_pos     (o_walk_pos),
      .i_walk_next    (walk_next),
      .i_word         (walk_word),
      .i_word_ready   (word_ready),
      .i_seq_entry0   (i_seq_entry0),
      .i_seq_yield    (i_seq_yield),
      .o_decide       (decide),
      .o_restart      (restart),
      .i_bank_active  (i_bank_active),
      .i_swap_pending (i_swap_pending),
      .i_swap_frame   (i_swap_frame),
      .o_swap_apply   (o_swap_apply),
      .i_queue_count  (queue_count),
      .i_free_valid   (i_free_valid),
      .i_free_tag     (i_free_tag),
      .o_alloc        (alloc),
      .o_alloc_ctx    (o_alloc_ctx),
      .o_queue_entry  (queue_entry),
      .o_own_run      (own_r),
      .o_event        (o_event),
      .o_early_trigger(o_early_trigger),
      .o_trigger_lost (o_trigger_lost)
  );

  // ==========================================================================
  // Firing queue
  // ==========================================================================
  mbf_seq_queue u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (alloc),
      .i_entry    (queue_entry),
      .o_count    (queue_count),
      .o_req_valid(o_req_valid),
      .o_req      (o_req),
      .i_req_ready(i_req_ready)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign o_alloc           = alloc;
  assign o_queue_count     = queue_count;
  assign o_options         = {HAS_WAVE_TX, HAS_TAP, HAS_COMPOUND};
  assign o_trigger_waiting = intake_valid;

endmodule
