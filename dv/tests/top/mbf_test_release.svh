// ============================================================================
// mbf_test_release.svh : generated cases checked descriptor by descriptor
// ============================================================================

localparam int RELEASE_DRAIN = 400000;
localparam int RELEASE_TAIL = 10000;

// Longest wait of an APB table read behind the delay engine's setup reads.
// The interface specification does not give it yet, so 0 leaves it unchecked
// and the test prints the longest wait seen.
localparam int APB_TABLE_READ_WAIT_MAX = 0;

typedef struct {
  int     state;
  int     cause;
  int     index;
  longint timestamp;
  int     samples;
  int     count;
  int     members;
  int     beams;
  int     mode;
  int     flags;
  int     checks;
} release_desc_t;

localparam int CHECK_SAMPLES = 1;
localparam int CHECK_COUNT = 2;
localparam int CHECK_MEMBERS = 4;
localparam int CHECK_BEAMS = 8;
localparam int CHECK_FLAGS = 16;

release_desc_t release_wanted      [$];
logic   [31:0] release_words       [$][$];
logic   [31:0] release_events;
logic   [31:0] release_events_fixed;
int            release_failures = 0;
int            release_read_wait_max = 0;
int            release_reads = 0;
longint        release_reads_end = -1;

function automatic void release_fail(string text);
  release_failures++;
  tb_error($sformatf("RELEASE: %s", text));
endfunction

// ----------------------------------------------------------------------------
// Model files
// ----------------------------------------------------------------------------
task automatic read_release_descriptors(string name);
  int            handle;
  int            n;
  release_desc_t want;
  string         kind;
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  release_wanted.delete();
  while ($fscanf(handle, " %s", kind) == 1) begin
    if (kind == "E") begin
      void'($fscanf(handle, " %h %h", release_events, release_events_fixed));
      continue;
    end
    if ($fscanf(
            handle,
            " %d %d %d %d %d %d %d %d %d %d %d %d",
            n,
            want.state,
            want.cause,
            want.index,
            want.timestamp,
            want.samples,
            want.count,
            want.members,
            want.beams,
            want.mode,
            want.flags,
            want.checks
        ) != 12 || n != release_wanted.size()) begin
      test_fail($sformatf("%s: bad row %0d", name, release_wanted.size()));
    end
    release_wanted.push_back(want);
  end
  $fclose(handle);
  if (release_wanted.size() == 0) test_fail($sformatf("%s holds no descriptor", name));
endtask

// Expected line file: a header per descriptor, then the words of its samples
task automatic read_release_words(string name);
  int handle;
  int n, state, cause, samples, words;
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  release_words.delete();
  while ($fscanf(handle, " L %d %d %d %d %d", n, state, cause, samples, words) == 5) begin
    logic [31:0] line[$];
    for (int k = 0; k < samples * words; k++) begin
      logic [31:0] value;
      if ($fscanf(handle, " %h", value) != 1) test_fail($sformatf("%s: line %0d cut short", name, n
                                                                  ));
      line.push_back(value);
    end
    if (n != release_words.size()) test_fail($sformatf("%s: line %0d out of order", name, n));
    release_words.push_back(line);
  end
  $fclose(handle);
  if (release_words.size() != release_wanted.size()) begin
    test_fail($sformatf("%s holds %0d lines, the descriptor file %0d", name, release_words.size(),
                        release_wanted.size()));
  end
endtask

task automatic play_gaps(string name, longint base);
  int     handle;
  longint sample;
  int     cycles;
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  while ($fscanf(handle, " G %d %d", sample, cycles) == 2) begin
    u_adc.add_gap(base + sample, cycles);
    $display("RELEASE: ADC gap of %0d cycles before sample %0d", cycles, base + sample);
  end
  $fclose(handle);
endtask

// Bus stalls: ready held low on the AXI write channels between two samples
task automatic play_stalls(string name, longint base);
  int     handle;
  longint start;
  longint finish;
  longint starts  [$];
  longint finishes[$];
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  while ($fscanf(handle, " B %d %d", start, finish) == 2) begin
    starts.push_back(base + start);
    finishes.push_back(base + finish);
  end
  $fclose(handle);
  foreach (starts[i]) begin
    while (adc_index < starts[i]) @(posedge clk);
    u_axi.stall = 1'b1;
    $display("RELEASE: bus stalled from sample %0d", adc_index);
    while (adc_index < finishes[i]) @(posedge clk);
    u_axi.stall = 1'b0;
    $display("RELEASE: bus running from sample %0d", adc_index);
  end
endtask

// Table reads issued back to back once the scan has started
task automatic play_reads(string name, longint base);
  int          handle;
  longint      start;
  logic [31:0] addr;
  logic [31:0] data;
  logic [31:0] want   [$];
  logic [31:0] where  [$];
  handle = $fopen(name, "r");
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  if ($fscanf(handle, " S %d", start) != 1) begin
    $fclose(handle);
    return;
  end
  while ($fscanf(handle, " R %h %h", addr, data) == 2) begin
    where.push_back(addr);
    want.push_back(data);
  end
  $fclose(handle);

  while (adc_index < base + start) @(posedge clk);
  $display("RELEASE: %0d table reads from sample %0d", want.size(), adc_index);
  foreach (where[i]) u_apb.apb_post(1'b0, APB_ADDR_W'(where[i]), '0);
  foreach (where[i]) begin
    bit error;
    int waits;
    while (u_apb.responses.size() == 0) @(posedge clk);
    waits = u_apb.responses[0].wait_states;
    u_apb.apb_collect(data, error);
    release_reads++;
    if (waits > release_read_wait_max) release_read_wait_max = waits;
    if (error) release_fail($sformatf("table read 0x%05h: PSLVERR", where[i]));
    else if (data !== want[i]) begin
      release_fail($sformatf("table read 0x%05h: 0x%08h, model 0x%08h", where[i], data, want[i]));
    end
    if (APB_TABLE_READ_WAIT_MAX > 0 && waits > APB_TABLE_READ_WAIT_MAX) begin
      release_fail($sformatf("table read 0x%05h waited %0d cycles", where[i], waits));
    end
  end
  release_reads_end = adc_index;
  $display("RELEASE: %0d table reads, longest wait %0d cycles, last at sample %0d", release_reads,
           release_read_wait_max, release_reads_end);
endtask

// ----------------------------------------------------------------------------
// Comparison
// ----------------------------------------------------------------------------
function automatic string wanted_text(release_desc_t want, longint base);
  return $sformatf(
      "index=%0d state=%0d cause=%0d ts=%0d count=%0d members=%0d beams=%0d flags=%0h",
      want.index,
      want.state,
      want.cause,
      base + want.timestamp,
      want.count,
      want.members,
      want.beams,
      want.flags
  );
endfunction

// The block counts samples from its reset. Every entry of a case is fired
// once in order, so the first descriptor's index names its trigger and sets
// the origin of the block's timestamps.
function automatic void compare_release(output longint base);
  int lines = u_scoreboard.lines.size();
  int got_n = 0;
  int want_n = 0;
  base = 0;
  if (lines > 0 && u_scoreboard.lines[0].desc.index < u_scoreboard.triggers.size()) begin
    int first = int'(u_scoreboard.lines[0].desc.index);
    base = longint'(u_scoreboard.lines[0].desc.timestamp) -
        (u_scoreboard.triggers[first].sample - u_scoreboard.triggers[0].sample);
  end

  // Descriptors are paired by trigger (index and timestamp), so one extra or
  // missing descriptor is reported alone and the rest stay aligned.
  while (got_n < lines || want_n < release_wanted.size()) begin
    descriptor_t   got;
    release_desc_t want;
    bit            bad = 1'b0;
    if (got_n >= lines) begin
      release_fail($sformatf("descriptor missing, model %s", wanted_text(release_wanted[want_n],
                                                                          base)));
      want_n++;
      continue;
    end
    got = u_scoreboard.lines[got_n].desc;
    if (got.seq != desc_seq_t'(got_n) || u_scoreboard.lines[got_n].slot != got_n % slot_count) begin
      release_fail($sformatf("descriptor %0d: sequence %0d in slot %0d", got_n, got.seq,
                             u_scoreboard.lines[got_n].slot));
    end
    if (want_n >= release_wanted.size()) begin
      release_fail($sformatf("descriptor %0d not in the model: %s members=%0d", got_n,
                             descriptor_text(got), got.members));
      got_n++;
      continue;
    end
    if (!same_trigger(got, release_wanted[want_n], base)) begin
      if (got_n + 1 < lines &&
          same_trigger(u_scoreboard.lines[got_n+1].desc, release_wanted[want_n], base)) begin
        release_fail($sformatf("descriptor %0d not in the model: %s members=%0d", got_n,
                               descriptor_text(got), got.members));
        got_n++;
        continue;
      end
      if (want_n + 1 < release_wanted.size() &&
          same_trigger(got, release_wanted[want_n+1], base)) begin
        release_fail($sformatf("descriptor missing before %0d, model %s", got_n, wanted_text(
                               release_wanted[want_n], base)));
        want_n++;
        continue;
      end
    end
    want = release_wanted[want_n];
    if (int'(got.state) != want.state || int'(got.cause) != want.cause) bad = 1'b1;
    if (int'(got.index) != want.index) bad = 1'b1;
    if (got.timestamp != TIME_W'(base + want.timestamp)) bad = 1'b1;
    if ((want.checks & CHECK_SAMPLES) && int'(got.sample_count) != want.samples) bad = 1'b1;
    if ((want.checks & CHECK_COUNT) && int'(got.overrange_count) != want.count) bad = 1'b1;
    if ((want.checks & CHECK_MEMBERS) && got.members != want.members) bad = 1'b1;
    if ((want.checks & CHECK_BEAMS) && (got.beams != want.beams || int'(got.out_mode) != want.mode))
      bad = 1'b1;
    if ((want.checks & CHECK_FLAGS) && int'(got.flags) != want.flags) bad = 1'b1;
    if (got.reserved != '0) bad = 1'b1;
    if (got.state == DESC_COMPLETE) begin
      int beats = line_beats(out_mode_e'(want.mode), want.beams, want.samples);
      if (!u_scoreboard.lines[got_n].had_in_progress || u_scoreboard.lines[got_n].beats != beats)
        bad = 1'b1;
    end else if (u_scoreboard.lines[got_n].beats != 0 && (want.cause == int'(DROP_SEQUENCE) ||
                                                          want.cause == int'(DROP_CONFIG) ||
                                                          want.cause == int'(DROP_BUSY))) begin
      bad = 1'b1;
    end
    if (!bad && got.state == DESC_COMPLETE) begin
      for (int k = 0; k < release_words[want_n].size(); k++) begin
        if (k >= u_scoreboard.lines[got_n].words.size() ||
            u_scoreboard.lines[got_n].words[k] !== release_words[want_n][k]) begin
          release_fail($sformatf("descriptor %0d word %0d: 0x%08h, model 0x%08h", got_n, k,
                                 (k < u_scoreboard.lines[got_n].words.size()) ?
                                 u_scoreboard.lines[got_n].words[k] : 'x,
                                 release_words[want_n][k]));
          bad = 1'b1;
          break;
        end
      end
    end
    $display("RELEASE: %s descriptor %0d: %s members=%0d flags=%0h beats %0d, model %s",
             bad ? "differs" : "matches", got_n, descriptor_text(got), got.members, got.flags,
             u_scoreboard.lines[got_n].beats, wanted_text(want, base));
    if (bad) release_fail($sformatf("descriptor %0d differs from the model", got_n));
    got_n++;
    want_n++;
  end
endfunction

function automatic bit same_trigger(descriptor_t got, release_desc_t want, longint base);
  return int'(got.index) == want.index && got.timestamp == TIME_W'(base + want.timestamp);
endfunction

task automatic check_release_counters();
  logic [31:0] value;
  int          complete = 0;
  int          dropped = 0;
  foreach (release_wanted[n]) begin
    if (release_wanted[n].state == int'(DESC_COMPLETE)) complete++;
    else dropped++;
  end
  read_reg(REG_LINE_COUNT, value);
  if (value != complete) release_fail($sformatf("LINE_COUNT %0d, model %0d", value, complete));
  read_reg(REG_DROP_COUNT, value);
  if (value != dropped) release_fail($sformatf("DROP_COUNT %0d, model %0d", value, dropped));
  read_reg(REG_EVENTS, value);
  if ((value & release_events_fixed) != (release_events & release_events_fixed)) begin
    release_fail($sformatf("EVENTS 0x%08h, model 0x%08h in bits 0x%08h", value, release_events,
                           release_events_fixed));
  end
endtask

// A short count is compared rather than failed at once, so that the report
// names the descriptors that are missing. The wait also runs well past the
// last trigger, so that descriptors beyond the model's count are seen.
task automatic release_wait(int count, longint last, longint limit);
  longint unsigned start = cycle;
  while ((count_finals() < count || adc_index < last + RELEASE_TAIL) && cycle - start < limit)
    @(posedge clk);
  if (count_finals() < count) begin
    $display("RELEASE: %0d of %0d descriptors after %0d cycles", count_finals(), count, limit);
  end
  start = cycle;
  while (!u_axi.quiescent() && cycle - start < 100000) @(posedge clk);
  repeat (2000) @(posedge clk);
endtask

// ----------------------------------------------------------------------------
// Release case
// ----------------------------------------------------------------------------
// Plays a generated case (+SCENE) with its ADC gaps and table reads, and
// compares every descriptor field that the model fixes, every line word and
// the counters with the bit-true model.
task automatic test_release();
  string  folder;
  longint last;
  longint base;

  if (!$value$plusargs("SCENE=%s", folder)) test_fail("no +SCENE folder");
  read_release_descriptors({folder, "/descriptors.txt"});
  read_release_words({folder, "/expect.txt"});

  apply_reset();
  restart_log();
  play_program({folder, "/program.txt"});
  play_triggers(folder, last);
  base = u_scoreboard.triggers[0].sample;
  play_gaps({folder, "/gaps.txt"}, base);
  fork
    play_reads({folder, "/reads.txt"}, base);
    play_stalls({folder, "/stalls.txt"}, base);
  join_none

  release_wait(release_wanted.size(), last, longint'(last - adc_index) + RELEASE_DRAIN);
  wait fork;
  if (release_reads_end > last) release_fail("the table reads outlast the scan");

  u_scoreboard.replay(log_start);
  compare_release(base);
  $display("RELEASE: first trigger at sample %0d of the block", base);
  if (u_scoreboard.failures != 0) release_fail(u_scoreboard.first_failure);
  if (u_apb.mismatch_count != 0) release_fail("unexpected PSLVERR outcome");
  if (u_axi.protocol_errors != 0) release_fail("AXI protocol error");
  check_release_counters();
  $display("RELEASE: %0d descriptors found, %0d in the model", u_scoreboard.lines.size(),
           release_wanted.size());
  if (release_failures != 0) begin
    test_fail($sformatf("%0d differences from the model", release_failures));
  end
endtask
