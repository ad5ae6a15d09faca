// ============================================================================
// mbf_test_scene.svh : bit-exact scene playback from generator files
// ============================================================================

localparam int SCENE_LEAD = 200;
localparam int SCENE_DRAIN = 100000;

// ----------------------------------------------------------------------------
// Programming file
// ----------------------------------------------------------------------------
// Applies the writes in file order and keeps what the walk model needs: the
// ring settings, the frame, and word 0 of every line-table entry per bank.
task automatic play_program(string name);
  int handle;
  logic [31:0] addr;
  logic [31:0] data;
  logic [63:0] word0[2][LINE_ENTRIES];
  int line_bank = RESET_ACTIVE_BANK;
  bit enabled = 1'b0;
  int frame_length = 1;
  int walk_position = 0;
  int writes = 0;
  longint table_end = longint'(LINE_TABLE_BASE) + 2 * longint'(LINE_TABLE_BANK_STRIDE);

  foreach (word0[bank, index]) word0[bank][index] = '0;
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));

  u_apb.quiet = 1'b1;
  while ($fscanf(
      handle, " W %h %h", addr, data
  ) == 2) begin
    write_reg(APB_ADDR_W'(addr), data);
    writes++;
    case (APB_ADDR_W'(addr))
      REG_CTRL:         enabled = data[CTRL_ENABLE_BIT];
      REG_FRAME_LENGTH: frame_length = int'(data[8:0]);
      REG_WALK_POS:     walk_position = int'(data[7:0]);
      REG_RING_BASE:    ring_base = data;
      REG_SLOT_STRIDE:  slot_stride = data;
      REG_SLOT_COUNT:   slot_count = data;
      REG_DESC_BASE:    desc_base = data;
      REG_SWAP: begin
        if (!enabled && (data[SWAP_AT_LINE_LSB+TABLE_LINE] || data[SWAP_AT_FRAME_LSB+TABLE_LINE]))
          line_bank = 1 - line_bank;
      end
      default: begin
        if (longint'(addr) >= longint'(LINE_TABLE_BASE) && longint'(addr) < table_end) begin
          int offset = int'(addr - LINE_TABLE_BASE);
          int bank = offset / int'(LINE_TABLE_BANK_STRIDE);
          int index = (offset % int'(LINE_TABLE_BANK_STRIDE)) / LINE_ENTRY_BYTES;
          int word32 = (offset % LINE_ENTRY_BYTES) / 4;
          if (word32 == 0) word0[bank][index][31:0] = data;
          if (word32 == 1) word0[bank][index][63:32] = data;
        end
      end
    endcase
  end
  $fclose(handle);
  u_apb.quiet = 1'b0;
  if (writes == 0) test_fail($sformatf("%s holds no write", name));
  if (!enabled) test_fail("programming file leaves the block disabled");
  $display("SCENE: %0d writes, line table bank %0d, frame of %0d", writes, line_bank, frame_length);

  // Walk model from the active bank
  u_scoreboard.configure(ring_base, slot_stride, slot_count, desc_base);
  for (int index = 0; index < LINE_ENTRIES; index++) begin
    entries[index] = decode_line_word0(word0[line_bank][index]);
    walk.set_entry(index, entries[index].valid, entries[index].tx_desc, config_error(entries[index]
                   ));
  end
  walk.frame_length = frame_length;
  walk.position = walk_position;
endtask

// ----------------------------------------------------------------------------
// Trigger schedule
// ----------------------------------------------------------------------------
task automatic play_triggers(string folder, output longint last);
  int     handle;
  longint sample;
  int     desc;
  string  echo;
  longint base = next_firing_sample(SCENE_LEAD);
  int     count = 0;

  handle = $fopen({folder, "/triggers.txt"}, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s/triggers.txt", folder));
  last = base;
  while ($fscanf(
      handle, " T %d %d %s", sample, desc, echo
  ) == 3) begin
    fire(base + sample, tx_desc_t'(desc));
    u_adc.play_file({folder, "/", echo}, base + sample);
    last = base + sample;
    count++;
  end
  $fclose(handle);
  if (count == 0) test_fail("trigger schedule is empty");
  $display("SCENE: %0d triggers from sample %0d", count, base);
endtask

// ----------------------------------------------------------------------------
// Overrange counts and flags
// ----------------------------------------------------------------------------
// The model's count and flags of every descriptor, in descriptor order. A
// scene folder written before the file existed is refused, so the check
// cannot be skipped unnoticed.
task automatic check_scene_flags(string name);
  int handle;
  int n, count, flags;
  int rows = 0;
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  while ($fscanf(handle, " F %d %d %d", n, count, flags) == 3) begin
    descriptor_t got;
    if (n != rows || n >= u_scoreboard.lines.size()) test_fail($sformatf("%s: row %0d", name, n));
    got = u_scoreboard.lines[n].desc;
    if (int'(got.overrange_count) != count || int'(got.flags) != flags) begin
      test_fail($sformatf("descriptor %0d: overrange count %0d flags 0x%0h, model %0d and 0x%0h",
                          n, got.overrange_count, got.flags, count, flags));
    end
    rows++;
  end
  $fclose(handle);
  if (rows != u_scoreboard.lines.size()) begin
    test_fail($sformatf("%s holds %0d rows for %0d descriptors", name, rows,
                        u_scoreboard.lines.size()));
  end
  $display("SCENE: overrange count and flags of %0d descriptors compared", rows);
endtask

// ----------------------------------------------------------------------------
// Scene test
// ----------------------------------------------------------------------------
// The expected lines come from the bit-true model through +EXPECT, which
// defaults to the scene's own expect.txt. Descriptor flags are not in that
// file, so their event bits are left out of the counter check, and the
// count and flags of each descriptor are compared from flags.txt instead.
task automatic test_scene();
  string  folder;
  string  dump_name;
  longint last;
  int     lines_wanted;

  if (!$value$plusargs("SCENE=%s", folder)) test_fail("no +SCENE folder");
  if (u_scoreboard.expect_file == "") u_scoreboard.expect_file = {folder, "/expect.txt"};
  events_ignored = (32'(1) << EVENT_OVERRANGE) | (32'(1) << EVENT_FILTER_SATURATED) |
      (32'(1) << EVENT_COMPOUND_SATURATED);

  apply_reset();
  restart_log();
  play_program({folder, "/program.txt"});
  play_triggers(folder, last);

  lines_wanted = u_scoreboard.predicted_lines();
  wait_lines(lines_wanted, longint'(last - adc_index) + SCENE_DRAIN);
  check_scoreboard();
  check_scene_flags({folder, "/flags.txt"});
  if ($value$plusargs("DUMP=%s", dump_name)) u_scoreboard.dump_lines(dump_name);
  $display("SCENE: %0d lines compared with %s", u_scoreboard.lines.size(),
           u_scoreboard.expect_file);
endtask
