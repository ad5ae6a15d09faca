// ============================================================================
// mbf_ram_tp.sv : two-port RAM wrapper, one write and one read port
// ============================================================================

module mbf_ram_tp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int SLICE_W = 32;
  localparam bit USE_256X32 = (DEPTH == 256) && (WIDTH % SLICE_W == 0);
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= 4096;

  if (USE_256X32) begin : g_256x32
    localparam int SLICES = WIDTH / SLICE_W;

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      // Port A only writes, so its read data is left open
      /* verilator lint_off PINCONNECTEMPTY */
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (i_clk),
          .A_MEN      (i_wr_en),
          .A_WEN      (i_wr_en),
          .A_REN      (1'b0),
          .A_ADDR     (i_wr_addr),
          .A_DIN      (i_wr_data[s*SLICE_W+:SLICE_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (),
          .A_BM       ({SLICE_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (i_clk),
          .B_MEN      (i_rd_en),
          .B_WEN      (1'b0),
          .B_REN      (i_rd_en),
          .B_ADDR     (i_rd_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (o_rd_data[s*SLICE_W+:SLICE_W]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

  end else if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_unsupported
    $error("mbf_ram_tp: no macro for %0dx%0d", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset port serves the checks alone, because control state ahead of
  // the wrapper is unknown until the unit's reset has taken effect
  property p_enable_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_wr_en, i_rd_en}
    );
  endproperty
  a_enable_known :
  assert property (p_enable_known)
  else $error("mbf_ram_tp: unknown write or read enable");

  property p_write_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(
        {i_wr_addr, i_wr_data}
    );
  endproperty
  a_write_known :
  assert property (p_write_known)
  else $error("mbf_ram_tp: unknown write address %h or data", i_wr_addr);

  property p_read_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(
        i_rd_addr
    );
  endproperty
  a_read_known :
  assert property (p_read_known)
  else $error("mbf_ram_tp: unknown read address");

  property p_write_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < DEPTH);
  endproperty
  a_write_range :
  assert property (p_write_range)
  else $error("mbf_ram_tp: write address %0d past depth %0d", i_wr_addr, DEPTH);

  property p_read_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < DEPTH);
  endproperty
  a_read_range :
  assert property (p_read_range)
  else $error("mbf_ram_tp: read address %0d past depth %0d", i_rd_addr, DEPTH);

  // The two-port macro does not resolve a read of the address written in the
  // same cycle and returns unknown data. The rule is kept for the flop mapping
  // too, so that a unit behaves alike on either mapping.
  property p_no_read_during_write;
    @(posedge i_clk) disable iff (!i_rst_n) (i_wr_en && i_rd_en) |-> (i_wr_addr != i_rd_addr);
  endproperty
  a_no_read_during_write :
  assert property (p_no_read_during_write)
  else $error("mbf_ram_tp: read and write of address %0d in one cycle", i_rd_addr);
`endif

endmodule
