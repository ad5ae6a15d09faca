// ============================================================================
// mbf_seq_queue.sv : firing queue of lines and tokens
// ============================================================================

module mbf_seq_queue
  import mbf_pkg::*;
  import mbf_seq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // New line, token or run item
    input  logic                      i_push,
    input  line_req_t                 i_entry,
    output logic      [QUEUE_PTR_W:0] o_count,
    // Queue head to the delay engine
    output logic                      o_req_valid,
    output line_req_t                 o_req,
    input  logic                      i_req_ready
);

  // --------------------------------------------------------------------------
  // Firing queue
  // --------------------------------------------------------------------------
  logic      [  QUEUE_PTR_W:0] queue_count_r;
  line_req_t                   queue_r       [QUEUE_DEPTH];
  logic      [QUEUE_PTR_W-1:0] queue_wr_r;
  logic      [QUEUE_PTR_W-1:0] queue_rd_r;
  logic                        queue_pop;
  line_req_t                   queue_second;
  logic      [  QUEUE_PTR_W:0] queue_left;
  line_req_t                   req_r;
  logic                        req_valid_r;

  assign queue_pop = req_valid_r && i_req_ready;
  assign queue_left = queue_count_r - (QUEUE_PTR_W + 1)'(queue_pop);
  assign queue_second = queue_r[queue_rd_r+1'b1];

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      queue_r[queue_wr_r] <= i_entry;
    end
  end

  // Queue head to the delay engine from a register of its own, loaded like
  // the intake head
  always_ff @(posedge i_clk) begin
    if (i_push && (queue_left == '0)) begin
      req_r <= i_entry;
    end else if (queue_pop) begin
      req_r <= queue_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
      req_valid_r   <= 1'b0;
    end else begin
      if (i_push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_left + (QUEUE_PTR_W + 1)'(i_push);
      req_valid_r   <= i_push || (queue_left != '0);
    end
  end

  assign o_count     = queue_count_r;
  assign o_req_valid = req_valid_r;
  assign o_req       = req_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Reset clears a waiting head at edge A + 1. After a reset of one edge the
  // disable condition no longer covers that edge, so the sampled reset
  // register leaves out the wait seen in the cycle that starts at edge A.
  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
        o_req
    ));
  endproperty
  a_req_stable :
  assert property (p_req_stable)
  else $error("mbf_seq_queue: firing queue head changed while waiting");

  property p_queue_bound;
    @(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  endproperty
  a_queue_bound :
  assert property (p_queue_bound)
  else $error("mbf_seq_queue: firing queue overflow");

  property p_req_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
    (req_valid_r == (queue_count_r != '0))
        && (!req_valid_r || (req_r == queue_r[queue_rd_r]));
  endproperty
  a_req_entry :
  assert property (p_req_entry)
  else $error("mbf_seq_queue: queue head register differs from entry %0d", queue_rd_r);
`endif

endmodule
