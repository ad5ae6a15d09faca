// ============================================================================
// mbf_dma_wchan.sv : output DMA write-data channel
// ============================================================================

module mbf_dma_wchan
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int CMD_DEPTH   = 4,
    parameter  int FIFO_DEPTH  = mbf_dma_pkg::DMA_FIFO_WORDS,
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH),
    localparam int FIFO_PTR_W  = FIFO_ADDR_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Commands in address-channel order
    input  logic                    i_cmd_valid,
    input  wcmd_t                   i_cmd,
    output logic                    o_cmd_ready,
    // FIFO read side
    output logic                    o_ram_rd_en,
    output logic  [FIFO_ADDR_W-1:0] o_ram_rd_addr,
    input  logic  [ AXI_DATA_W-1:0] i_ram_rd_data,
    input  logic  [ FIFO_PTR_W-1:0] i_ram_wr_ptr,
    output logic                    o_ram_pop,
    // AXI write data
    output logic  [ AXI_DATA_W-1:0] o_wdata,
    output logic  [ AXI_STRB_W-1:0] o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready
);

  localparam int CMD_PTR_W = $clog2(CMD_DEPTH) + 1;
  localparam int OUT_DEPTH = 2;

  // ==========================================================================
  // Command queue
  // ==========================================================================
  wcmd_t [CMD_DEPTH-1:0] cmd_r;
  logic  [CMD_PTR_W-1:0] cmd_wr_r;
  logic  [CMD_PTR_W-1:0] cmd_rd_r;
  logic  [CMD_PTR_W-1:0] cmd_count;
  logic                  cmd_push;
  logic                  cmd_pop;
  wcmd_t                 head;
  logic                  head_valid;

  assign cmd_count   = cmd_wr_r - cmd_rd_r;
  assign o_cmd_ready = cmd_count != CMD_PTR_W'(CMD_DEPTH);
  assign cmd_push    = i_cmd_valid && o_cmd_ready;
  assign head        = cmd_r[cmd_rd_r[CMD_PTR_W-2:0]];
  assign head_valid  = cmd_count != '0;

  // The free entry at the write pointer takes every cycle's command, so the
  // late push decision only moves the pointer.
  always_ff @(posedge i_clk) begin
    if (o_cmd_ready) begin
      cmd_r[cmd_wr_r[CMD_PTR_W-2:0]] <= i_cmd;
    end
  end

  // ==========================================================================
  // Beat issue
  // ==========================================================================
  logic [WORD_COUNT_W-1:0] beat_r;
  logic [WORD_COUNT_W-1:0] beat_next;
  logic [  FIFO_PTR_W-1:0] rd_ptr_r;
  logic                    word_ready;
  logic                    out_pop;
  logic                    credit;
  logic [             1:0] out_count_r;
  logic                    stage_valid_r;
  logic                    stage_ram_r;
  logic                    stage_last_r;
  logic [  AXI_DATA_W-1:0] stage_payload_r;
  logic                    issue_desc;
  logic                    issue_data;
  logic                    issue_discard;
  logic                    head_last;
  logic [WORD_COUNT_W-1:0] head_count;

  assign word_ready = rd_ptr_r != i_ram_wr_ptr;
  assign out_pop    = o_wvalid && i_wready;
  assign head_count = head.payload[WORD_COUNT_W-1:0];
  assign beat_next  = beat_r + 1'b1;
  assign head_last  = beat_next == head_count;

  // A read lands in the output buffer two cycles after it is issued, so
  // count the staged beat and this cycle's pop.
  assign credit = ({1'b0, out_count_r} + {2'b00, stage_valid_r} - {2'b00, out_pop}) <= 3'd1;

  always_comb begin
    issue_desc    = head_valid && head.kind == WCMD_DESC && credit;
    issue_data    = head_valid && head.kind == WCMD_DATA && credit && word_ready;
    issue_discard = head_valid && head.kind == WCMD_DISCARD && word_ready;
    cmd_pop       = issue_desc || ((issue_data || issue_discard) && head_last);
  end

  assign o_ram_rd_en   = issue_data;
  assign o_ram_rd_addr = rd_ptr_r[FIFO_ADDR_W-1:0];
  assign o_ram_pop     = issue_data || issue_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_wr_r      <= '0;
      cmd_rd_r      <= '0;
      beat_r        <= '0;
      rd_ptr_r      <= '0;
      stage_valid_r <= 1'b0;
      stage_ram_r   <= 1'b0;
      stage_last_r  <= 1'b0;
    end else begin
      cmd_wr_r      <= cmd_wr_r + CMD_PTR_W'(cmd_push);
      cmd_rd_r      <= cmd_rd_r + CMD_PTR_W'(cmd_pop);
      rd_ptr_r      <= rd_ptr_r + FIFO_PTR_W'(o_ram_pop);
      stage_valid_r <= issue_desc || issue_data;
      stage_ram_r   <= issue_data;
      stage_last_r  <= issue_desc || head_last;
      if (cmd_pop) begin
        beat_r <= '0;
      end else if (issue_data || issue_discard) begin
        beat_r <= beat_next;
      end
    end
  end

  // Loaded every cycle and used only behind a descriptor beat
  always_ff @(posedge i_clk) begin
    stage_payload_r <= head.payload;
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  logic [OUT_DEPTH-1:0][AXI_DATA_W-1:0] out_data_r;
  logic [OUT_DEPTH-1:0]                 out_last_r;
  logic                                 out_wr_r;
  logic                                 out_rd_r;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r) begin
      out_data_r[out_wr_r] <= stage_ram_r ? i_ram_rd_data : stage_payload_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_last_r  <= '0;
      out_wr_r    <= 1'b0;
      out_rd_r    <= 1'b0;
      out_count_r <= '0;
    end else begin
      if (stage_valid_r) begin
        out_last_r[out_wr_r] <= stage_last_r;
        out_wr_r             <= !out_wr_r;
      end
      if (out_pop) begin
        out_rd_r <= !out_rd_r;
      end
      out_count_r <= out_count_r + {1'b0, stage_valid_r} - {1'b0, out_pop};
    end
  end

  assign o_wvalid = out_count_r != '0;
  assign o_wdata  = out_data_r[out_rd_r];
  assign o_wlast  = out_last_r[out_rd_r];
  assign o_wstrb  = '1;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_cmd_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> o_cmd_ready);

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'(OUT_DEPTH));

  a_data_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.kind != WCMD_DESC |-> head_count != '0);

  a_data_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.kind == WCMD_DATA |-> head_count <= WORD_COUNT_W'(AXI_BURST_BEATS));

  // The W valid is gated at the port from edge A and falls at edge A + 1
  // without a handshake. After a reset of one edge the disable condition no
  // longer covers edge A + 1, so the sampled reset register leaves it out.
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));
`endif

endmodule
