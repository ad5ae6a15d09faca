// ============================================================================
// tb_mbf_sum.sv : beam summation tree unit test
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_sum;
  import mbf_pkg::*;

  localparam int LATENCY = 3;
  localparam int BEATS = 4000;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic in_valid;
  marker_t in_marker;
  product_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_i;
  product_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] prod_q;
  logic out_valid;
  marker_t out_marker;
  beam_sum_t [NUM_BEAMS-1:0] sum_i;
  beam_sum_t [NUM_BEAMS-1:0] sum_q;

  mbf_sum dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .i_marker(in_marker),
      .i_prod_i(prod_i),
      .i_prod_q(prod_q),
      .o_valid (out_valid),
      .o_marker(out_marker),
      .o_sum_i (sum_i),
      .o_sum_q (sum_q)
  );

  // --------------------------------------------------------------------------
  // Model: exact integer sums, checked at the fixed latency
  // --------------------------------------------------------------------------
  typedef struct {
    logic    valid;
    marker_t marker;
    longint  i[NUM_BEAMS];
    longint  q[NUM_BEAMS];
  } expect_t;

  expect_t pipe[LATENCY];
  int unsigned errors = 0;
  int unsigned checked = 0;

  task automatic fail(string reason);
    errors++;
    if (errors < 10) $display("ERROR %0t %s", $time, reason);
  endtask

  always @(posedge clk) begin
    expect_t now;
    if (!rst_n) begin
      for (int n = 0; n < LATENCY; n++) pipe[n].valid = 1'b0;
    end else begin
      // Compare the design with the entry that entered LATENCY cycles ago
      if (out_valid != pipe[LATENCY-1].valid) fail("valid latency");
      if (out_valid) begin
        if (out_marker != pipe[LATENCY-1].marker) fail("marker");
        for (int b = 0; b < NUM_BEAMS; b++) begin
          if (longint'(sum_i[b]) != pipe[LATENCY-1].i[b]) begin
            fail($sformatf("beam %0d I %0d want %0d", b, sum_i[b], pipe[LATENCY-1].i[b]));
          end
          if (longint'(sum_q[b]) != pipe[LATENCY-1].q[b]) begin
            fail($sformatf("beam %0d Q %0d want %0d", b, sum_q[b], pipe[LATENCY-1].q[b]));
          end
        end
        checked++;
      end
      now.valid  = in_valid;
      now.marker = in_marker;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        now.i[b] = 0;
        now.q[b] = 0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          now.i[b] += longint'(prod_i[c][b]);
          now.q[b] += longint'(prod_q[c][b]);
        end
      end
      for (int n = LATENCY - 1; n > 0; n--) pipe[n] = pipe[n-1];
      pipe[0] = now;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus: random, all extremes and random valid gaps
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    // Without the plusarg the simulator's own seed holds
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_marker = '0;
    prod_i = '0;
    prod_q = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < BEATS; n++) begin
      int mode;
      @(negedge clk);
      // Reset in mid-traffic for three cycles
      rst_n = !(n >= BEATS / 2 && n < BEATS / 2 + 3);
      mode = $urandom_range(0, 9);
      in_valid = ($urandom_range(0, 3) != 0);
      in_marker = marker_t'($urandom);
      in_marker.token = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          unique case (mode)
            0: begin
              prod_i[c][b] = {1'b1, {(PRODUCT_W - 1) {1'b0}}};
              prod_q[c][b] = {1'b0, {(PRODUCT_W - 1) {1'b1}}};
            end
            1: begin
              prod_i[c][b] = {1'b0, {(PRODUCT_W - 1) {1'b1}}};
              prod_q[c][b] = {1'b1, {(PRODUCT_W - 1) {1'b0}}};
            end
            default: begin
              prod_i[c][b] = product_t'($urandom);
              prod_q[c][b] = product_t'($urandom);
            end
          endcase
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    if (checked == 0) fail("nothing checked");
    if (errors == 0) begin
      $display("PASS tb_mbf_sum (%0d beats)", checked);
      $finish;
    end else begin
      $display("FAIL tb_mbf_sum %0d errors", errors);
      $fatal(1, "tb_mbf_sum failed");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_mbf_sum watchdog");
    $fatal(1, "watchdog");
  end

endmodule
/*verilator coverage_on*/
