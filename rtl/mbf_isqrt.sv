// ============================================================================
// mbf_isqrt.sv : pipelined integer square root with remainder
// ============================================================================

module mbf_isqrt #(
    parameter  int ROOT_W         = 16,
    parameter  int ITER_PER_STAGE = 2,
    localparam int IN_W           = 2 * ROOT_W,
    localparam int REM_W          = ROOT_W + 1,
    localparam int STAGES         = ROOT_W / ITER_PER_STAGE
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic [  IN_W-1:0] i_value,
    output logic [ROOT_W-1:0] o_root,
    output logic [ REM_W-1:0] o_rem
);

  logic [STAGES-1:0][  IN_W-1:0] value;
  logic [  STAGES:0][ REM_W-1:0] rem;
  logic [  STAGES:0][ROOT_W-1:0] root;

  assign value[0] = i_value;
  assign rem[0]   = '0;
  assign root[0]  = '0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [  IN_W-1:0] value_nxt;
    logic [ REM_W-1:0] rem_nxt;
    logic [ROOT_W-1:0] root_nxt;

    // Restoring iterations, the borrow of the trial subtraction decides
    always_comb begin
      logic [REM_W+1:0] partial;
      logic [REM_W+2:0] trial;
      value_nxt = value[s];
      rem_nxt   = rem[s];
      root_nxt  = root[s];
      for (int i = 0; i < ITER_PER_STAGE; i++) begin
        partial   = {rem_nxt, value_nxt[IN_W-1-:2]};
        trial     = {1'b0, partial} - (REM_W + 3)'({root_nxt, 2'b01});
        value_nxt = value_nxt << 2;
        if (!trial[REM_W+2]) begin
          rem_nxt  = trial[REM_W-1:0];
          root_nxt = {root_nxt[ROOT_W-2:0], 1'b1};
        end else begin
          rem_nxt  = REM_W'(partial);
          root_nxt = {root_nxt[ROOT_W-2:0], 1'b0};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rem[s+1]  <= rem_nxt;
        root[s+1] <= root_nxt;
      end
    end

    // The last stage has no operand bits left to pass on
    if (s < STAGES - 1) begin : g_value
      always_ff @(posedge i_clk) begin
        if (i_en) begin
          value[s+1] <= value_nxt;
        end
      end
    end
  end

  assign o_root = root[STAGES];
  assign o_rem  = rem[STAGES];

endmodule
