// ============================================================================
// tb_ram.sv : RAM wrapper checks against the macro datasheet behavior
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_ram;

  localparam int CYCLE_LIMIT = 200000;
  localparam int OPS = 4000;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
    end else begin
      cycles <= cycles + 1;
    end
    if (cycles > CYCLE_LIMIT) begin
      $fatal(1, "FAIL tb_ram watchdog");
    end
  end

  // --------------------------------------------------------------------------
  // Single-port wrappers, one per mapping
  // --------------------------------------------------------------------------
  localparam int SP_CHECKS = 4;

  logic [SP_CHECKS-1:0] sp_done;
  int                   sp_errors[SP_CHECKS];
  logic                 sp_start;

  tb_ram_sp_check #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_sp_512x64 (
      .i_clk   (clk),
      .i_start (sp_start),
      .o_done  (sp_done[0]),
      .o_errors(sp_errors[0])
  );

  tb_ram_sp_check #(
      .DEPTH(4096),
      .WIDTH(64)
  ) u_sp_4096x64 (
      .i_clk   (clk),
      .i_start (sp_start),
      .o_done  (sp_done[1]),
      .o_errors(sp_errors[1])
  );

  tb_ram_sp_check #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_sp_1024x32 (
      .i_clk   (clk),
      .i_start (sp_start),
      .o_done  (sp_done[2]),
      .o_errors(sp_errors[2])
  );

  tb_ram_sp_check #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_sp_64x48 (
      .i_clk   (clk),
      .i_start (sp_start),
      .o_done  (sp_done[3]),
      .o_errors(sp_errors[3])
  );

  // --------------------------------------------------------------------------
  // Two-port instance
  // --------------------------------------------------------------------------
  logic         tp_wr_en;
  logic [7:0]   tp_wr_addr;
  logic [127:0] tp_wr_data;
  logic         tp_rd_en;
  logic [7:0]   tp_rd_addr;
  logic [127:0] tp_rd_data;
  logic [127:0] tp_ref[256];

  mbf_ram_tp #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_tp (
      .i_clk    (clk),
      .i_rst_n(rst_n),
      .i_wr_en  (tp_wr_en),
      .i_wr_addr(tp_wr_addr),
      .i_wr_data(tp_wr_data),
      .i_rd_en  (tp_rd_en),
      .i_rd_addr(tp_rd_addr),
      .o_rd_data(tp_rd_data)
  );

  task automatic run_tp();
    logic [127:0] expect_data;
    logic expect_valid;
    expect_valid = 1'b0;
    for (int a = 0; a < 256; a++) begin
      @(negedge clk);
      tp_wr_en = 1'b1;
      tp_wr_addr = 8'(a);
      tp_wr_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      tp_ref[a] = tp_wr_data;
    end
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expect_valid && tp_rd_data !== expect_data) begin
        $error("FAIL tb_ram tp read %h expected %h", tp_rd_data, expect_data);
        errors++;
      end
      tp_rd_en = $urandom_range(1) == 1;
      tp_rd_addr = 8'($urandom_range(255));
      tp_wr_en = $urandom_range(1) == 1;
      // The macro has no conflict handling, so reads and writes of one
      // address in one cycle are kept apart here
      tp_wr_addr = tp_rd_addr + 8'($urandom_range(1, 255));
      tp_wr_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (tp_rd_en) begin
        expect_data = tp_ref[tp_rd_addr];
        expect_valid = 1'b1;
      end
      if (tp_wr_en) begin
        tp_ref[tp_wr_addr] = tp_wr_data;
      end
    end
    // Write of the address read in the cycle before
    @(negedge clk);
    tp_rd_en = 1'b1;
    tp_rd_addr = 8'd7;
    tp_wr_en = 1'b0;
    @(negedge clk);
    tp_rd_en = 1'b0;
    tp_wr_en = 1'b1;
    tp_wr_addr = 8'd7;
    tp_wr_data = ~tp_ref[7];
    @(negedge clk);
    tp_wr_en = 1'b0;
    if (tp_rd_data !== tp_ref[7]) begin
      $error("FAIL tb_ram tp read before write %h expected %h", tp_rd_data, tp_ref[7]);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    sp_start = 1'b0;
    tp_wr_en = 1'b0;
    tp_rd_en = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    sp_start = 1'b1;
    run_tp();
    wait (&sp_done);
    for (int c = 0; c < SP_CHECKS; c++) begin
      errors += sp_errors[c];
    end
    if (errors == 0) begin
      $display("PASS tb_ram");
    end else begin
      $fatal(1, "FAIL tb_ram %0d errors", errors);
    end
    $finish;
  end

endmodule
/*verilator coverage_on*/
