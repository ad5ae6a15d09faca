// ============================================================================
// mbf_test_registers.svh : register reset values, access types, reset timing
// ============================================================================

// ----------------------------------------------------------------------------
// Reset values and access types
// ----------------------------------------------------------------------------
task automatic check_wait_states(string what, int expected);
  if (u_apb.last_wait_states != expected) begin
    test_fail($sformatf(
              "%s took %0d wait states, expected %0d", what, u_apb.last_wait_states, expected));
  end
endtask

task automatic expect_value(string name, logic [31:0] value, logic [31:0] expected,
                            logic [31:0] mask = '1);
  if ((value & mask) != (expected & mask)) begin
    test_fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  end
endtask

task automatic test_reg_reset();
  localparam int APOD = TABLE_APOD;
  reg_spec_t                  specs    [$];
  logic      [          31:0] value;
  logic      [APB_ADDR_W-1:0] apod_bank[2];

  apply_reset();
  get_reg_table(specs, features_value(HAS_COMPOUND, HAS_TAP, HAS_WAVE_TX));

  // Reset values, one wait state per register read
  foreach (specs[r]) begin
    read_reg(specs[r].addr, value);
    expect_value(specs[r].name, value, specs[r].reset_value, specs[r].check_mask);
    check_wait_states({specs[r].name, " read"}, 1);
  end

  // Access types while disabled
  foreach (specs[r]) begin
    logic [31:0] pattern = 32'hA5C3_5A3C;
    logic [31:0] want;
    bit          read_only = (specs[r].access == ACCESS_RO);
    if (specs[r].addr == REG_CTRL) continue;
    u_apb.apb_write(specs[r].addr, pattern, read_only);
    check_wait_states({specs[r].name, " write"}, 0);
    read_reg(specs[r].addr, value);
    case (specs[r].access)
      ACCESS_RW:  want = (pattern & specs[r].writable_mask);
      ACCESS_W1C: want = specs[r].reset_value & ~pattern;
      default:    want = specs[r].reset_value;
    endcase
    expect_value({specs[r].name, " after write"}, value, want, specs[r].check_mask);
    if (!read_only) write_reg(specs[r].addr, specs[r].reset_value);
  end

  // Unmapped addresses
  foreach (UNMAPPED_ADDRS[k]) begin
    u_apb.apb_read(UNMAPPED_ADDRS[k], value, 1'b1);
    expect_value($sformatf("unmapped 0x%05h", UNMAPPED_ADDRS[k]), value, '0);
    u_apb.apb_write(UNMAPPED_ADDRS[k], 32'hFFFF_FFFF, 1'b1);
  end

  // Range rules
  u_apb.apb_write(REG_FRAME_LENGTH, 32'd0, 1'b1);
  u_apb.apb_write(REG_FRAME_LENGTH, 32'd257, 1'b1);
  u_apb.apb_write(REG_SLOT_COUNT, 32'd0, 1'b1);
  read_reg(REG_FRAME_LENGTH, value);
  expect_value("FRAME_LEN after refused writes", value, 32'd1);
  read_reg(REG_SLOT_COUNT, value);
  expect_value("SLOT_COUNT after refused writes", value, 32'd1);

  // Disabled-only registers refuse writes while enabled
  set_enable(1'b1);
  foreach (specs[r]) begin
    if (!specs[r].disabled_only) continue;
    u_apb.apb_write(specs[r].addr, ~specs[r].reset_value, 1'b1);
    read_reg(specs[r].addr, value);
    expect_value({specs[r].name, " after a refused write"}, value, specs[r].reset_value,
                 specs[r].check_mask);
  end

  // Swap pending while enabled, then applied by clearing ENABLE
  apod_bank[0] = APOD_TABLE_BASE;
  apod_bank[1] = APOD_TABLE_BASE + APOD_TABLE_BANK_STRIDE;
  write_reg(REG_SWAP, 32'(1) << (SWAP_AT_FRAME_LSB + APOD));
  read_reg(REG_SWAP, value);
  expect_value("SWAP pending", value, (32'(1) << APOD) | (32'(1) << (SWAP_AT_FRAME_LSB + APOD)));
  u_apb.apb_write(REG_SWAP, 32'(1) << (SWAP_AT_LINE_LSB + APOD), 1'b1);
  u_apb.apb_write(apod_bank[1] + 18'h14, 32'h0000_0123, 1'b1);
  u_apb.apb_write(apod_bank[0] + 18'h14, 32'h0000_0123, 1'b1);
  set_enable(1'b0);
  read_reg(REG_SWAP, value);
  expect_value("SWAP after disable", value, '0);
  read_reg(REG_BANKS, value);
  expect_value("BANKS after the swap", value, 32'(1) << APOD);
  read_reg(REG_EVENTS, value);
  expect_value("EVENTS after the swap", value, 32'(1) << EVENT_SWAP_DONE);
  write_reg(REG_EVENTS, 32'(1) << EVENT_SWAP_DONE);
  read_reg(REG_EVENTS, value);
  expect_value("EVENTS after clearing", value, '0);

  // The new shadow bank takes writes, the new active bank refuses them
  write_reg(apod_bank[0] + 18'h14, 32'h0000_0ABC);
  read_reg(apod_bank[0] + 18'h14, value);
  expect_value("apodization shadow entry", value, 32'h0000_0ABC);
  u_apb.apb_write(apod_bank[1] + 18'h14, 32'h0000_0123, 1'b1);
  write_reg(line_word_addr(shadow_bank, 3, 5), 32'h1234_5678);
  read_reg(line_word_addr(shadow_bank, 3, 5), value);
  expect_value("line-table word", value, 32'h1234_5678);
endtask

// ----------------------------------------------------------------------------
// APB access in the first cycle after reset ends
// ----------------------------------------------------------------------------
// The transfer is queued before the releasing edge, so its setup phase is the
// first cycle with reset high.
task automatic test_apb_after_reset();
  reg_spec_t        specs         [$];
  logic      [31:0] value;
  bit               error;
  logic      [31:0] id_value = '0;

  get_reg_table(specs, features_value(HAS_COMPOUND, HAS_TAP, HAS_WAVE_TX));
  foreach (specs[r]) if (specs[r].addr == REG_ID) id_value = specs[r].reset_value;

  apply_reset();
  write_reg(REG_IRQ_ENABLE, 32'h0000_0005);

  for (int round = 0; round < 2; round++) begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (7) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (round == 0) u_apb.apb_post(1'b0, REG_ID, '0);
    else u_apb.apb_post(1'b1, REG_IRQ_ENABLE, 32'h0000_0003);
    @(posedge clk);
    @(negedge clk);
    if (!(rst_n && psel && !penable)) test_fail("setup phase not in the first cycle after reset");
    u_apb.apb_collect(value, error);
    if (error) test_fail("PSLVERR on the first access after reset");
    if (round == 0 && value != id_value) test_fail($sformatf("ID reads 0x%08h", value));
  end

  read_reg(REG_IRQ_ENABLE, value);
  if (value != 32'h0000_0003) begin
    test_fail($sformatf("IRQ_ENABLE reads 0x%08h after the first-cycle write", value));
  end
endtask
