// ============================================================================
// mbf_dma_shadow.sv : reference model of the DMA descriptor order
// ============================================================================

module mbf_dma_shadow
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int RECORDS   = 4,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int REC_PTR_W = REC_W + 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Beat at the DMA input, with the BUSY run of its line
    input  logic                             i_beat,
    input  marker_t                          i_marker,
    input  logic                             i_busy,
    // Transactions as the address cursor and the final cursor issue them
    input  logic                             i_ipd_grant,
    input  logic                             i_data_grant,
    input  logic                             i_final_grant,
    input  logic                             i_busy_grant,
    input  rec_index_t                       i_issue_rec,
    input  rec_index_t                       i_final_rec,
    // AXI handshakes
    input  logic                             i_aw_fire,
    input  logic                             i_wlast_fire,
    input  logic                             i_b_fire,
    input  logic                             i_b_error,
    input  logic                             i_release,
    // Lines
    output logic                             o_line_open,
    output logic       [          7:0]       o_line_beats,
    output line_tag_t                        o_line_tag,
    output logic       [REC_PTR_W-1:0]       o_in_flight,
    output logic       [    REC_W-1:0]       o_final_rec,
    output logic                             o_busy_next,
    output logic       [  RECORDS-1:0]       o_started,
    output logic       [  RECORDS-1:0]       o_ended,
    output logic       [  RECORDS-1:0]       o_token,
    output logic       [  RECORDS-1:0]       o_busy,
    output logic       [  RECORDS-1:0]       o_ipd_sent,
    output logic       [  RECORDS-1:0]       o_ipd_acked,
    output logic       [  RECORDS-1:0]       o_ipd_ok,
    output logic       [  RECORDS-1:0]       o_error,
    output logic       [  RECORDS-1:0][ 3:0] o_data_open,
    output logic       [  RECORDS-1:0][31:0] o_seq,
    // Transactions
    output logic       [          4:0]       o_loaded,
    output logic       [          4:0]       o_aw_open,
    output logic       [          4:0]       o_w_ahead
);

  localparam int TXN_DEPTH = 16;
  localparam int TXN_PTR_W = $clog2(TXN_DEPTH) + 1;

  // ==========================================================================
  // Lines as they enter
  // ==========================================================================
  logic [REC_PTR_W-1:0] start_ptr_r;
  logic [REC_PTR_W-1:0] final_ptr_r;
  logic [REC_PTR_W-1:0] released_r;
  logic [         31:0] next_seq_r;
  logic [    REC_W-1:0] start_rec;
  logic                 line_start;
  logic                 line_last;

  assign start_rec   = start_ptr_r[REC_W-1:0];
  assign line_start  = i_beat && i_marker.start;
  assign line_last   = i_beat && i_marker.last;
  assign o_in_flight = start_ptr_r - released_r;
  assign o_final_rec = final_ptr_r[REC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line_open  <= 1'b0;
      o_line_beats <= '0;
      o_line_tag   <= '0;
      start_ptr_r  <= '0;
      released_r   <= '0;
      next_seq_r   <= '0;
    end else begin
      if (i_beat) begin
        o_line_tag   <= i_marker.tag;
        o_line_open  <= !i_marker.last;
        o_line_beats <= i_marker.last ? 8'd0 : o_line_beats + 8'd1;
      end
      if (line_start) begin
        start_ptr_r <= start_ptr_r + 1'b1;
        next_seq_r  <= next_seq_r + (i_busy ? 32'd2 : 32'd1);
      end
      if (i_release) begin
        released_r <= released_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Transactions in issue order, retired by the responses
  // ==========================================================================
  typedef enum logic [1:0] {
    TXN_IPD,
    TXN_DATA,
    TXN_FINAL
  } txn_kind_e;

  txn_kind_e [TXN_DEPTH-1:0]            txn_kind_r;
  logic      [TXN_DEPTH-1:0][REC_W-1:0] txn_rec_r;
  logic      [TXN_PTR_W-1:0]            txn_wr_r;
  logic      [TXN_PTR_W-1:0]            txn_rd_r;
  logic                                 load;
  txn_kind_e                            load_kind;
  logic      [    REC_W-1:0]            load_rec;
  txn_kind_e                            head_kind;
  logic      [    REC_W-1:0]            head_rec;

  assign load = i_ipd_grant || i_data_grant || i_final_grant || i_busy_grant;

  always_comb begin
    if (i_final_grant || i_busy_grant) begin
      load_kind = TXN_FINAL;
      load_rec  = i_final_rec[REC_W-1:0];
    end else if (i_ipd_grant) begin
      load_kind = TXN_IPD;
      load_rec  = i_issue_rec[REC_W-1:0];
    end else begin
      load_kind = TXN_DATA;
      load_rec  = i_issue_rec[REC_W-1:0];
    end
  end

  assign head_kind = txn_kind_r[txn_rd_r[TXN_PTR_W-2:0]];
  assign head_rec  = txn_rec_r[txn_rd_r[TXN_PTR_W-2:0]];
  assign o_loaded  = 5'(txn_wr_r - txn_rd_r);

  always_ff @(posedge i_clk) begin
    if (load) begin
      txn_kind_r[txn_wr_r[TXN_PTR_W-2:0]] <= load_kind;
      txn_rec_r[txn_wr_r[TXN_PTR_W-2:0]]  <= load_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_wr_r  <= '0;
      txn_rd_r  <= '0;
      o_aw_open <= '0;
      o_w_ahead <= '0;
    end else begin
      txn_wr_r  <= txn_wr_r + TXN_PTR_W'(load);
      txn_rd_r  <= txn_rd_r + TXN_PTR_W'(i_b_fire);
      o_aw_open <= o_aw_open + 5'(i_aw_fire) - 5'(i_b_fire);
      o_w_ahead <= o_w_ahead + 5'(i_wlast_fire) - 5'(i_b_fire);
    end
  end

  // ==========================================================================
  // Line records
  // ==========================================================================
  logic             b_data;
  logic             b_ipd;
  logic [REC_W-1:0] open_rec;
  logic [REC_W-1:0] final_rec;
  logic             final_move;

  assign b_data     = i_b_fire && (head_kind == TXN_DATA);
  assign b_ipd      = i_b_fire && (head_kind == TXN_IPD);
  assign open_rec   = REC_W'(start_ptr_r - 1'b1);
  assign final_rec  = final_ptr_r[REC_W-1:0];
  assign final_move = i_busy_grant || (i_final_grant && !o_busy[final_rec]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_ptr_r <= '0;
      o_busy_next <= 1'b0;
      o_started   <= '0;
      o_ended     <= '0;
      o_token     <= '0;
      o_busy      <= '0;
      o_ipd_sent  <= '0;
      o_ipd_acked <= '0;
      o_ipd_ok    <= '0;
      o_error     <= '0;
      o_data_open <= '0;
      o_seq       <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (line_start && (start_rec == REC_W'(r))) begin
          o_started[r]   <= 1'b1;
          o_ended[r]     <= line_last;
          o_token[r]     <= i_marker.token;
          o_busy[r]      <= i_busy;
          o_ipd_sent[r]  <= 1'b0;
          o_ipd_acked[r] <= 1'b0;
          o_ipd_ok[r]    <= 1'b0;
          o_error[r]     <= 1'b0;
          o_data_open[r] <= '0;
          o_seq[r]       <= next_seq_r;
        end else begin
          if (line_last && (open_rec == REC_W'(r))) begin
            o_ended[r] <= 1'b1;
          end
          if (i_ipd_grant && (i_issue_rec == rec_index_t'(r))) begin
            o_ipd_sent[r] <= 1'b1;
          end
          if (b_ipd && (head_rec == REC_W'(r))) begin
            o_ipd_acked[r] <= 1'b1;
            o_ipd_ok[r]    <= !i_b_error;
          end
          if ((b_ipd || b_data) && i_b_error && (head_rec == REC_W'(r))) begin
            o_error[r] <= 1'b1;
          end
          o_data_open[r] <= o_data_open[r] + 4'(i_data_grant && (i_issue_rec == rec_index_t'(r)))
              - 4'(b_data && (head_rec == REC_W'(r)));
          if (final_move && (final_rec == REC_W'(r))) begin
            o_started[r] <= 1'b0;
          end
        end
      end

      // The final cursor moves on after the final descriptor, or after the
      // BUSY descriptor that follows it
      if (final_move) begin
        final_ptr_r <= final_ptr_r + 1'b1;
      end
      o_busy_next <= (o_busy_next || i_final_grant) && !i_busy_grant && !final_move;
    end
  end

endmodule
