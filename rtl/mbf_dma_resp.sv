// ============================================================================
// mbf_dma_resp.sv : output DMA write-response queue
// ============================================================================

module mbf_dma_resp
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // One entry per address in issue order
    input  logic                       i_push,
    input  resp_entry_t                i_push_entry,
    output logic                       o_room,
    // AXI write response
    input  logic        [AXI_ID_W-1:0] i_bid,
    // EXOKAY is never expected, so only the error bit counts
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [         1:0] i_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       i_bvalid,
    output logic                       o_bready,
    // Response and the entry it belongs to
    output logic                       o_fire,
    output logic                       o_error,
    output resp_kind_e                 o_kind,
    output rec_index_t                 o_rec,
    // Final and BUSY descriptors acknowledged
    output desc_event_t                o_desc_event
);

  resp_entry_t [RESP_DEPTH-1:0] resp_r;
  logic        [RESP_PTR_W-1:0] resp_wr_r;
  logic        [RESP_PTR_W-1:0] resp_rd_r;
  logic        [RESP_PTR_W-1:0] resp_count;
  logic                         bready_r;
  logic                         stray;
  resp_entry_t                  head;

  assign resp_count = resp_wr_r - resp_rd_r;
  assign o_room     = resp_count < RESP_PTR_W'(RESP_DEPTH);

  // Write responses come back in issue order on the single ID. A response
  // with no transaction outstanding is taken and dropped, because a slave
  // that was not reset with the block can still owe one from before reset.
  assign stray      = (resp_count == '0);
  assign o_fire     = i_bvalid && bready_r && !stray;
  assign o_error    = i_bresp[1];
  assign head       = resp_r[resp_rd_r[RESP_PTR_W-2:0]];
  assign o_kind     = head.kind;
  assign o_rec      = head.rec;
  assign o_bready   = bready_r;

  // The free entry at the write pointer takes every cycle's entry, so the
  // late push decision only moves the pointer.
  always_ff @(posedge i_clk) begin
    if (o_room) begin
      resp_r[resp_wr_r[RESP_PTR_W-2:0]] <= i_push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_wr_r <= '0;
      resp_rd_r <= '0;
      bready_r  <= 1'b0;
    end else begin
      resp_wr_r <= resp_wr_r + RESP_PTR_W'(i_push);
      resp_rd_r <= resp_rd_r + RESP_PTR_W'(o_fire);
      bready_r  <= 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor events
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_desc_event <= '0;
    end else begin
      o_desc_event       <= '0;
      o_desc_event.valid <= o_fire && (head.kind == RESP_FINAL || head.kind == RESP_BUSY);
      if (o_fire) begin
        o_desc_event.cause      <= head.cause;
        o_desc_event.desc_error <= o_error;
        o_desc_event.flags      <= head.flags;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_resp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_count <= RESP_PTR_W'(RESP_DEPTH) && !(i_push && !o_room));

  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);

  c_stray_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && bready_r && stray);
`endif

endmodule
