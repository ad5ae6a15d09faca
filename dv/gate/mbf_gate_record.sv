// ============================================================================
// mbf_gate_record.sv : port vectors of a top-level test run
// ============================================================================

// Sits beside mbf_tb_top as a second top and samples the ports of its DUT at
// every rising edge, before the edge updates them. Inputs go to stim.bin,
// outputs to expect.bin, one line per cycle, with X kept as x. The replay
// testbench drives the same inputs into the netlist in the same order.

module mbf_gate_record;
  import mbf_pkg::*;

  localparam int STIM_W = 3 + NUM_CHANNELS * (ADC_W + 1) + TX_DESC_W + 3 + APB_ADDR_W +
      APB_DATA_W + 4 + 3 + 2 + AXI_ID_W + 2 + 1;
  localparam int EXPECT_W = APB_DATA_W + 2 + AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 +
      1 + AXI_DATA_W + AXI_STRB_W + 1 + 1 + 1 + 1;

  string path = "";
  int stim_file = 0;
  int expect_file = 0;
  int count_file = 0;
  int cycles = 0;

  initial begin
    if (!$value$plusargs("RECORD=%s", path)) $fatal(1, "mbf_gate_record needs +RECORD=<folder>");
    stim_file   = $fopen({path, "/stim.bin"}, "w");
    expect_file = $fopen({path, "/expect.bin"}, "w");
    if (stim_file == 0 || expect_file == 0) $fatal(1, "cannot write vectors into %s", path);
  end

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  always @(posedge mbf_tb_top.clk) begin
    logic [  STIM_W-1:0] stim;
    logic [EXPECT_W-1:0] outputs;
    stim = {
      mbf_tb_top.u_dut.i_rst_n,
      mbf_tb_top.u_dut.i_adc_valid,
      mbf_tb_top.u_dut.i_tx_trigger,
      mbf_tb_top.u_dut.i_adc_overrange,
      mbf_tb_top.u_dut.i_adc_data,
      mbf_tb_top.u_dut.i_tx_desc,
      mbf_tb_top.u_dut.i_psel,
      mbf_tb_top.u_dut.i_penable,
      mbf_tb_top.u_dut.i_pwrite,
      mbf_tb_top.u_dut.i_paddr,
      mbf_tb_top.u_dut.i_pwdata,
      mbf_tb_top.u_dut.i_pstrb,
      mbf_tb_top.u_dut.i_pprot,
      mbf_tb_top.u_dut.i_awready,
      mbf_tb_top.u_dut.i_wready,
      mbf_tb_top.u_dut.i_bid,
      mbf_tb_top.u_dut.i_bresp,
      mbf_tb_top.u_dut.i_bvalid
    };
    outputs = {
      mbf_tb_top.u_dut.o_prdata,
      mbf_tb_top.u_dut.o_pready,
      mbf_tb_top.u_dut.o_pslverr,
      mbf_tb_top.u_dut.o_awid,
      mbf_tb_top.u_dut.o_awaddr,
      mbf_tb_top.u_dut.o_awlen,
      mbf_tb_top.u_dut.o_awsize,
      mbf_tb_top.u_dut.o_awburst,
      mbf_tb_top.u_dut.o_awlock,
      mbf_tb_top.u_dut.o_awcache,
      mbf_tb_top.u_dut.o_awprot,
      mbf_tb_top.u_dut.o_awqos,
      mbf_tb_top.u_dut.o_awvalid,
      mbf_tb_top.u_dut.o_wdata,
      mbf_tb_top.u_dut.o_wstrb,
      mbf_tb_top.u_dut.o_wlast,
      mbf_tb_top.u_dut.o_wvalid,
      mbf_tb_top.u_dut.o_bready,
      mbf_tb_top.u_dut.o_irq
    };
    $fdisplay(stim_file, "%b", stim);
    $fdisplay(expect_file, "%b", outputs);
    cycles++;
  end

  // --------------------------------------------------------------------------
  // Cycle count
  // --------------------------------------------------------------------------
  final begin
    $fclose(stim_file);
    $fclose(expect_file);
    count_file = $fopen({path, "/count.hex"}, "w");
    $fdisplay(count_file, "%08h", cycles);
    $fclose(count_file);
    $display("RECORD %0d cycles of %0d input and %0d output bits", cycles, STIM_W, EXPECT_W);
  end

endmodule
