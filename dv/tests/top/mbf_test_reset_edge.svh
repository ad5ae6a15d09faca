// ============================================================================
// mbf_test_reset_edge.svh : one-edge resets and transfers cut by reset
// ============================================================================

localparam int EDGE_WAIT_LIMIT = 2000;
localparam logic [31:0] EDGE_RING_BASE = 32'h2000_0000;
localparam logic [31:0] EDGE_COND = 32'h0000_0007;

localparam int EDGE_HELD_ACCESS[6] = '{2, 3, 5, 9, 17, 33};

// Edges that sample the reset port low, 1 for the shortest complete reset
int edge_low_edges = 3;

// Faults of the quiet rule, kept so that every case runs before the test fails
string edge_faults[$];

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Handshake outputs in the cycle under way, read at the falling edge
function automatic string edge_loud_outputs();
  string loud = "";
  if (pready !== 1'b0) loud = {loud, " PREADY"};
  if (pslverr !== 1'b0) loud = {loud, " PSLVERR"};
  if (prdata !== '0) loud = {loud, " PRDATA"};
  if (awvalid !== 1'b0) loud = {loud, " AWVALID"};
  if (wvalid !== 1'b0) loud = {loud, " WVALID"};
  if (bready !== 1'b0) loud = {loud, " BREADY"};
  if (irq !== 1'b0) loud = {loud, " IRQ"};
  return loud;
endfunction

// Called at a falling edge, so that the next rising edge is edge A. The port
// is sampled low at low_edges edges, and the request given is queued before
// edge B, so its setup phase is the cycle that starts at edge B. Returns at
// the falling edge inside that cycle.
task automatic edge_reset(string name, int low_edges, bit post_write,
                          logic [APB_ADDR_W-1:0] post_addr, logic [31:0] post_data);
  rst_n = 1'b0;
  $display("%t %s: edge A next, reset sampled low at %0d edges", $time, name, low_edges);
  for (int edge_offset = 0; edge_offset <= low_edges; edge_offset++) begin
    string loud;
    @(posedge clk);
    @(negedge clk);
    loud = edge_loud_outputs();
    if (loud != "") begin
      edge_faults.push_back($sformatf("%s:%s high in the cycle that starts at edge A + %0d",
                                      name, loud, edge_offset));
    end
    if (edge_offset == low_edges - 1) begin
      rst_n = 1'b1;
      u_apb.apb_post(post_write, post_addr, post_data);
    end
  end
  if (!(psel && !penable && paddr == post_addr)) begin
    test_fail($sformatf("%s: setup phase not in the cycle that starts at edge B", name));
  end
endtask

// The access queued at edge B must be served, then every register must read
// its reset value, but for one that the access at edge B wrote
task automatic edge_after_reset(string name, bit post_write, logic [APB_ADDR_W-1:0] post_addr,
                                logic [31:0] post_data, logic [APB_ADDR_W-1:0] aborted_addr);
  reg_spec_t        specs[$];
  logic      [31:0] first_value;
  logic      [31:0] value;
  bit               error;
  bit               aborted;

  u_apb.apb_collect_status(first_value, error, aborted);
  if (aborted || error) test_fail($sformatf("%s: access at edge B not served", name));
  get_reg_table(specs, features_value(HAS_COMPOUND, HAS_TAP, HAS_WAVE_TX));
  foreach (specs[r]) begin
    logic [31:0] want = specs[r].reset_value;
    if (post_write && specs[r].addr == post_addr) want = post_data;
    if (!post_write && specs[r].addr == post_addr) begin
      if ((first_value & specs[r].check_mask) != (want & specs[r].check_mask)) begin
        test_fail($sformatf("%s: %s reads 0x%08h at edge B, expected 0x%08h", name,
                            specs[r].name, first_value, want));
      end
    end
    read_reg(specs[r].addr, value);
    if ((value & specs[r].check_mask) != (want & specs[r].check_mask)) begin
      test_fail($sformatf("%s: %s reads 0x%08h after reset, expected 0x%08h%s", name,
                          specs[r].name, value, want,
                          (specs[r].addr == aborted_addr) ? " (written by the cut transfer)" : ""));
    end
  end
endtask

// ----------------------------------------------------------------------------
// APB transfers cut by edge A
// ----------------------------------------------------------------------------
// The transfer is timed once without reset for its PREADY cycle. Edge A is
// then put at the start of each access cycle in turn, from the one after the
// setup phase to the PREADY cycle. The master takes the reset at edge A, as
// section 3 of the specification asks, so the DUT must not drive PREADY in
// that cycle either.
task automatic edge_apb_transfer(string kind, bit write, logic [APB_ADDR_W-1:0] addr,
                                 logic [31:0] data, ref int case_count);
  int access_cycles;
  logic [31:0] value;

  if (write) u_apb.apb_write(addr, data);
  else u_apb.apb_read(addr, value);
  access_cycles = u_apb.last_wait_states + 1;
  $display("%s: %0d access cycles without reset", kind, access_cycles);

  for (int access = 1; access <= access_cycles; access++) begin
    string name = $sformatf("%s, edge A at access cycle %0d", kind, access);
    bit    error;
    bit    aborted;
    bit    post_write = !write;
    logic  [APB_ADDR_W-1:0] post_addr = write ? addr : REG_COND;
    logic  [31:0] post_data = write ? 32'h0 : EDGE_COND;

    // Setup phase in the next cycle
    @(negedge clk);
    u_apb.apb_post(write, addr, data);
    @(posedge clk);
    @(negedge clk);
    if (!(psel && !penable)) test_fail($sformatf("%s: no setup phase", name));
    for (int cycle_offset = 1; cycle_offset < access; cycle_offset++) begin
      @(posedge clk);
      @(negedge clk);
      if (pready !== 1'b0) test_fail($sformatf("%s: PREADY before edge A", name));
    end

    edge_reset(name, edge_low_edges, post_write, post_addr, post_data);
    u_apb.apb_collect_status(value, error, aborted);
    if (!aborted) test_fail($sformatf("%s: the transfer completed across edge A", name));
    edge_after_reset(name, post_write, post_addr, post_data, write ? addr : '0);
    case_count++;
  end
endtask

// A geometry write waits while the delay engine reads the geometry memory
// for a line setup, so lines are fired to hold writes in wait states. A
// write still waiting at the cycle before the target gets edge A there, and
// one that completes sooner is followed by the next attempt.
task automatic edge_apb_held_write(int access, ref int case_count);
  string                  name = $sformatf("geometry write, edge A at access cycle %0d", access);
  line_entry_t            lines[$];
  logic [APB_ADDR_W-1:0]  addr = geom_element_addr(1 - shadow_bank, 7);
  longint                 sample;
  logic [31:0]            value;
  bit                     error;
  bit                     aborted;
  bit                     placed = 1'b0;

  lines.push_back(focused_entry(8'd2, 1, 64, 1, 200));
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  sample = next_firing_sample();
  for (int n = 0; n < 60; n++) fire(sample + longint'(n) * 150, 8'd2);
  while (count_finals() == 0) @(posedge clk);

  for (int attempt = 0; attempt < 400 && !placed; attempt++) begin
    @(negedge clk);
    u_apb.apb_post(1'b1, addr, 32'h0000_1234);
    @(posedge clk);
    @(negedge clk);
    if (!(psel && !penable)) test_fail($sformatf("%s: no setup phase", name));
    for (int cycle_offset = 0; cycle_offset < access; cycle_offset++) begin
      if (cycle_offset == access - 1) begin
        placed = 1'b1;
        break;
      end
      @(posedge clk);
      @(negedge clk);
      if (pready === 1'b1) break;
    end
    if (!placed) begin
      u_apb.apb_collect_status(value, error, aborted);
      if (error || aborted) test_fail($sformatf("%s: geometry write refused", name));
    end
  end
  if (!placed) test_fail($sformatf("%s: no write waited that long", name));

  u_tx.cancel();
  edge_reset(name, edge_low_edges, 1'b0, REG_RING_BASE, '0);
  u_apb.apb_collect_status(value, error, aborted);
  if (!aborted) test_fail($sformatf("%s: the transfer completed across edge A", name));
  edge_after_reset(name, 1'b0, REG_RING_BASE, '0, '0);
  case_count++;
endtask

task automatic test_reset_edge_apb();
  int cases = 0;
  void'($value$plusargs("LOW_EDGES=%d", edge_low_edges));
  apply_reset();
  u_apb.own_reset = 1'b1;
  edge_faults.delete();

  edge_apb_transfer("register write", 1'b1, REG_RING_BASE, EDGE_RING_BASE, cases);
  edge_apb_transfer("register write", 1'b1, REG_IRQ_ENABLE, 32'h0000_0005, cases);
  edge_apb_transfer("register read", 1'b0, REG_ID, '0, cases);
  edge_apb_transfer("geometry read", 1'b0, geom_element_addr(0, 5), '0, cases);
  edge_apb_transfer("line-table read", 1'b0, line_word_addr(1, 2, 3), '0, cases);
  foreach (EDGE_HELD_ACCESS[k]) edge_apb_held_write(EDGE_HELD_ACCESS[k], cases);

  foreach (edge_faults[i]) $display("QUIET FAULT %s", edge_faults[i]);
  if (edge_faults.size() != 0) begin
    test_fail($sformatf("%0d of %0d cases drove a handshake output in reset, first: %s",
                        edge_faults.size(), cases, edge_faults[0]));
  end
  $display("%0d APB cases", cases);
endtask

// ----------------------------------------------------------------------------
// AXI transfers cut by edge A
// ----------------------------------------------------------------------------
// The slave takes the reset one edge late, as the block does, so it still
// offers AWREADY, WREADY or BVALID in the cycle that starts at edge A. The
// DUT must not hold a valid or BREADY there, or the handshake completes.
typedef enum int {
  EDGE_AXI_AW,
  EDGE_AXI_W,
  EDGE_AXI_B
} edge_axi_e;

function automatic bit edge_data_burst_open();
  longint offset;
  if (u_axi.bursts.size() == 0) return 1'b0;
  offset = longint'(u_axi.bursts[0].addr) - longint'(ring_base);
  return offset >= 0 && u_axi.bursts[0].len > 1 && u_axi.bursts[0].beats_done > 0;
endfunction

task automatic edge_axi_case(edge_axi_e kind, line_entry_t lines[$]);
  string name = (kind == EDGE_AXI_AW) ? "AW handshake" :
      (kind == EDGE_AXI_W) ? "W handshake" : "B handshake";
  int    waited = 0;
  longint first;

  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  first = next_firing_sample();
  fire_with_echo(first, 8'd2, 15.0e-3);

  // A data burst part-way, then the channel under test held
  while (!edge_data_burst_open()) begin
    @(posedge clk);
    if (++waited > 20 * FIRING_INTERVAL) test_fail($sformatf("%s: no data burst", name));
  end
  if (kind == EDGE_AXI_B) u_axi.hold_responses = 1'b1;
  else u_axi.stall = 1'b1;
  waited = 0;
  forever begin
    @(negedge clk);
    if (kind == EDGE_AXI_AW && awvalid && !awready) break;
    if (kind == EDGE_AXI_W && wvalid && !wready && edge_data_burst_open()) break;
    if (kind == EDGE_AXI_B && !bvalid && u_axi.pending.size() > 0 &&
        u_axi.pending[0].due < u_axi.cycle)
      break;
    if (++waited > EDGE_WAIT_LIMIT) test_fail($sformatf("%s: channel never waited", name));
  end

  // Released for the edge that starts the cycle of edge A
  u_tx.cancel();
  u_axi.ready_low_percent = 0;
  u_axi.stall = 1'b0;
  u_axi.hold_responses = 1'b0;
  fork
    edge_reset(name, edge_low_edges, 1'b0, REG_ID, '0);
    begin
      @(posedge clk);
      @(negedge clk);
      if (kind == EDGE_AXI_AW && awready !== 1'b1) test_fail($sformatf("%s: no AWREADY", name));
      if (kind == EDGE_AXI_W && wready !== 1'b1) test_fail($sformatf("%s: no WREADY", name));
      if (kind == EDGE_AXI_B && bvalid !== 1'b1) test_fail($sformatf("%s: no BVALID", name));
    end
  join
  u_axi.ready_low_percent = 30;
  edge_after_reset(name, 1'b0, REG_ID, '0, '0);
endtask

task automatic test_reset_edge_axi();
  line_entry_t lines[$];
  int          cases = 0;
  void'($value$plusargs("LOW_EDGES=%d", edge_low_edges));
  lines.push_back(focused_entry(8'd2, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  apply_reset();
  u_apb.own_reset = 1'b1;
  u_axi.late_reset = 1'b1;
  edge_faults.delete();

  for (int round = 0; round < 2; round++) begin
    edge_axi_case(EDGE_AXI_AW, lines);
    edge_axi_case(EDGE_AXI_W, lines);
    edge_axi_case(EDGE_AXI_B, lines);
    cases += 3;
  end

  // Lines are whole again after the last cut
  u_adc.echoes.delete();
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  corner_short_lines(2, 8'd2, FIRING_INTERVAL, 15.0e-3);
  wait_lines(2);
  check_scoreboard();
  for (int n = 0; n < 2; n++) begin
    for (int beam = 0; beam < 2; beam++) begin
      check_echo_peak(n, 2, beam, depth_to_output(15.0e-3, LINE_START_SAMPLE, LINE_DECIM));
    end
  end

  foreach (edge_faults[i]) $display("QUIET FAULT %s", edge_faults[i]);
  if (edge_faults.size() != 0) begin
    test_fail($sformatf("%0d faults in %0d cases, first: %s", edge_faults.size(), cases,
                        edge_faults[0]));
  end
  $display("%0d AXI cases", cases);
endtask

// ----------------------------------------------------------------------------
// One-edge reset at power-up, then idle
// ----------------------------------------------------------------------------
localparam int IDLE_CYCLES = 300;

// Outputs that break the idle rule in the cycle under way, read at the
// falling edge. BREADY is high from edge B + 1 on.
function automatic string idle_loud_outputs();
  string loud = "";
  if (pready !== 1'b0) loud = {loud, " PREADY"};
  if (pslverr !== 1'b0) loud = {loud, " PSLVERR"};
  if (prdata !== '0) loud = {loud, " PRDATA"};
  if (awvalid !== 1'b0) loud = {loud, " AWVALID"};
  if (wvalid !== 1'b0) loud = {loud, " WVALID"};
  if (bready !== 1'b1) loud = {loud, " BREADY low"};
  if (irq !== 1'b0) loud = {loud, " IRQ"};
  return loud;
endfunction

// The block starts from its random power-up state with the port sampled low
// at the first edge alone (edge A), so B = A + 1. The DUT's assertions start
// in the cycle that begins at edge B. The ADC stays silent, and nothing is
// driven until the register reads after the idle cycles.
task automatic test_reset_one_edge_idle();
  reg_spec_t        specs[$];
  logic      [31:0] value;
  string            faults[$];

  if (cycle != 0 || rst_n !== 1'b0) test_fail("reset not low at the first edge");
  dut_assert_edge = 2;
  u_adc.running = 1'b0;

  // Edge A samples the power-up low, edge B samples high
  @(posedge clk);
  rst_n <= 1'b1;

  for (int edge_offset = 0; edge_offset < 2 + IDLE_CYCLES; edge_offset++) begin
    string loud;
    @(negedge clk);
    if (edge_offset < 2) loud = edge_loud_outputs();
    else loud = idle_loud_outputs();
    if (loud != "") begin
      faults.push_back($sformatf("%s in the cycle that starts at edge A + %0d", loud, edge_offset));
    end
    if (psel !== 1'b0 || adc_valid !== 1'b0 || tx_trigger !== 1'b0 || rst_n !== 1'b1) begin
      test_fail($sformatf("stimulus driven in the cycle that starts at edge A + %0d",
                          edge_offset));
    end
  end
  foreach (faults[i]) $display("QUIET FAULT%s", faults[i]);
  if (faults.size() != 0) begin
    test_fail($sformatf("%0d idle cycles broke the output rules, first:%s", faults.size(),
                        faults[0]));
  end

  // First accesses since power-up
  if (u_apb.transfer_count != 0) test_fail("APB transfer before the register reads");
  get_reg_table(specs, features_value(HAS_COMPOUND, HAS_TAP, HAS_WAVE_TX));
  foreach (specs[r]) begin
    logic [31:0] mask = specs[r].check_mask;

    // No ADC sample has been presented since reset, so the counter reads 0
    if (specs[r].addr == REG_SAMPLE_COUNT) mask = '1;
    read_reg(specs[r].addr, value);
    expect_value(specs[r].name, value, specs[r].reset_value, mask);
    check_wait_states({specs[r].name, " read"}, 1);
  end
  $display("%0d idle cycles after edge B, %0d registers read", IDLE_CYCLES, specs.size());
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_reset_edge_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_edge_apb":      test_reset_edge_apb();
    "reset_edge_axi":      test_reset_edge_axi();
    "reset_one_edge_idle": test_reset_one_edge_idle();
    default:               found = 1'b0;
  endcase
endtask
