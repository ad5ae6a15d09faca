// ============================================================================
// mbf_sram_1p_model.sv : behavioral single-port SRAM macro core
// ============================================================================

module mbf_sram_1p_model #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              men,
    input  logic              wen,
    input  logic              ren,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] din,
    input  logic [ WIDTH-1:0] bm,
    output logic [ WIDTH-1:0] dout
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

  // Write-through returns the written word on the read port, as the datasheet
  // operation table gives for A_WEN and A_REN both high.
  always @(posedge clk) begin
    if (men && wen) begin
      mem[addr] <= (mem[addr] & ~bm) | (din & bm);
    end
    if (men && ren) begin
      dout <= wen ? ((mem[addr] & ~bm) | (din & bm)) : mem[addr];
    end
  end

endmodule
