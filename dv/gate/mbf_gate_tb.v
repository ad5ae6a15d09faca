// ============================================================================
// mbf_gate_tb.v : replays recorded port vectors into the netlist
// ============================================================================

// Plain Verilog with $readmemb only, so that every simulator that reads the
// cell models can run it. Each cycle the recorded inputs are applied half a
// period before the rising edge and the outputs are compared a quarter period
// before it. An output bit that was x in the recording is not compared.

`timescale 1ns / 1ps

module mbf_gate_tb;

  // --------------------------------------------------------------------------
  // Sizes, as in the package of the design
  // --------------------------------------------------------------------------
`ifdef MBF_NUM_CHANNELS
  localparam CHANNELS = `MBF_NUM_CHANNELS;
`else
  localparam CHANNELS = 64;
`endif
  localparam ADC_W = 14;
  localparam TX_DESC_W = 8;
  localparam APB_ADDR_W = 18;
  localparam APB_DATA_W = 32;
  localparam AXI_ID_W = 4;
  localparam AXI_ADDR_W = 32;
  localparam AXI_DATA_W = 128;
  localparam AXI_STRB_W = 16;
  localparam STIM_W     = 3 + CHANNELS * (ADC_W + 1) + TX_DESC_W + 3 + APB_ADDR_W + APB_DATA_W +
      4 + 3 + 2 + AXI_ID_W + 2 + 1;
  localparam EXPECT_W   = APB_DATA_W + 2 + AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4 + 1 +
      AXI_DATA_W + AXI_STRB_W + 1 + 1 + 1 + 1;
  localparam MAX_CYCLES = 65536;
  localparam PERIOD = 16.0;
  localparam MAX_REPORTS = 20;
  // The units take reset from the register stage of mbf_reset, one edge
  // after the port. Until they have seen it at an edge, the RTL resolves
  // power-up values that the cells keep unknown, so outputs are compared only
  // after RESET_STAGES + 1 edges with reset low at the port.
  localparam RESET_STAGES = 1;

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  reg  [        STIM_W-1:0] stim_mem      [0:MAX_CYCLES-1];
  reg  [      EXPECT_W-1:0] expect_mem    [0:MAX_CYCLES-1];
  reg  [              31:0] count_mem     [           0:0];
  reg  [           8*512:1] stim_path;
  reg  [           8*512:1] expect_path;
  reg  [           8*512:1] count_path;

  // --------------------------------------------------------------------------
  // Ports of the netlist
  // --------------------------------------------------------------------------
  reg                       clk;
  reg                       rst_n;
  reg                       adc_valid;
  reg                       tx_trigger;
  reg  [      CHANNELS-1:0] adc_overrange;
  reg  [CHANNELS*ADC_W-1:0] adc_data;
  reg  [     TX_DESC_W-1:0] tx_desc;
  reg                       psel;
  reg                       penable;
  reg                       pwrite;
  reg  [    APB_ADDR_W-1:0] paddr;
  reg  [    APB_DATA_W-1:0] pwdata;
  reg  [               3:0] pstrb;
  reg  [               2:0] pprot;
  reg                       awready;
  reg                       wready;
  reg  [      AXI_ID_W-1:0] bid;
  reg  [               1:0] bresp;
  reg                       bvalid;

  wire [    APB_DATA_W-1:0] prdata;
  wire                      pready;
  wire                      pslverr;
  wire [      AXI_ID_W-1:0] awid;
  wire [    AXI_ADDR_W-1:0] awaddr;
  wire [               7:0] awlen;
  wire [               2:0] awsize;
  wire [               1:0] awburst;
  wire                      awlock;
  wire [               3:0] awcache;
  wire [               2:0] awprot;
  wire [               3:0] awqos;
  wire                      awvalid;
  wire [    AXI_DATA_W-1:0] wdata;
  wire [    AXI_STRB_W-1:0] wstrb;
  wire                      wlast;
  wire                      wvalid;
  wire                      bready;
  wire                      irq;

  mbf_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_data     (adc_data),
      .i_adc_overrange(adc_overrange),
      .i_tx_trigger   (tx_trigger),
      .i_tx_desc      (tx_desc),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awlock       (awlock),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awqos        (awqos),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .o_irq          (irq)
  );

  wire [EXPECT_W-1:0] outputs = {
    prdata,
    pready,
    pslverr,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awqos,
    awvalid,
    wdata,
    wstrb,
    wlast,
    wvalid,
    bready,
    irq
  };

  // Every output but the address and data buses
  wire [30:0] control = {
    pready,
    pslverr,
    awid,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awqos,
    awvalid,
    wlast,
    wvalid,
    bready,
    irq
  };

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------
  integer cycles;
  integer cycle;
  integer bit_index;
  integer mismatches;
  integer unknown_cycles;
  integer reports;
  integer reset_edges;
  integer unchecked;
  integer first_known;
  reg reset_seen;
  reg checking;
  reg bad;

  always #(PERIOD / 2.0) clk = ~clk;

  initial begin
    clk            = 1'b0;
    mismatches     = 0;
    unknown_cycles = 0;
    reports        = 0;
    first_known    = -1;
    reset_seen     = 1'b0;
    reset_edges    = 0;
    unchecked      = 0;
    checking       = 1'b0;

    if (!$value$plusargs(
            "STIM=%s", stim_path
        ) || !$value$plusargs(
            "EXPECT=%s", expect_path
        ) || !$value$plusargs(
            "COUNT=%s", count_path
        )) begin
      $display("FATAL mbf_gate_tb needs +STIM=, +EXPECT= and +COUNT=");
      $finish;
    end
    count_mem[0] = 32'hxxxx_xxxx;
    $readmemh(count_path, count_mem);
    cycles = count_mem[0];
    if (^count_mem[0] === 1'bx || cycles < 1 || cycles > MAX_CYCLES) begin
      $display("FATAL bad cycle count in %0s", count_path);
      $finish;
    end
    $readmemb(stim_path, stim_mem, 0, cycles - 1);
    $readmemb(expect_path, expect_mem, 0, cycles - 1);
    $display("REPLAY %0d cycles, %0d channels", cycles, CHANNELS);

    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      // Inputs of this edge
      {rst_n, adc_valid, tx_trigger, adc_overrange, adc_data, tx_desc, psel, penable, pwrite,
       paddr, pwdata, pstrb, pprot, awready, wready, bid, bresp, bvalid} = stim_mem[cycle];
      if (^stim_mem[cycle] === 1'bx) begin
        $display("FATAL unknown input in the recording at cycle %0d", cycle);
        $finish;
      end
      #(PERIOD / 4.0);

      if (cycle == 0) $display("control outputs before the first edge %b", control);

      // Outputs against the recording once the units have seen reset
      bad = 1'b0;
      if (reset_edges <= RESET_STAGES) unchecked = unchecked + 1;
      else begin
        for (bit_index = 0; bit_index < EXPECT_W; bit_index = bit_index + 1) begin
          if (expect_mem[cycle][bit_index] !== 1'bx &&
              outputs[bit_index] !== expect_mem[cycle][bit_index]) begin
            bad = 1'b1;
          end
        end
      end
      if (bad) begin
        mismatches = mismatches + 1;
        if (reports < MAX_REPORTS) begin
          reports = reports + 1;
          $display("MISMATCH cycle %0d\n  seen     %b\n  expected %b", cycle, outputs,
                   expect_mem[cycle]);
        end
      end

      // Known outputs once reset has been applied and released
      checking = reset_seen && rst_n === 1'b1;
      if (reset_seen && first_known < 0 && ^control !== 1'bx) first_known = cycle;
      if (checking && (^control === 1'bx || (pready === 1'b1 && ^prdata === 1'bx) ||
                       (awvalid === 1'b1 && ^awaddr === 1'bx) ||
                       (wvalid === 1'b1 && ^wstrb === 1'bx))) begin
        unknown_cycles = unknown_cycles + 1;
        if (reports < MAX_REPORTS) begin
          reports = reports + 1;
          $display("UNKNOWN cycle %0d control %b prdata %h", cycle, control, prdata);
        end
      end
      #(PERIOD / 4.0);

      // Rising edge
      if (rst_n === 1'b0) begin
        reset_seen  = 1'b1;
        reset_edges = reset_edges + 1;
      end
      #(PERIOD / 2.0);
    end

    $display("control outputs known from cycle %0d, the first with reset applied is %0d",
             first_known, first_reset(0));
    $display("%0d cycles replayed, %0d with a mismatch, %0d with an unknown output, %0d before reset",
             cycles, mismatches, unknown_cycles, unchecked);
    if (!reset_seen) $display("FAIL the recording never applies reset");
    else if (mismatches != 0 || unknown_cycles != 0) $display("FAIL gate-level replay");
    else $display("PASS gate-level replay");
    $finish;
  end

  function integer first_reset;
    input integer start;
    integer k;
    begin
      first_reset = -1;
      for (k = cycles - 1; k >= start; k = k - 1) begin
        if (stim_mem[k][STIM_W-1] === 1'b0) first_reset = k;
      end
    end
  endfunction

endmodule
