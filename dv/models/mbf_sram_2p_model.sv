// ============================================================================
// mbf_sram_2p_model.sv : behavioral two-port SRAM macro core
// ============================================================================

module mbf_sram_2p_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              a_clk,
    input  logic              a_men,
    input  logic              a_wen,
    input  logic              a_ren,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [ WIDTH-1:0] a_din,
    input  logic [ WIDTH-1:0] a_bm,
    output logic [ WIDTH-1:0] a_dout,
    input  logic              b_clk,
    input  logic              b_men,
    input  logic              b_wen,
    input  logic              b_ren,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [ WIDTH-1:0] b_din,
    input  logic [ WIDTH-1:0] b_bm,
    output logic [ WIDTH-1:0] b_dout
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Words drawn one by one on +RANDOM_RAM, because the random start of the
  // coverage simulator gives every word of an array one value. Synthesis lint
  // refuses a start value, so the block is read by that simulator alone.
`ifdef VERILATOR
  initial begin : random_fill
    logic [WIDTH-1:0] value;
    if ($test$plusargs("RANDOM_RAM")) begin
      for (int word = 0; word < DEPTH; word++) begin
        value = '0;
        for (int part = 0; part < WIDTH; part += 32) value = WIDTH'({value, $urandom});
        mem[word] = value;
      end
    end
  end
`endif

  // The macro has no conflict handling, so a read of the address written in
  // the same cycle returns X here.
  always @(posedge a_clk) begin
    if (a_men && a_wen) begin
      mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
    end
    if (a_men && a_ren) begin
      a_dout <= (b_men && b_wen && (b_addr == a_addr)) ? 'x : mem[a_addr];
    end
  end

  always @(posedge b_clk) begin
    if (b_men && b_wen) begin
      mem[b_addr] <= (mem[b_addr] & ~b_bm) | (b_din & b_bm);
    end
    if (b_men && b_ren) begin
      b_dout <= (a_men && a_wen && (a_addr == b_addr)) ? 'x : mem[b_addr];
    end
  end

endmodule
