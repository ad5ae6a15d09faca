// ============================================================================
// RM_IHPSG13_1P_2048x64_c2_bm_bist.sv : behavioral model of the 2048x64 macro
// ============================================================================

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic          A_CLK,
    input  logic          A_MEN,
    input  logic          A_WEN,
    input  logic          A_REN,
    input  logic [10:0]  A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic          A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic          A_BIST_CLK,
    input  logic          A_BIST_EN,
    input  logic          A_BIST_MEN,
    input  logic          A_BIST_WEN,
    input  logic          A_BIST_REN,
    input  logic [10:0]  A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  mbf_sram_1p_model #(
      .DEPTH(2048),
      .WIDTH(64)
  ) u_core (
      .clk (A_CLK),
      .men (A_MEN & ~A_BIST_EN),
      .wen (A_WEN),
      .ren (A_REN),
      .addr(A_ADDR),
      .din (A_DIN),
      .bm  (A_BM),
      .dout(A_DOUT)
  );

endmodule
