// ============================================================================
// mbf_test_storm.svh : trigger storms against held tags and line setup
// ============================================================================

localparam int STORM_INTERVAL = 144;        // shortest firing interval of a short line
localparam int STORM_SHORT = 16;            // line length of the held-tag storm
localparam int STORM_LENGTH = 64;           // line length of the sustained storms
localparam int STORM_START = 64;            // start sample, so a line waits little for data
localparam int STORM_TAGS_RUN = 200;        // triggers while every tag is held
localparam int STORM_DRAIN_RUN = 1500;      // triggers of the storm that outlasts the stall
localparam int STORM_CYCLES = 2000;         // triggers of a sustained storm
localparam int STORM_AFTER = 6;             // relaxed lines after a storm
localparam int STORM_WALK_WRITES = 24;      // walk-entry writes during a storm
localparam int STORM_WRITE_STEP = 70;       // samples from one walk-entry write to the next
localparam int STORM_DRAIN = 6000;
localparam int STORM_FILL_MAX = 400;        // lines fired before every tag is held
localparam int STORM_RUN_MAX = 65535;       // a run count of this size is full
localparam int APB_LINE_WRITE_WAIT_MAX = 25;

int storm_status_seen = 0;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Fires the entry that the walk expects, so every trigger is a line or BUSY.
// The storms use a frame of one entry, because a trigger that finds the intake
// full takes no walk step and would put a longer frame out of step.
task automatic storm_fire(longint sample);
  fire(sample, walk.entry_desc[walk.position]);
endtask

task automatic storm_status(output int queued, output int tags);
  logic [31:0] value;
  read_reg(REG_STATUS, value);
  queued = int'(value[2:0]);
  tags   = int'(value[8:4]);
  storm_status_seen++;
endtask

// Waits until the last trigger is well past and every tag is free again
task automatic storm_drain(longint last);
  int queued, tags;
  longint unsigned start = cycle;
  wait_sample(last + STORM_DRAIN);
  do begin
    repeat (200) @(posedge clk);
    storm_status(queued, tags);
    if (cycle - start > 400000) test_fail($sformatf("%0d tags still held after the storm", tags));
  end while (queued != 0 || tags != 0 || !u_axi.quiescent());
  repeat (200) @(posedge clk);
endtask

// Every trigger sent while enabled is in exactly one descriptor: a line or
// token counts one, a BUSY descriptor its run. The descriptors are listed
// first, so that a failure shows where the count went astray.
task automatic check_trigger_record(string name);
  int    covered = 0;
  int    busy = 0;
  int    saturated = 0;
  string problem = "";
  foreach (u_scoreboard.lines[n]) begin
    descriptor_t desc = u_scoreboard.lines[n].desc;
    if (is_busy(desc)) begin
      busy++;
      covered += int'(desc.overrange_count);
      if (int'(desc.overrange_count) >= STORM_RUN_MAX) saturated++;
    end else begin
      covered++;
    end
    $display("STORM: descriptor %0d %s, %0d triggers covered", n, descriptor_text(desc), covered);
  end
  $display("STORM: %s %0d triggers, %0d descriptors, %0d BUSY runs, %0d triggers covered", name,
           u_scoreboard.triggers.size(), u_scoreboard.lines.size(), busy, covered);
  if (covered != u_scoreboard.triggers.size()) begin
    problem = $sformatf("descriptors cover %0d triggers of %0d", covered,
                        u_scoreboard.triggers.size());
  end else if (saturated != 0) begin
    problem = $sformatf("%0d BUSY runs at the saturated count", saturated);
  end
  check_scoreboard();
  if (problem != "") test_fail(problem);
endtask

// Descriptor of the trigger at a sample, after the scoreboard has resolved
function automatic int descriptor_of(longint sample);
  foreach (u_scoreboard.trigger_samples[n]) if (u_scoreboard.trigger_samples[n] == sample) return n;
  return -1;
endfunction

// Lines taken from the triggers inside a window. The first trigger of these
// tests is always a line, so its descriptor ties the block's timestamps to
// the testbench's samples.
function automatic int lines_between(longint first, longint last);
  int     count = 0;
  longint offset;
  if (u_scoreboard.lines.size() == 0) return 0;
  offset = longint'(u_scoreboard.lines[0].desc.timestamp) - u_scoreboard.triggers[0].sample;
  foreach (u_scoreboard.lines[n]) begin
    longint sample = longint'(u_scoreboard.lines[n].desc.timestamp) - offset;
    if (!is_busy(u_scoreboard.lines[n].desc) && sample >= first && sample <= last) count++;
  end
  return count;
endfunction

function automatic line_entry_t storm_entry(tx_desc_t desc, int length);
  return focused_entry(desc, 1, length, 1, STORM_START);
endfunction

// ----------------------------------------------------------------------------
// Every tag held by lines that drain slowly, triggers in every cycle
// ----------------------------------------------------------------------------
// The bus holds ready low on nearly every cycle, so lines wait for their
// descriptors and keep their tags. Lines are fired at the shortest interval
// until STATUS shows all 16 tags in use and an empty firing queue, then a
// trigger comes in every cycle. No queued line can count those triggers.
// With drain set, the storm is longer and the bus runs again part-way
// through it, so tags free up while triggers still come in.
task automatic run_storm_tags(string name, bit drain);
  line_entry_t lines[$];
  longint      sample;
  longint      storm_first;
  longint      last;
  int          queued, tags;
  int          fills = 0;
  int          count;
  int          n;
  lines.push_back(storm_entry(8'd9, STORM_SHORT));
  bring_up(lines, 1);

  u_axi.ready_low_percent = 99;
  u_axi.response_latency = 300;
  sample = next_firing_sample(16);
  forever begin
    storm_status(queued, tags);
    if (tags == LINE_TAGS && queued == 0) break;
    if (tags < LINE_TAGS && adc_index + 8 >= sample) begin
      if (sample < adc_index + 8) sample = adc_index + 8;
      storm_fire(sample);
      sample += STORM_INTERVAL;
      fills++;
    end
    if (fills > STORM_FILL_MAX) test_fail("the line tags were never all held");
  end
  $display("STORM: all %0d tags held, queue empty, after %0d lines", tags, fills);

  storm_first = adc_index + 8;
  count = drain ? STORM_DRAIN_RUN : STORM_TAGS_RUN;
  for (int k = 0; k < count; k++) storm_fire(storm_first + k);
  last = storm_first + count - 1;
  if (drain) begin
    wait_sample(storm_first + STORM_TAGS_RUN);
    u_axi.ready_low_percent = 30;
    u_axi.response_latency = 32;
  end
  wait_sample(last + 1);
  storm_status(queued, tags);
  $display("STORM: after the storm %0d queued, %0d tags", queued, tags);

  // Normal traffic once the bus drains
  u_axi.ready_low_percent = 30;
  u_axi.response_latency = 32;
  do begin
    repeat (200) @(posedge clk);
    storm_status(queued, tags);
  end while (tags != 0);
  sample = next_firing_sample();
  for (int k = 0; k < STORM_AFTER; k++) begin
    storm_fire(sample);
    last = sample;
    sample += STORM_INTERVAL;
  end
  storm_drain(last);

  u_scoreboard.replay(log_start);
  check_trigger_record(name);
  n = descriptor_of(storm_first);
  if (n < 0 || !is_busy(u_scoreboard.lines[n].desc)) begin
    test_fail($sformatf("trigger at %0d, with every tag held, is not the start of a BUSY run",
                        storm_first));
  end
endtask

task automatic test_storm_tags();
  run_storm_tags("storm_tags", 1'b0);
endtask

task automatic test_storm_tags_drain();
  run_storm_tags("storm_tags_drain", 1'b1);
endtask

// ----------------------------------------------------------------------------
// Sustained storm, one trigger per cycle
// ----------------------------------------------------------------------------
// Lines run as fast as the firing queue releases them. With setup bounded at
// any trigger rate, a line leaves the front at least once in every shortest
// firing interval once the first line has its data, so the storm yields at
// least that many lines and none is dropped. With walk_write set, word 0 of the walk entry is written in the
// shadow bank all through the storm.
task automatic run_sustained_storm(string name, bit walk_write);
  line_entry_t lines[$];
  line_words_t words;
  longint      first;
  longint      sample;
  longint      last;
  int          taken;
  int          least;
  int          waits_max = 0;
  int          writes = 0;
  logic [31:0] written = '0;
  logic [31:0] value;
  lines.push_back(storm_entry(8'd9, STORM_LENGTH));
  bring_up(lines, 1);

  first = next_firing_sample();
  for (int k = 0; k < STORM_CYCLES; k++) storm_fire(first + k);
  last = first + STORM_CYCLES - 1;
  sample = last + 2 * STORM_INTERVAL + STORM_LENGTH;
  for (int k = 0; k < STORM_AFTER; k++) begin
    storm_fire(sample);
    last = sample;
    sample += STORM_INTERVAL;
  end

  // The shadow bank's word 0 of entry 0 gets a new length in every write, so
  // the read after the storm shows that the last write landed.
  if (walk_write) begin
    for (int k = 0; k < STORM_WALK_WRITES; k++) begin
      line_entry_t changed = lines[0];
      wait_sample(first + 50 + k * STORM_WRITE_STEP);
      changed.length = line_len_t'(STORM_LENGTH + k + 1);
      words = encode_line_entry(changed);
      written = words[0][31:0];
      write_reg(line_word_addr(1 - shadow_bank, 0, 0), written);
      writes++;
      if (u_apb.last_wait_states > waits_max) waits_max = u_apb.last_wait_states;
      if (u_apb.last_wait_states > APB_LINE_WRITE_WAIT_MAX) begin
        tb_error($sformatf("walk-entry write %0d waited %0d cycles", k, u_apb.last_wait_states));
      end
    end
    $display("STORM: %0d walk-entry writes, longest wait %0d cycles, done at sample %0d", writes,
             waits_max, adc_index);
    if (adc_index > first + STORM_CYCLES) test_fail("the walk-entry writes outlast the storm");
  end

  storm_drain(last);
  if (walk_write) begin
    read_reg(line_word_addr(1 - shadow_bank, 0, 0), value);
    if (value != written) test_fail($sformatf("walk entry word 0 reads 0x%08h, written 0x%08h",
                                              value, written));
  end
  u_scoreboard.replay(log_start);

  // The first line waits up to two intervals for its data and setup
  taken = lines_between(first, first + STORM_CYCLES - 1);
  least = (STORM_CYCLES - 2 * STORM_INTERVAL) / STORM_INTERVAL;
  $display("STORM: %0d lines from %0d storm triggers, at least %0d expected", taken, STORM_CYCLES,
           least);
  check_trigger_record(name);
  if (taken < least) begin
    test_fail($sformatf("%0d lines in a storm of %0d cycles, at least %0d expected", taken,
                        STORM_CYCLES, least));
  end
endtask

task automatic test_storm_sustained();
  run_sustained_storm("storm_sustained", 1'b0);
endtask

task automatic test_storm_walk_write();
  run_sustained_storm("storm_walk_write", 1'b1);
endtask
