// ============================================================================
// mbf_test_rules.svh : interface rules checked at the ports
// ============================================================================

localparam int RULES_LENGTH = 128;
localparam int RULES_STEP = 1500;        // samples between cases, past a line's last sample
localparam int RULES_GAP = 5;            // low cycles of each ADC gap
localparam int RULES_RESUME = 40;        // low cycles after reset before the first sample
localparam int RULES_DRAIN = 140;        // cycles after a disable until the intake is empty
localparam int RULES_WALK_FRAME = 4;
localparam int RULES_WALK_ENTRIES = 6;
localparam int RULES_APERTURE_LATE = 100;  // samples from a line to the next, well under 528
localparam tx_desc_t RULES_FOREIGN = 8'd99;

longint rules_origin = 0;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Reset alone, then the testbench sample that the block numbers 0: the one
// presented in the cycle that starts at edge B, or the next one when the ADC
// is idle there
task automatic rules_reset();
  apply_reset();
  @(negedge clk);
  rules_origin = (adc_valid === 1'b1) ? adc_index : u_adc.next_index;
endtask

task automatic rules_expect_reg(string what, logic [APB_ADDR_W-1:0] addr, logic [31:0] expected);
  logic [31:0] value;
  read_reg(addr, value);
  if (value != expected) begin
    tb_error($sformatf("%s: 0x%05h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
  end
endtask

// Write that must return PSLVERR
task automatic rules_write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  u_apb.apb_write(addr, data, 1'b1);
  if (u_apb.mismatch_count != 0) test_fail($sformatf("write to 0x%05h taken", addr));
endtask

// Early flag of each trigger by the firing-interval rule. Tokens are never
// early and do not move the last accepted line.
function automatic void rules_early_flags(output bit early[$], output bit first[$]);
  longint last_sample = 0;
  int     last_length = -1;
  early.delete();
  first.delete();
  foreach (u_scoreboard.triggers[t]) begin
    trigger_record_t record = u_scoreboard.triggers[t];
    longint interval = (last_length + 16 > 144) ? longint'(last_length + 16) : 144;
    early.push_back(record.result.accepted && last_length >= 0 &&
                    record.sample - last_sample < interval);
    first.push_back(record.result.accepted && last_length < 0);
    if (record.result.accepted) begin
      last_sample = record.sample;
      last_length = int'(record.entry.length);
    end
  end
endfunction

// Every descriptor against its trigger, in runs without BUSY rejects or
// groups: outcome, cause, table index, timestamp from the block's own sample
// count and the early flag. The first line of a check window has no line
// ahead of it on record, so its early flag is left out.
task automatic rules_check_descriptors(string when, string names[$] = {});
  bit early[$];
  bit first[$];
  u_scoreboard.replay(log_start);
  rules_early_flags(early, first);
  if (u_scoreboard.lines.size() != u_scoreboard.triggers.size()) begin
    tb_error($sformatf("%s: %0d descriptors for %0d triggers", when, u_scoreboard.lines.size(),
                       u_scoreboard.triggers.size()));
  end
  foreach (u_scoreboard.triggers[n]) begin
    trigger_record_t record = u_scoreboard.triggers[n];
    bit              complete = record.result.accepted && record.force_cause == DROP_NONE;
    drop_cause_e     cause = record.result.accepted ? record.force_cause : record.result.cause;
    timestamp_t      stamp = timestamp_t'(record.sample - rules_origin);
    string           name = (n < names.size()) ? names[n] : $sformatf("trigger %0d", n);
    descriptor_t     desc;
    if (n >= u_scoreboard.lines.size()) break;
    desc = u_scoreboard.lines[n].desc;
    $display("RULES %s, %s: %s early %0b", when, name, descriptor_text(desc),
             desc.flags.early_trigger);

    if (complete && desc.state != DESC_COMPLETE) begin
      tb_error($sformatf("%s, %s: expected a complete line, got %s", when, name,
                         descriptor_text(desc)));
    end
    if (!complete && (desc.state != DESC_DROPPED || desc.cause != cause)) begin
      tb_error($sformatf("%s, %s: expected a %s drop, got %s", when, name, cause.name(),
                         descriptor_text(desc)));
    end
    if (desc.index != record.result.index) begin
      tb_error($sformatf("%s, %s: index %0d, expected %0d", when, name, desc.index,
                         record.result.index));
    end
    if (desc.timestamp != stamp) begin
      tb_error($sformatf("%s, %s: timestamp %0d, expected %0d", when, name, desc.timestamp, stamp));
    end
    if (!first[n] && desc.flags.early_trigger != early[n]) begin
      tb_error($sformatf("%s, %s: early flag %0b, expected %0b", when, name,
                         desc.flags.early_trigger, early[n]));
    end
  end
endtask

// Scoreboard, bus and counter checks, each finding an error without ending
// the test, so that the rounds after a failing one still run
task automatic rules_check_round(string when);
  logic [31:0] value;
  logic [31:0] want_events = '0;
  int          complete = 0;
  int          dropped = 0;
  if (u_scoreboard.check_all(log_start) != 0) tb_error({when, ": ", u_scoreboard.first_failure});
  if (u_apb.mismatch_count != 0) tb_error({when, ": unexpected PSLVERR outcome"});
  if (u_axi.protocol_errors != 0) tb_error({when, ": AXI protocol error"});

  foreach (u_scoreboard.expected[n]) begin
    if (u_scoreboard.expected[n].complete) begin
      complete++;
      want_events[EVENT_LINE_DONE] = 1'b1;
    end else begin
      dropped++;
      want_events[event_bit(u_scoreboard.expected[n].cause)] = 1'b1;
    end
  end
  want_events[EVENT_EARLY_TRIGGER] = u_scoreboard.expect_early();
  read_reg(REG_LINE_COUNT, value);
  if (value != complete) tb_error($sformatf("%s: LINE_COUNT %0d, expected %0d", when, value, complete));
  read_reg(REG_DROP_COUNT, value);
  if (value != dropped) tb_error($sformatf("%s: DROP_COUNT %0d, expected %0d", when, value, dropped));
  read_reg(REG_EVENTS, value);
  value[EVENT_SWAP_DONE] = 1'b0;
  if (value != want_events) begin
    tb_error($sformatf("%s: EVENTS 0x%08h, expected 0x%08h", when, value, want_events));
  end
endtask

// ----------------------------------------------------------------------------
// Reset with the tables kept, at every walk position
// ----------------------------------------------------------------------------
// Each round fires in-step lines until the walk stands at the position
// wanted and resets the block while the last of them is still acquiring.
// After the reset every table word and both scale words must read back as
// written, and only the registers are programmed again. The transmitter goes
// on from the entry after its last firing, so the walk, back at entry 0,
// gives SEQUENCE tokens until entry 0's descriptor restarts it, and every line
// from then on must match the reference of its entry word for word.
task automatic rules_kept_round(int position, line_entry_t lines[$], ref int transmitter,
                                ref logic [31:0] reference[KEPT_FRAME][$]);
  tx_desc_t pre_reset [$];
  tx_desc_t post_reset[$];
  tx_desc_t none      [$];
  longint   first;
  int       compared;
  int       complete = 0;
  int       restart = -1;
  string    when = $sformatf("reset at walk position %0d", position);

  // In-step lines up to the position, the last one cut by the reset
  do begin
    pre_reset.push_back(tx_desc_t'(21 + transmitter));
    transmitter = (transmitter + 1) % KEPT_FRAME;
  end while (transmitter != position);
  first = next_firing_sample();
  foreach (pre_reset[n]) fire_with_echo(first + longint'(n) * FIRING_INTERVAL, pre_reset[n], KEPT_DEPTH);
  wait_sample(first + longint'(pre_reset.size() - 1) * FIRING_INTERVAL + LINE_START_SAMPLE + 600);
  rules_reset();
  u_tx.cancel();

  // Tables untouched, registers again
  kept_check_tables(when);
  kept_enable(0, none);

  // Rest of the interrupted frame, then entries 0 and 1
  for (int entry = position; entry < KEPT_FRAME; entry++) post_reset.push_back(tx_desc_t'(21 + entry));
  if (position == 0) post_reset.delete();
  post_reset.push_back(8'd21);
  post_reset.push_back(8'd22);
  kept_fire(post_reset);
  transmitter = 2;
  rules_check_descriptors(when);
  rules_check_round(when);

  // Entry 0's descriptor is the first line, at index 0
  foreach (u_scoreboard.lines[n]) begin
    if (u_scoreboard.lines[n].desc.state == DESC_COMPLETE) begin
      restart = n;
      break;
    end
  end
  if (restart != post_reset.size() - 2 || u_scoreboard.lines[restart].desc.index != 0) begin
    tb_error($sformatf("%s: first line is descriptor %0d, expected %0d at entry 0", when, restart,
                       post_reset.size() - 2));
  end

  foreach (u_scoreboard.expected[n]) if (u_scoreboard.expected[n].complete) complete++;
  kept_compare(when, reference, compared);
  if (compared != complete) begin
    tb_error($sformatf("%s: %0d lines compared, expected %0d", when, compared, complete));
  end
endtask

task automatic test_rules_reset_kept();
  line_entry_t        lines      [         $];
  logic        [31:0] reference  [KEPT_FRAME] [$];
  int                 transmitter;

  // The reference leaves the walk and the transmitter at entry 2
  kept_entries(lines);
  kept_reference(lines, reference);
  transmitter = 2;
  rules_kept_round(3, lines, transmitter, reference);
  rules_kept_round(0, lines, transmitter, reference);
  rules_kept_round(1, lines, transmitter, reference);
  rules_kept_round(2, lines, transmitter, reference);
endtask

// ----------------------------------------------------------------------------
// Triggers in and around ADC gaps
// ----------------------------------------------------------------------------
// A trigger in a cycle with ADC valid low takes the index of the next sample
// as its timestamp, and its line is an ADC drop, in every cycle of a gap and
// for every trigger of a gap (interface section 4.6). A trigger in the first
// valid cycle after a gap has the same timestamp and a complete line. A token
// keeps its outcome in a gap.
task automatic test_rules_gap_triggers();
  line_entry_t lines[$];
  string       names[$];
  longint      sample;

  // The ADC stops before reset, so the first trigger comes before sample 0
  lines.push_back(trig_entry(8'd4, 1, RULES_LENGTH));
  u_adc.running = 1'b0;
  repeat (4) @(posedge clk);
  rules_reset();
  restart_log();
  program_static();
  program_tables(lines, 1);
  set_enable(1'b1);
  @(negedge clk);
  if (adc_valid !== 1'b0) test_fail("ADC valid high while the ADC is stopped");
  fire_in_gap(rules_origin, u_tx.gap_run_r + 2, 8'd4);
  names.push_back("before the first sample");
  repeat (RULES_RESUME) @(posedge clk);
  u_adc.running = 1'b1;

  // One case every RULES_STEP samples, each after a gap of its own but the first
  sample = rules_origin + RULES_STEP;
  fire(sample, 8'd4);
  names.push_back("valid high");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire_in_gap(sample, 0, 8'd4);
  names.push_back("first gap cycle");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire_in_gap(sample, RULES_GAP - 1, 8'd4);
  names.push_back("last gap cycle");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire(sample, 8'd4);
  names.push_back("cycle after the gap");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire_in_gap(sample, 1, 8'd4);
  fire_in_gap(sample, 3, 8'd4);
  names.push_back("two in one gap, first");
  names.push_back("two in one gap, second");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  for (int k = 0; k < 3; k++) begin
    fire_in_gap(sample, 2 * k, 8'd4);
    names.push_back($sformatf("three in one gap, number %0d", k + 1));
  end

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire_in_gap(sample, RULES_GAP - 1, 8'd4);
  fire(sample, 8'd4);
  names.push_back("last gap cycle before a valid one");
  names.push_back("cycle after, behind a gap trigger");

  sample += RULES_STEP;
  u_adc.add_gap(sample, RULES_GAP);
  fire_in_gap(sample, 2, RULES_FOREIGN);
  names.push_back("SEQUENCE token in a gap");

  sample += RULES_STEP;
  fire(sample, 8'd4);
  names.push_back("valid high after");

  wait_lines(u_scoreboard.triggers.size());
  rules_check_descriptors("ADC gaps", names);
  check_scoreboard();
endtask

// ----------------------------------------------------------------------------
// Aperture start at the edges of the probe
// ----------------------------------------------------------------------------
// Starts 0, 127 and 128 keep the aperture inside elements 0 to 191 and give
// complete lines with their echo. Starts 129 and 191 pass element 191, so the
// line is decided as a line and then dropped with CONFIG at setup, with the
// descriptor of a drop token (interface section 6.3). Such a line still moves
// the interval check of section 6.8, which the triggers fired 100 samples
// after one show.
function automatic line_entry_t rules_aperture_entry(tx_desc_t desc, int start);
  return aperture_entry(desc, start, element_x(start + NUM_CHANNELS / 2));
endfunction

task automatic test_rules_aperture();
  line_entry_t lines  [$];
  string       names  [$];
  longint      offset [$];
  longint      sample;
  int          starts [7] = '{0, 127, 128, 129, 191, 191, 0};

  foreach (starts[n]) begin
    lines.push_back(rules_aperture_entry(tx_desc_t'(30 + n), starts[n]));
    names.push_back($sformatf("aperture_start %0d", starts[n]));
  end
  lines[5].out_mode = OUT_TAP;
  lines[5].decim_minus_one = '0;
  names[5] = "tap line at aperture_start 191";
  names[6] = "aperture_start 0 after the tap line";
  rules_reset();
  restart_log();
  program_static();
  program_tables(lines, lines.size());
  set_enable(1'b1);

  // Triggers 4 and 6 come 100 samples after the one before
  sample = next_firing_sample();
  foreach (lines[n]) begin
    sample += (n == 4 || n == 6) ? RULES_APERTURE_LATE : SHORT_INTERVAL;
    fire(sample, lines[n].tx_desc);
    if (int'(lines[n].aperture_start) <= APERTURE_LAST && n != 6) begin
      aperture_start = int'(lines[n].aperture_start);
      aperture_echo(sample, element_x(aperture_start + NUM_CHANNELS / 2));
    end
  end

  wait_lines(u_scoreboard.triggers.size());
  rules_check_descriptors("aperture", names);
  for (int n = 0; n < 3; n++) begin
    if (u_scoreboard.lines[n].desc.state != DESC_COMPLETE) continue;
    check_echo_peak(n, 1, 0, depth_to_output(APERTURE_EDGE_DEPTH, LINE_START_SAMPLE, LINE_DECIM));
  end
  check_scoreboard();
endtask

// ----------------------------------------------------------------------------
// WALK_POS and FRAME_LEN writes
// ----------------------------------------------------------------------------
// Entry e expects descriptor 40 + e and the frame holds entries 0 to 3, so
// every descriptor shows the walk position its trigger was decided at.
function automatic tx_desc_t rules_walk_desc(int entry);
  return tx_desc_t'(40 + entry);
endfunction

task automatic rules_fire_spaced(int entries[$], output longint last);
  longint sample = next_firing_sample();
  foreach (entries[k]) begin
    fire(sample, rules_walk_desc(entries[k]));
    last = sample;
    sample += TRIG_STEP;
  end
endtask

task automatic rules_walk_expect(string what, int position, int frame_length);
  rules_expect_reg({what, ", WALK_POS"}, REG_WALK_POS, position);
  rules_expect_reg({what, ", FRAME_LEN"}, REG_FRAME_LENGTH, frame_length);
endtask

// Three triggers in consecutive cycles, the last in the PREADY cycle of the
// write that clears ENABLE, then the write under test right behind it. The
// first trigger restarts the walk from entry 2, and the word of entry 1 has
// just been rewritten, so the next decision comes three cycles after the
// restart (decision waits, interface section 6.1) and the third trigger is
// still in the intake in the access cycle of the write. The write must be
// refused and change nothing, and taken once the intake has drained.
task automatic rules_walk_waiting(string what, logic [APB_ADDR_W-1:0] addr, int value);
  line_words_t words = encode_line_entry(entries[1]);
  logic [31:0] data;
  bit          error;
  longint      first;
  longint      last;
  int          following[$];
  string       when = {what, " with triggers waiting"};

  trig_clear_counts();
  write_reg(REG_FRAME_LENGTH, RULES_WALK_FRAME);
  write_reg(REG_WALK_POS, 2);
  walk.frame_length = RULES_WALK_FRAME;
  walk.position = 2;
  write_reg(line_word_addr(1 - shadow_bank, 1, 0), words[0][31:0]);
  set_enable(1'b1);
  repeat (20) @(posedge clk);

  // Setup of the disabling write in the cycle of the second trigger
  @(negedge clk);
  first = adc_index + 1;
  fire(first, rules_walk_desc(0));
  fire(first + 1, rules_walk_desc(1));
  fire(first + 2, rules_walk_desc(2));
  @(negedge clk);
  u_apb.apb_post(1'b1, REG_CTRL, '0);
  u_apb.apb_post(1'b1, addr, 32'(value));
  u_apb.apb_collect(data, error);
  if (error) test_fail("CTRL write refused");
  u_apb.apb_collect(data, error);
  if (!error) tb_error($sformatf("%s: taken while a trigger waits in the intake", when));

  // Nothing changed, then the retry is taken
  repeat (RULES_DRAIN) @(posedge clk);
  rules_walk_expect({when, ", after the drain"}, walk.position, walk.frame_length);
  write_reg(addr, 32'(value));
  if (addr == REG_WALK_POS) walk.position = value;
  else walk.frame_length = value;
  rules_walk_expect({when, ", retried"}, walk.position, walk.frame_length);

  // Triggers after the write follow it
  following.push_back(walk.position);
  following.push_back(walk.next_position(walk.position));
  following.push_back(0);
  set_enable(1'b1);
  rules_fire_spaced(following, last);
  trig_settle(last);
  set_enable(1'b0);
  rules_check_descriptors(when);
  check_scoreboard();
endtask

task automatic rules_walk_setup();
  line_entry_t lines[$];
  for (int entry = 0; entry < RULES_WALK_ENTRIES; entry++) begin
    lines.push_back(trig_entry(rules_walk_desc(entry), 1, RULES_LENGTH));
  end
  rules_reset();
  restart_log();
  program_static();
  program_tables(lines, RULES_WALK_FRAME);
endtask

// With no trigger waiting, both registers are taken while disabled and
// refused while enabled (case E3), and WALK_POS reads the current position
task automatic test_rules_walk_writes();
  longint last;
  rules_walk_setup();

  // Disabled with no trigger waiting: taken
  write_reg(REG_WALK_POS, 2);
  walk.position = 2;
  rules_walk_expect("disabled", 2, RULES_WALK_FRAME);
  set_enable(1'b1);
  rules_fire_spaced('{2, 3, 0}, last);
  wait_sample(last + 64);
  rules_walk_expect("enabled, after three triggers", 1, RULES_WALK_FRAME);

  // Enabled: refused, nothing changes (case E3)
  rules_write_refused(REG_WALK_POS, 32'd3);
  rules_write_refused(REG_FRAME_LENGTH, 32'd2);
  rules_walk_expect("enabled, after refused writes", 1, RULES_WALK_FRAME);
  rules_fire_spaced('{1, 2}, last);
  trig_settle(last);
  set_enable(1'b0);
  rules_check_descriptors("enabled");
  check_scoreboard();

  // A position past the frame returns to entry 0 after one trigger
  trig_clear_counts();
  write_reg(REG_WALK_POS, 5);
  walk.position = 5;
  rules_walk_expect("past the frame", 5, RULES_WALK_FRAME);
  set_enable(1'b1);
  rules_fire_spaced('{5}, last);
  wait_sample(last + 64);
  rules_walk_expect("past the frame, one trigger later", 0, RULES_WALK_FRAME);
  rules_fire_spaced('{0}, last);
  trig_settle(last);
  set_enable(1'b0);
  rules_check_descriptors("past the frame");
  check_scoreboard();

  // A shorter frame while disabled
  trig_clear_counts();
  write_reg(REG_FRAME_LENGTH, 2);
  walk.frame_length = 2;
  rules_walk_expect("frame of 2", 1, 2);
  set_enable(1'b1);
  rules_fire_spaced('{1, 0, 1}, last);
  trig_settle(last);
  set_enable(1'b0);
  rules_walk_expect("frame of 2, after three triggers", 0, 2);
  rules_check_descriptors("frame of 2");
  check_scoreboard();
endtask

task automatic test_rules_walk_pos_waiting();
  rules_walk_setup();
  rules_walk_waiting("WALK_POS", REG_WALK_POS, 0);
endtask

task automatic test_rules_frame_len_waiting();
  rules_walk_setup();
  rules_walk_waiting("FRAME_LEN", REG_FRAME_LENGTH, 1);
endtask

// ----------------------------------------------------------------------------
// Requests that meet on one register or table
// ----------------------------------------------------------------------------
// Interface sections 5.5, 5.6 and 6.1: a swap request for a table whose swap
// is pending, writes to shadow banks with a swap pending, a line and a frame
// request for one table, pending swaps when ENABLE clears, two writes to one
// register, and triggers in the cycles of the writes that set and clear
// ENABLE.
task automatic test_rules_meeting();
  line_entry_t lines[$];
  logic [31:0] value;
  logic [31:0] banks;
  logic [31:0] pending;
  logic [31:0] data;
  bit          error;
  longint      first;
  logic [APB_ADDR_W-1:0] line_word;
  logic [APB_ADDR_W-1:0] apod_word;
  int          shadow;

  lines.push_back(trig_entry(8'd50, 1, RULES_LENGTH));
  rules_reset();
  restart_log();
  program_static();
  program_tables(lines, 1);
  read_reg(REG_BANKS, banks);
  shadow = 1 - int'(banks[TABLE_LINE]);
  line_word = line_word_addr(shadow, 3, 26);
  apod_word = APOD_TABLE_BASE + APB_ADDR_W'(1 - int'(banks[TABLE_APOD])) * APOD_TABLE_BANK_STRIDE
      + 20;
  // The trigger in the PREADY cycle of the disable can be decided on either
  // bank, so the shadow entry and window are loaded too
  program_line(shadow, 0, lines[0]);
  program_apodization(1 - int'(banks[TABLE_APOD]));
  write_reg(line_word, 32'h1234_5678);
  write_reg(apod_word, 32'h0000_0ABC);

  // ENABLE set with triggers in its setup and PREADY cycles, which are
  // ignored, and one in the cycle after, which is taken
  while (!u_apb.idle()) @(posedge clk);
  @(negedge clk);
  first = adc_index + 3;
  u_tx.fire_at(first - 2, 8'd50);
  u_tx.fire_at(first - 1, 8'd50);
  fire(first, 8'd50);
  u_apb.apb_post(1'b1, REG_CTRL, 32'(1) << CTRL_ENABLE_BIT);
  u_apb.apb_collect(data, error);
  if (error) test_fail("CTRL write refused");

  // A second request for a pending table is refused whole (case E5)
  write_reg(REG_SWAP, 32'(1) << (SWAP_AT_LINE_LSB + TABLE_LINE));
  pending = 32'(1) << TABLE_LINE;
  rules_expect_reg("line swap pending", REG_SWAP, pending);
  rules_write_refused(REG_SWAP, (32'(1) << (SWAP_AT_LINE_LSB + TABLE_LINE)) |
                      (32'(1) << (SWAP_AT_LINE_LSB + TABLE_GEOM)));
  rules_expect_reg("after the refused request", REG_SWAP, pending);

  // Line and frame request for one table: the frame wins
  write_reg(REG_SWAP, (32'(1) << (SWAP_AT_LINE_LSB + TABLE_APOD)) |
            (32'(1) << (SWAP_AT_FRAME_LSB + TABLE_APOD)));
  pending |= (32'(1) << TABLE_APOD) | (32'(1) << (SWAP_AT_FRAME_LSB + TABLE_APOD));
  rules_expect_reg("line and frame request", REG_SWAP, pending);

  // Shadow banks of pending tables refuse writes and keep their words (case E6)
  rules_write_refused(line_word, 32'hDEAD_BEEF);
  rules_write_refused(apod_word, 32'h0000_0123);
  rules_expect_reg("refused line-table write", line_word, 32'h1234_5678);
  rules_expect_reg("refused apodization write", apod_word, 32'h0000_0ABC);

  // Clearing ENABLE applies both pending swaps, and the trigger in its PREADY
  // cycle is taken while the one after it is ignored
  write_reg(REG_EVENTS, EVENT_ALL);
  while (!u_apb.idle()) @(posedge clk);
  @(negedge clk);
  fire(adc_index + 2, 8'd50);
  u_tx.fire_at(adc_index + 3, 8'd50);
  u_apb.apb_post(1'b1, REG_CTRL, '0);
  u_apb.apb_collect(data, error);
  if (error) test_fail("CTRL write refused");
  rules_expect_reg("ENABLE cleared", REG_SWAP, '0);
  value = banks ^ ((32'(1) << TABLE_LINE) | (32'(1) << TABLE_APOD));
  read_reg(REG_BANKS, banks);
  if (banks[NUM_TABLES-1:0] != value[NUM_TABLES-1:0]) begin
    tb_error($sformatf("BANKS 0x%08h after the disable, active banks 0x%0h expected", banks,
                       value[NUM_TABLES-1:0]));
  end
  read_reg(REG_EVENTS, value);
  if (!value[EVENT_SWAP_DONE]) tb_error("no SWAP_DONE event after the disable");

  // Two writes to one register in back-to-back transfers: the last one wins
  u_apb.apb_post(1'b1, REG_IRQ_ENABLE, 32'h0000_0F0F);
  u_apb.apb_post(1'b1, REG_IRQ_ENABLE, 32'h0002_1001);
  u_apb.apb_collect(data, error);
  u_apb.apb_collect(data, error);
  rules_expect_reg("two IRQ_ENABLE writes", REG_IRQ_ENABLE, 32'h0002_1001);
  write_reg(REG_IRQ_ENABLE, '0);

  // Two lines, from the triggers after the enable and in the disable's PREADY
  wait_lines(2);
  rules_check_descriptors("ENABLE edges");
  check_scoreboard();
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_rules_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "rules_reset_kept":        test_rules_reset_kept();
    "rules_gap_triggers":      test_rules_gap_triggers();
    "rules_aperture":          test_rules_aperture();
    "rules_walk_writes":       test_rules_walk_writes();
    "rules_walk_pos_waiting":  test_rules_walk_pos_waiting();
    "rules_frame_len_waiting": test_rules_frame_len_waiting();
    "rules_meeting":           test_rules_meeting();
    default:                   found = 1'b0;
  endcase
endtask
