// ============================================================================
// mbf_sum_tree.sv : one 64-to-1 pipelined adder tree
// ============================================================================

module mbf_sum_tree
  import mbf_pkg::*;
(
    input  logic                         i_clk,
    input  product_t  [NUM_CHANNELS-1:0] i_data,
    output beam_sum_t                    o_sum
);

  localparam int LEVELS = CHANNEL_W;

  // Level 0 is the input; level l holds NUM_CHANNELS >> l nodes of PRODUCT_W + l bits
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int WIDTH = PRODUCT_W + l;
    localparam int NODES = NUM_CHANNELS >> l;

    logic signed [WIDTH-1:0] node[NODES];

    if (l == 0) begin : g_input
      for (genvar n = 0; n < NODES; n++) begin : g_leaf
        assign node[n] = i_data[n];
      end

    end else begin : g_add
      logic signed [WIDTH-1:0] sum[NODES];

      for (genvar n = 0; n < NODES; n++) begin : g_pair
        assign sum[n] = {g_level[l-1].node[2*n][WIDTH-2], g_level[l-1].node[2*n]}
                      + {g_level[l-1].node[2*n+1][WIDTH-2], g_level[l-1].node[2*n+1]};
      end

      // Register after every second level
      if (l % 2 == 0) begin : g_reg
        always_ff @(posedge i_clk) begin
          for (int n = 0; n < NODES; n++) begin
            node[n] <= sum[n];
          end
        end
      end else begin : g_comb
        for (genvar n = 0; n < NODES; n++) begin : g_wire
          assign node[n] = sum[n];
        end
      end
    end
  end

  assign o_sum = g_level[LEVELS].node[0];

endmodule
