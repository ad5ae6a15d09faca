// ============================================================================
// mbf_dma_checker.sv : DMA descriptor order properties for simulation
// ============================================================================

module mbf_dma_checker
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int RECORDS = 4,
    localparam int REC_W   = $clog2(RECORDS)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // DMA input stream
    input logic       i_beat,
    input marker_t    i_marker,
    input logic       i_busy,
    // Grants and descriptors inside the DMA
    input logic       i_ipd_grant,
    input logic       i_data_grant,
    input logic       i_final_grant,
    input logic       i_busy_grant,
    input rec_index_t i_issue_rec,
    input rec_index_t i_final_rec,
    input desc_t      i_ipd_desc,
    input desc_t      i_final_desc,
    // AXI handshakes
    input logic       i_aw_fire,
    input logic       i_wlast_fire,
    input logic       i_b_fire,
    input logic       i_b_error,
    input logic       i_release
);

  localparam int REC_PTR_W = REC_W + 1;

  logic                            line_open;
  logic      [          7:0]       line_beats;
  line_tag_t                       line_tag;
  logic      [REC_PTR_W-1:0]       in_flight;
  logic      [    REC_W-1:0]       model_final_rec;
  logic                            busy_next;
  logic      [  RECORDS-1:0]       started;
  logic      [  RECORDS-1:0]       ended;
  logic      [  RECORDS-1:0]       token;
  logic      [  RECORDS-1:0]       busy;
  logic      [  RECORDS-1:0]       ipd_sent;
  logic      [  RECORDS-1:0]       ipd_acked;
  logic      [  RECORDS-1:0]       ipd_ok;
  logic      [  RECORDS-1:0]       error;
  logic      [  RECORDS-1:0][ 3:0] data_open;
  logic      [  RECORDS-1:0][31:0] seq;
  logic      [          4:0]       loaded;
  logic      [          4:0]       aw_open;
  logic      [          4:0]       w_ahead;
  logic      [    REC_W-1:0]       final_index;
  logic      [    REC_W-1:0]       issue_index;

  mbf_dma_shadow #(
      .RECORDS(RECORDS)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (i_beat),
      .i_marker     (i_marker),
      .i_busy       (i_busy),
      .i_ipd_grant  (i_ipd_grant),
      .i_data_grant (i_data_grant),
      .i_final_grant(i_final_grant),
      .i_busy_grant (i_busy_grant),
      .i_issue_rec  (i_issue_rec),
      .i_final_rec  (i_final_rec),
      .i_aw_fire    (i_aw_fire),
      .i_wlast_fire (i_wlast_fire),
      .i_b_fire     (i_b_fire),
      .i_b_error    (i_b_error),
      .i_release    (i_release),
      .o_line_open  (line_open),
      .o_line_beats (line_beats),
      .o_line_tag   (line_tag),
      .o_in_flight  (in_flight),
      .o_final_rec  (model_final_rec),
      .o_busy_next  (busy_next),
      .o_started    (started),
      .o_ended      (ended),
      .o_token      (token),
      .o_busy       (busy),
      .o_ipd_sent   (ipd_sent),
      .o_ipd_acked  (ipd_acked),
      .o_ipd_ok     (ipd_ok),
      .o_error      (error),
      .o_data_open  (data_open),
      .o_seq        (seq),
      .o_loaded     (loaded),
      .o_aw_open    (aw_open),
      .o_w_ahead    (w_ahead)
  );

  assign final_index = i_final_rec[REC_W-1:0];
  assign issue_index = i_issue_rec[REC_W-1:0];

  // --------------------------------------------------------------------------
  // One final descriptor per line, in sequence order
  // --------------------------------------------------------------------------
  a_final_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_final_grant |-> final_index == model_final_rec);
  a_final_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_final_grant |-> started[final_index] && !busy_next);
  a_final_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_final_grant |-> i_final_desc.seq == seq[final_index]);
  a_final_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_final_grant |-> i_final_desc.state inside {DESC_COMPLETE, DESC_DROPPED});
  a_final_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_final_grant |-> ended[final_index] && data_open[final_index] == '0);
  a_busy_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy_grant |-> final_index == model_final_rec && busy_next && busy[final_index]);
  a_busy_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy_grant |-> i_final_desc.seq == seq[final_index] + 32'd1);
  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy_grant |-> i_final_desc.state == DESC_DROPPED);

  // --------------------------------------------------------------------------
  // Data only between an acknowledged in-progress descriptor and an error
  // --------------------------------------------------------------------------
  a_ipd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ipd_grant |-> started[issue_index] && !token[issue_index] && !ipd_sent[issue_index]);
  a_ipd_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ipd_grant |-> i_ipd_desc.seq == seq[issue_index]);
  a_ipd_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ipd_grant |-> i_ipd_desc.state == DESC_IN_PROGRESS);
  a_data_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_grant |-> started[issue_index] && ipd_ok[issue_index]);
  a_data_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_grant |-> !error[issue_index]);

  // --------------------------------------------------------------------------
  // At most eight writes outstanding
  // --------------------------------------------------------------------------
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_open <= 5'(AXI_MAX_OUTSTANDING));
  a_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded <= 5'(AXI_MAX_OUTSTANDING));

  // Cover points of the random run
  c_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_open == 5'(AXI_MAX_OUTSTANDING));
  c_busy_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_busy_grant);

  // Shadow outputs that only the proof's environment reads
  logic unused_shadow;
  assign unused_shadow = ^{line_open, line_beats, line_tag, in_flight, w_ahead};

endmodule
