// ============================================================================
// mbf_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module mbf_ram_sp #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam bit USE_512X64 = (DEPTH == 512) && (WIDTH == 64);
  localparam bit USE_2048X64 = (WIDTH == 64) && (DEPTH % MACRO_DEPTH == 0);
  localparam bit USE_1024X32 = (DEPTH == 1024) && (WIDTH == 32);
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= 4096;

  if (USE_512X64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (i_en & i_we),
        .A_REN      (i_en & ~i_we),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

  end else if (USE_1024X32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (i_en & i_we),
        .A_REN      (i_en & ~i_we),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

  end else if (USE_2048X64) begin : g_2048x64
    // Deep arrays are stacked 2048x64 macros selected by the upper address bits
    localparam int MACROS = DEPTH / MACRO_DEPTH;
    localparam int SELECT_W = (MACROS > 1) ? $clog2(MACROS) : 1;

    logic [MACROS-1:0][WIDTH-1:0] macro_rdata;
    logic [SELECT_W-1:0] select;

    if (MACROS > 1) begin : g_select
      assign select = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign select = 1'b0;
    end

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      logic hit;
      assign hit = i_en && (select == SELECT_W'(m));

      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (i_clk),
          .A_MEN      (hit),
          .A_WEN      (hit & i_we),
          .A_REN      (hit & ~i_we),
          .A_ADDR     (i_addr[MACRO_ADDR_W-1:0]),
          .A_DIN      (i_wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rdata[m]),
          .A_BM       (i_wmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end

    // Read select follows the read by one cycle
    if (MACROS > 1) begin : g_read_select
      logic [SELECT_W-1:0] select_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          select_r <= select;
        end
      end

      assign o_rdata = macro_rdata[select_r];
    end else begin : g_read_single
      assign o_rdata = macro_rdata[0];
    end

  end else if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_unsupported
    $error("mbf_ram_sp: no macro for %0dx%0d", DEPTH, WIDTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The reset port serves the checks alone, because control state ahead of
  // the wrapper is unknown until the unit's reset has taken effect.
  // An unknown i_we would drive both the write and the read enable of the
  // macro unknown, where the macro allows only one of them.
  property p_enable_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_en
    );
  endproperty
  a_enable_known :
  assert property (p_enable_known)
  else $error("mbf_ram_sp: unknown enable");

  property p_access_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(
        {i_we, i_addr}
    );
  endproperty
  a_access_known :
  assert property (p_access_known)
  else $error("mbf_ram_sp: unknown write enable or address %h", i_addr);

  property p_address_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_en |-> (int'(i_addr) < DEPTH);
  endproperty
  a_address_range :
  assert property (p_address_range)
  else $error("mbf_ram_sp: address %0d past depth %0d", i_addr, DEPTH);

  property p_write_known;
    @(posedge i_clk) disable iff (!i_rst_n) (i_en && i_we) |-> !$isunknown(
        {i_wmask, i_wdata & i_wmask}
    );
  endproperty
  a_write_known :
  assert property (p_write_known)
  else $error("mbf_ram_sp: unknown write data or mask at address %0d", i_addr);
`endif

endmodule
