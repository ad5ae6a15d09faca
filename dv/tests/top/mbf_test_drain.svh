// ============================================================================
// mbf_test_drain.svh : table swap while a line drains
// ============================================================================

localparam int DRAIN_LENGTH = 768;
localparam real DRAIN_DEPTH = 14.0e-3;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// One harmless word of each table in a bank, written with its present value
task automatic drain_write_tables(int bank, bit expect_error, string when);
  logic [APB_ADDR_W-1:0] addr[NUM_TABLES];
  logic [          31:0] data[NUM_TABLES];
  addr[TABLE_LINE] = line_word_addr(bank, 0, 26);
  data[TABLE_LINE] = 32'h0;
  addr[TABLE_GEOM] = geom_element_addr(bank, 0) + 12;
  data[TABLE_GEOM] = 32'h0;
  addr[TABLE_APOD] = APOD_TABLE_BASE + APB_ADDR_W'(bank) * APOD_TABLE_BANK_STRIDE;
  data[TABLE_APOD] = APOD_FULL_SCALE;
  addr[TABLE_FILT] = FILT_TABLE_BASE + APB_ADDR_W'(bank) * FILT_TABLE_BANK_STRIDE +
      APB_ADDR_W'(FILT_GAIN_OFFSET);
  data[TABLE_FILT] = (bank == shadow_bank) ? GAIN_UNITY : GAIN_UNITY / 4;
  for (int t = 0; t < NUM_TABLES; t++) begin
    int mismatches = u_apb.mismatch_count;
    u_apb.apb_write(addr[t], data[t], expect_error);
    if (u_apb.mismatch_count != mismatches) begin
      test_fail($sformatf("table %0d bank %0d %s: PSLVERR expected %0b", t, bank, when,
                          expect_error));
    end
  end
endtask

task automatic drain_check_banks(logic [31:0] expected, string when);
  logic [31:0] value;
  read_reg(REG_BANKS, value);
  if (value[15:0] !== expected[15:0]) begin
    test_fail($sformatf("BANKS 0x%04h %s, expected 0x%04h", value[15:0], when, expected[15:0]));
  end
endtask

function automatic int drain_peak(int line);
  int peak = 0;
  for (int s = 0; s < int'(u_scoreboard.lines[line].desc.sample_count); s++) begin
    int i_value, q_value, magnitude;
    u_scoreboard.sample_iq(line, 1, s, 0, i_value, q_value);
    magnitude = ((i_value < 0) ? -i_value : i_value) + ((q_value < 0) ? -q_value : q_value);
    if (magnitude > peak) peak = magnitude;
  end
  return peak;
endfunction

// ----------------------------------------------------------------------------
// Swap at the next line while the line ahead waits in the DMA
// ----------------------------------------------------------------------------
// Both banks hold the same line, and the gain table of the second bank is a
// quarter of the first. The slave takes nothing until both lines are
// decided, so line 0 holds its banks in the DMA while the swap applies to
// line 1. The old banks must refuse writes until line 0 is released, and
// each line must carry the gain of its own bank.
task automatic test_swap_drain();
  line_entry_t        bank_a     [$];
  line_entry_t        bank_b     [$];
  int                 old_bank = shadow_bank;
  int                 new_bank = 1 - shadow_bank;
  logic        [31:0] active_new = (new_bank == 1) ? 32'hF : 32'h0;
  logic        [31:0] in_use_old = 32'hF << (8 + 4 * old_bank);
  logic        [31:0] in_use_new = 32'hF << (8 + 4 * new_bank);
  logic        [31:0] value;
  longint             first;
  int                 peak_a;
  int                 peak_b;
  real                ratio;
  bank_a.push_back(focused_entry(8'd9, 1, DRAIN_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bank_b.push_back(focused_entry(8'd9, 1, DRAIN_LENGTH, LINE_DECIM, LINE_START_SAMPLE));
  bring_up_two_banks(bank_a, bank_b, 1);

  // Quarter gain in the new bank
  u_apb.quiet = 1'b1;
  for (int entry = 0; entry < GAIN_ENTRIES; entry++) begin
    write_reg(FILT_TABLE_BASE + APB_ADDR_W'(new_bank) * FILT_TABLE_BANK_STRIDE +
              APB_ADDR_W'(FILT_GAIN_OFFSET + 4 * entry), GAIN_UNITY / 4);
  end
  u_apb.quiet = 1'b0;
  write_reg(REG_EVENTS, 32'h1 << EVENT_SWAP_DONE);

  // Line 0 runs through the front into the stalled DMA
  u_axi.stall = 1'b1;
  first = next_firing_sample();
  fire_with_echo(first, 8'd9, DRAIN_DEPTH);
  wait_sample(first + LINE_START_SAMPLE + DRAIN_LENGTH + 400);
  read_reg(REG_STATUS, value);
  if (value[2:0] != 0 || value[8:4] != 1) begin
    test_fail($sformatf("STATUS 0x%08h with line 0 in the DMA", value));
  end
  drain_check_banks(in_use_old | (active_new ^ 32'hF), "with line 0 in the DMA");

  // Swap request, then the shadow bank is refused until it is taken
  request_swap(1'b0);
  read_reg(REG_SWAP, value);
  if (value[3:0] !== 4'hF) test_fail($sformatf("SWAP 0x%08h after the request", value));
  read_reg(REG_EVENTS, value);
  if (value[EVENT_SWAP_DONE]) test_fail("SWAP_DONE before line 1");
  drain_write_tables(new_bank, 1'b1, "with its swap pending");

  // Line 1 takes the swap while line 0 still waits
  use_entries(bank_b);
  first = next_firing_sample();
  fire_with_echo(first, 8'd9, DRAIN_DEPTH);
  wait_sample(first + 200);
  read_reg(REG_SWAP, value);
  if (value[7:0] !== 8'h0) test_fail($sformatf("SWAP 0x%08h after line 1", value));
  read_reg(REG_EVENTS, value);
  if (!value[EVENT_SWAP_DONE]) test_fail("no SWAP_DONE after line 1");
  drain_check_banks(active_new | in_use_old | in_use_new, "with both lines held");
  drain_write_tables(old_bank, 1'b1, "in use by line 0");
  drain_write_tables(new_bank, 1'b1, "active");

  // Drain, then the old bank is free again
  u_axi.stall = 1'b0;
  wait_lines(2);
  check_scoreboard();
  drain_check_banks(active_new, "after both lines");
  drain_write_tables(old_bank, 1'b0, "after both lines");

  check_echo_peak(0, 1, 0, depth_to_output(DRAIN_DEPTH, LINE_START_SAMPLE, LINE_DECIM));
  check_echo_peak(1, 1, 0, depth_to_output(DRAIN_DEPTH, LINE_START_SAMPLE, LINE_DECIM));
  peak_a = drain_peak(0);
  peak_b = drain_peak(1);
  ratio  = real'(peak_b) / real'(peak_a);
  $display("peak %0d under the old bank, %0d under the new, ratio %0.3f", peak_a, peak_b, ratio);
  if (ratio < 0.22 || ratio > 0.28) test_fail("line 1 does not carry the gain of its bank");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_drain_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "swap_drain": test_swap_drain();
    default:      found = 1'b0;
  endcase
endtask
