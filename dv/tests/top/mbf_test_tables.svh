// ============================================================================
// mbf_test_tables.svh : table contents kept across a reset
// ============================================================================

localparam int KEPT_FRAME = 4;
localparam int KEPT_RESET_CYCLES = 16;
localparam real KEPT_DEPTH = 15.0e-3;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Four entries with different beam counts and decimations, so that a table
// word lost in the reset shows in at least one of them
function automatic void kept_entries(ref line_entry_t lines[$]);
  lines.delete();
  lines.push_back(focused_entry(
                  8'd21, NUM_BEAMS, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING));
  lines.push_back(focused_entry(8'd22, 2, LINE_LENGTH, LINE_DECIM, LINE_START_SAMPLE, BEAM_SPACING
                  ));
  lines.push_back(focused_entry(8'd23, 1, LINE_LENGTH, 4, LINE_START_SAMPLE));
  lines.push_back(focused_entry(8'd24, 2, LINE_LENGTH / 2, 1, LINE_START_SAMPLE, 2.0 * BEAM_SPACING
                  ));
endfunction

// Both banks of every table hold the same contents, and bank 0 is active,
// which is also the bank that a reset makes active
task automatic kept_program(line_entry_t lines[$]);
  logic [31:0] value;
  program_tables(lines, KEPT_FRAME);
  u_apb.quiet = 1'b1;
  program_geometry(RESET_ACTIVE_BANK);
  program_apodization(RESET_ACTIVE_BANK);
  program_filter(RESET_ACTIVE_BANK);
  foreach (lines[index]) program_line(RESET_ACTIVE_BANK, index, lines[index]);
  request_swap();
  u_apb.quiet = 1'b0;
  read_reg(REG_BANKS, value);
  if (value[NUM_TABLES-1:0] != '0) test_fail($sformatf("BANKS 0x%08h after the swap back", value));
endtask

// Reset alone while the transmitter runs on. The firings listed come inside
// the reset and are ignored.
task automatic kept_reset(tx_desc_t in_reset[$]);
  @(negedge clk);
  foreach (in_reset[k]) u_tx.fire_at(adc_index + 4 + 2 * k, in_reset[k]);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (KEPT_RESET_CYCLES) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  if (!u_tx.done()) test_fail("firings meant for the reset still pending after it");
endtask

// Registers after the reset, tables untouched. The firings listed come while
// the block is still disabled and are ignored.
task automatic kept_enable(int walk_position, tx_desc_t while_disabled[$]);
  logic [31:0] value;
  foreach (while_disabled[k]) u_tx.fire_at(adc_index + 20 + 2 * longint'(k), while_disabled[k]);
  restart_log();
  program_static();
  write_reg(REG_FRAME_LENGTH, KEPT_FRAME);
  if (walk_position != 0) write_reg(REG_WALK_POS, walk_position);
  walk.frame_length = KEPT_FRAME;
  walk.position = walk_position;
  while (!u_tx.done()) @(posedge clk);
  repeat (4) @(posedge clk);

  read_reg(REG_BANKS, value);
  if (value[NUM_TABLES-1:0] != '0) tb_error($sformatf("BANKS 0x%08h after reset", value));
  read_reg(REG_WALK_POS, value);
  if (value != walk_position) test_fail($sformatf("WALK_POS %0d before enable", value));
  set_enable(1'b1);
endtask

// The scale word of each geometry bank, then every table word written
task automatic kept_check_tables(string when);
  int mismatches = 0;
  scale_t want = geometry_scale(sound_speed);
  for (int bank = 0; bank < 2; bank++) begin
    logic [31:0] value;
    read_reg(GEOM_TABLE_BASE + APB_ADDR_W'(bank) * GEOM_TABLE_BANK_STRIDE, value);
    if (value != want) begin
      tb_error(
          $sformatf(
          "%s: geometry scale of bank %0d reads 0x%08h, written 0x%08h", when, bank, value, want));
    end
  end

  u_apb.quiet = 1'b1;
  foreach (table_written[addr]) begin
    logic [31:0] value;
    read_reg(addr, value);
    if (value != table_written[addr]) begin
      if (mismatches < 8) begin
        $display("%s: table word 0x%05h reads 0x%08h, written 0x%08h", when, addr, value,
                 table_written[addr]);
      end
      mismatches++;
    end
  end
  u_apb.quiet = 1'b0;
  if (mismatches != 0) begin
    tb_error($sformatf("%s: %0d of %0d table words changed", when, mismatches, table_written.size()
             ));
  end
  $display("%s: %0d table words read back", when, table_written.size());
endtask

// Fires the descriptors in order, one line interval apart, each with the
// same point echo
task automatic kept_fire(tx_desc_t descs[$]);
  longint first = next_firing_sample();
  foreach (descs[n]) fire_with_echo(first + longint'(n) * FIRING_INTERVAL, descs[n], KEPT_DEPTH);
  wait_lines(descs.size());
endtask

// Every complete line against the reference line of its entry, word for word
task automatic kept_compare(string when, ref logic [31:0] reference[KEPT_FRAME][$],
                            output int compared);
  compared = 0;
  u_scoreboard.replay(log_start);
  foreach (u_scoreboard.lines[n]) begin
    descriptor_t desc = u_scoreboard.lines[n].desc;
    int index = int'(desc.index);
    int differ = 0;
    int first_differ = -1;
    if (desc.state != DESC_COMPLETE) continue;
    if (index >= KEPT_FRAME || reference[index].size() == 0) begin
      tb_error($sformatf("%s: line %0d of entry %0d has no reference", when, n, index));
      continue;
    end
    if (u_scoreboard.lines[n].words.size() != reference[index].size()) begin
      tb_error($sformatf(
               "%s: line %0d of entry %0d holds %0d words, reference %0d",
               when,
               n,
               index,
               u_scoreboard.lines[n].words.size(),
               reference[index].size()
               ));
      continue;
    end
    for (int w = 0; w < reference[index].size(); w++) begin
      if (u_scoreboard.lines[n].words[w] !== reference[index][w]) begin
        if (first_differ < 0) first_differ = w;
        differ++;
      end
    end
    if (differ != 0) begin
      tb_error($sformatf(
               "%s: line %0d of entry %0d, %0d of %0d words differ, first %0d: 0x%08h, not 0x%08h",
               when,
               n,
               index,
               differ,
               reference[index].size(),
               first_differ,
               u_scoreboard.lines[n].words[first_differ],
               reference[index][first_differ]
               ));
    end
    compared++;
  end
endtask

// Echo peak of every beam of every complete line
task automatic kept_check_echoes(line_entry_t lines[$]);
  foreach (u_scoreboard.lines[n]) begin
    descriptor_t desc = u_scoreboard.lines[n].desc;
    line_entry_t entry;
    if (desc.state != DESC_COMPLETE) continue;
    entry = lines[desc.index];
    for (int beam = 0; beam < int'(entry.beams_minus_one) + 1; beam++) begin
      check_echo_peak(n, int'(entry.beams_minus_one) + 1, beam, depth_to_output(
                      KEPT_DEPTH, LINE_START_SAMPLE, int'(entry.decim_minus_one) + 1));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Reference lines
// ----------------------------------------------------------------------------
// Two frames and the start of a third. The lines of the first frame are the
// reference of their entries, once the later frames have given the same
// words, so a line's data depends on its entry and its echo alone.
task automatic kept_reference(line_entry_t lines[$], ref logic [31:0] reference[KEPT_FRAME][$]);
  int compared;
  apply_reset();
  restart_log();
  program_static();
  table_written.delete();
  kept_program(lines);
  kept_check_tables("after programming");
  if (error_count != 0) test_fail("table words do not read back as written");
  set_enable(1'b1);

  kept_fire('{8'd21, 8'd22, 8'd23, 8'd24, 8'd21, 8'd22, 8'd23, 8'd24, 8'd21, 8'd22});
  check_scoreboard();
  kept_check_echoes(lines);
  for (int index = 0; index < KEPT_FRAME; index++) begin
    reference[index] = u_scoreboard.lines[index].words;
  end
  kept_compare("before reset", reference, compared);
  if (compared != 10) test_fail($sformatf("%0d lines compared before reset", compared));
  if (error_count != 0) test_fail("lines of one entry differ before any reset");
endtask

// ----------------------------------------------------------------------------
// Reset with the tables kept
// ----------------------------------------------------------------------------
// The block is reset between frames and only its registers are written
// again. Every table word must read back as written, and a full frame must
// give the reference lines. Bank 1, which holds the same tables, is then
// swapped in and must give them too.
task automatic test_reset_tables_kept();
  line_entry_t        lines    [         $];
  logic        [31:0] reference[KEPT_FRAME] [$];
  tx_desc_t           none     [         $];
  int                 compared;
  logic        [31:0] value;

  kept_entries(lines);
  kept_reference(lines, reference);

  kept_reset(none);
  kept_check_tables("after reset");
  kept_enable(0, none);
  kept_fire('{8'd21, 8'd22, 8'd23, 8'd24, 8'd21});
  kept_compare("after reset", reference, compared);
  check_scoreboard();
  if (compared != 5) tb_error($sformatf("after reset: %0d lines compared, expected 5", compared));
  kept_check_echoes(lines);

  // Bank 1 swapped in while disabled
  set_enable(1'b0);
  write_reg(REG_LINE_COUNT, 0);
  write_reg(REG_DROP_COUNT, 0);
  write_reg(REG_EVENTS, EVENT_ALL);
  write_reg(REG_WALK_POS, 0);
  walk.position = 0;
  request_swap();
  read_reg(REG_BANKS, value);
  if (value[NUM_TABLES-1:0] != '1) test_fail($sformatf("BANKS 0x%08h after the swap", value));
  restart_log();
  set_enable(1'b1);
  kept_fire('{8'd21, 8'd22, 8'd23, 8'd24});
  kept_compare("bank 1", reference, compared);
  check_scoreboard();
  if (compared != 4) tb_error($sformatf("bank 1: %0d lines compared, expected 4", compared));
  kept_check_echoes(lines);
endtask

// ----------------------------------------------------------------------------
// Walk restart after a reset with the tables kept
// ----------------------------------------------------------------------------
// Two resets, each with the transmitter in mid-frame, and the line table is
// never written again. After the first the walk starts at entry 0, after the
// second at entry 1, so the first restart to entry 0 is decided before any
// decision at entry 0. Every descriptor must follow the walk, and every line
// must give the reference words of its entry.
task automatic test_reset_walk_kept();
  line_entry_t        lines    [         $];
  logic        [31:0] reference[KEPT_FRAME] [$];
  tx_desc_t           none     [         $];
  int                 compared;

  kept_entries(lines);
  kept_reference(lines, reference);

  // Walk at entry 0, transmitter at entry 3
  kept_reset('{8'd23});
  kept_enable(0, none);
  kept_fire('{8'd24, 8'd21, 8'd22, 8'd23, 8'd24, 8'd21});
  check_scoreboard();
  kept_compare("after reset 1", reference, compared);
  if (compared != 5) tb_error($sformatf("after reset 1: %0d lines compared, expected 5", compared));
  kept_check_echoes(lines);

  // Walk set to entry 1, transmitter at entry 3
  kept_reset('{8'd22});
  kept_enable(1, '{8'd23});
  kept_fire('{8'd24, 8'd21, 8'd22, 8'd23, 8'd24, 8'd21});
  check_scoreboard();
  kept_compare("after reset 2", reference, compared);
  if (compared != 5) tb_error($sformatf("after reset 2: %0d lines compared, expected 5", compared));
  kept_check_echoes(lines);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_table_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_tables_kept": test_reset_tables_kept();
    "reset_walk_kept":   test_reset_walk_kept();
    default:             found = 1'b0;
  endcase
endtask
