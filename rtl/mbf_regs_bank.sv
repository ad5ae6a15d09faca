// ============================================================================
// mbf_regs_bank.sv : table bank selection and swap tracking
// ============================================================================

module mbf_regs_bank
  import mbf_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_enable,
    // SWAP write, from the captured transfer
    input  logic                            i_swap_write,
    input  logic      [           7:0]      i_swap_wdata,
    input  logic                            i_swap_strb,
    // Setup cycle, for the write checks
    input  logic      [           1:0]      i_table_id,
    input  logic                            i_table_bank,
    input  logic                            i_line_bank,
    input  logic                            i_geo_bank,
    output logic                            o_table_locked,
    output logic                            o_line_locked,
    output logic                            o_geo_locked,
    output bank_set_t                       o_settled_pending,
    // Line contexts, for the banks in use
    input  logic      [ LINE_TAGS-1:0]      i_tag_busy,
    input  line_ctx_t [ LINE_TAGS-1:0]      i_line_ctx,
    // Sequencer
    input  bank_set_t                       i_swap_apply,
    output bank_set_t                       o_bank_active,
    output bank_set_t                       o_swap_pending,
    output bank_set_t                       o_swap_frame,
    output logic      [NUM_TABLES-1:0][1:0] o_in_use,
    output logic                            o_swap_done
);

  bank_set_t                       active_r;
  bank_set_t                       pending_r;
  bank_set_t                       frame_r;
  logic      [NUM_TABLES-1:0][1:0] in_use_r;

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  bank_set_t                       held_swap_line;
  bank_set_t                       held_swap_frame;
  bank_set_t                       held_swap_request;
  bank_set_t                       settled_active;
  bank_set_t                       settled_pending;
  logic                            table_locked;
  logic                            line_locked;
  logic                            geo_locked;

  assign held_swap_line = i_swap_wdata[3:0] & {NUM_TABLES{i_swap_strb}};
  assign held_swap_frame = i_swap_wdata[7:4] & {NUM_TABLES{i_swap_strb}};
  assign held_swap_request = held_swap_line | held_swap_frame;

  // Writes are judged one cycle ahead of the access phase. A swap left
  // pending when the block was disabled takes effect at this edge, so the
  // checks see the banks as they will be then.
  assign settled_active = i_enable ? active_r : (active_r ^ pending_r);
  assign settled_pending = i_enable ? pending_r : '0;

  // A shadow bank with a swap pending is locked as well, so that it cannot
  // change between the swap request and the line that first captures it.
  assign table_locked = (i_table_bank == settled_active[i_table_id]) || settled_pending[i_table_id]
      || in_use_r[i_table_id][i_table_bank];

  // Memory writes take the port from these narrow checks, which stay off the
  // value checks of PWDATA and PSTRB. For a memory address every other check
  // passes, so they agree with the full check (a_ram_req_checked).
  assign line_locked = (i_line_bank == settled_active[TABLE_LINE])
      || settled_pending[TABLE_LINE] || in_use_r[TABLE_LINE][i_line_bank];
  assign geo_locked = (i_geo_bank == settled_active[TABLE_GEOM])
      || settled_pending[TABLE_GEOM] || in_use_r[TABLE_GEOM][i_geo_bank];

  assign o_table_locked = table_locked;
  assign o_line_locked = line_locked;
  assign o_geo_locked = geo_locked;
  assign o_settled_pending = settled_pending;

  // --------------------------------------------------------------------------
  // Table banks
  // --------------------------------------------------------------------------
  bank_set_t swap_apply;
  bank_set_t swap_now;

  assign swap_apply = pending_r & (i_swap_apply | {NUM_TABLES{!i_enable}});
  assign swap_now   = (i_swap_write && !i_enable) ? held_swap_request : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pending_r <= '0;
      frame_r   <= '0;
    end else begin
      active_r <= active_r ^ swap_apply ^ swap_now;
      pending_r <= (pending_r & ~swap_apply) | ((i_swap_write && i_enable) ? held_swap_request : '0);
      if (i_swap_write && i_enable) begin
        frame_r <= (frame_r & ~held_swap_request) | held_swap_frame;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        for (int k = 0; k < 2; k++) begin
          in_use_r[t][k] <= 1'b0;
          for (int g = 0; g < LINE_TAGS; g++) begin
            if (i_tag_busy[g] && (i_line_ctx[g].banks[t] == 1'(k))) begin
              in_use_r[t][k] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign o_bank_active  = active_r;
  assign o_swap_pending = pending_r;
  assign o_swap_frame   = frame_r;
  assign o_in_use       = in_use_r;
  assign o_swap_done    = (swap_apply | swap_now) != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_swap_apply_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & ~pending_r) == '0;
  endproperty
  a_swap_apply_pending :
  assert property (p_swap_apply_pending)
  else $error("mbf_regs: swap applied with none pending");

  c_regs_swap_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & pending_r & ~frame_r) != '0);
  c_regs_swap_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & pending_r & frame_r) != '0);
`endif

endmodule
