// ============================================================================
// mbf_test_trigger.svh : trigger intake, walk and line-table word 0
// ============================================================================

localparam int TRIG_START = 64;             // start sample, so a line waits little for data
localparam int TRIG_GAP = 1400;             // samples from one burst to the next
localparam int TRIG_BURST_MAX = 20;         // intake depth, so a burst is decided in full
localparam int TRIG_FOREIGN = 99;           // descriptor that no entry expects
localparam int TRIG_STEP = 200;             // spacing of triggers that move the walk
localparam int TRIG_DECISION_LAG = 64;      // latest decision after arrival, with margin
localparam int TRIG_LINE_WRITE_WAITS = 20;  // wait states of a line-table write, at most
localparam int TRIG_LINE_READ_WAITS = 22;   // wait states of a line-table read, at most
localparam int TRIG_SETTLE_LIMIT = 400000;

int trig_frame = 3;

// The outcome of every trigger is checked against the decision rules through
// the testbench's walk model, and its descriptor by the scoreboard. Line
// data is not compared with the bit-true model, which has no swaps while
// enabled and no register access timing.

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// One focused line. Entries differ in beams and length, so a complete line
// shows the entry and bank it was decided on.
function automatic line_entry_t trig_entry(tx_desc_t desc, int beams, int length);
  return focused_entry(desc, beams, length, 1, TRIG_START);
endfunction

function automatic tx_desc_t trig_desc_at(int position);
  return walk.entry_desc[position];
endfunction

function automatic int trig_next(int position, int steps = 1);
  int result = position;
  for (int k = 0; k < steps; k++) result = walk.next_position(result);
  return result;
endfunction

// Fires a list of descriptors, spacing samples apart, and returns the last sample
task automatic trig_burst(longint first, int spacing, tx_desc_t descs[$], output longint last);
  if (descs.size() > TRIG_BURST_MAX) test_fail("burst longer than the intake");
  foreach (descs[k]) fire(first + longint'(k) * spacing, descs[k]);
  last = first + longint'(descs.size() - 1) * spacing;
endtask

// In-step descriptors from the model's walk position on
function automatic void trig_in_step(ref tx_desc_t descs[$], input int count, input int skip = -1,
                                     input int repeat_at = -1, input int foreign_at = -1);
  int position = walk.position;
  descs.delete();
  for (int k = 0; k < count; k++) begin
    if (k == foreign_at) descs.push_back(tx_desc_t'(TRIG_FOREIGN));
    if (k != skip) descs.push_back(trig_desc_at(position));
    if (k == repeat_at) descs.push_back(trig_desc_at(position));
    position = walk.next_position(position);
  end
endfunction

// Waits until the intake, the queue and every tag are empty and the bus is idle
task automatic trig_settle(longint last);
  int queued, tags;
  longint unsigned start = cycle;
  wait_sample(last + 1);
  do begin
    repeat (100) @(posedge clk);
    storm_status(queued, tags);
    if (cycle - start > TRIG_SETTLE_LIMIT) test_fail($sformatf("%0d tags still held", tags));
  end while (queued != 0 || tags != 0 || !u_axi.quiescent() || !u_tx.done());
  repeat (100) @(posedge clk);
endtask

task automatic trig_check_walk_pos();
  logic [31:0] value;
  read_reg(REG_WALK_POS, value);
  if (value != walk.position) begin
    test_fail($sformatf("WALK_POS %0d, walk model %0d", value, walk.position));
  end
endtask

// Clears the counters and events, so that a new enable starts a new check
task automatic trig_clear_counts();
  write_reg(REG_LINE_COUNT, '0);
  write_reg(REG_DROP_COUNT, '0);
  write_reg(REG_EVENTS, EVENT_ALL);
  restart_log();
endtask

// Sets ENABLE and fires the first trigger in the first enabled cycle. A
// register write has no wait state, so an access posted in cycle C has its
// setup phase in C + 1 and PREADY in C + 2, and a write of ENABLE applies to
// triggers from C + 3 on. Triggers in the setup and PREADY cycles are ignored
// and not recorded. With a position given, WALK_POS is written in the
// transfer right before, which moves the burst two cycles later.
task automatic trig_enable_and_fire(int spacing, tx_desc_t descs[$], output longint last,
                                    input int position = -1);
  logic   [31:0] data;
  bit            error;
  longint        first;
  int            lead = (position >= 0) ? 2 : 0;
  while (!u_apb.idle()) @(posedge clk);
  @(negedge clk);
  first = adc_index + 3 + lead;
  u_tx.fire_at(first - 2, trig_desc_at(0));
  u_tx.fire_at(first - 1, trig_desc_at(0));
  trig_burst(first, spacing, descs, last);
  if (position >= 0) u_apb.apb_post(1'b1, REG_WALK_POS, 32'(position));
  u_apb.apb_post(1'b1, REG_CTRL, 32'(1) << CTRL_ENABLE_BIT);
  if (position >= 0) begin
    u_apb.apb_collect(data, error);
    if (error) test_fail("WALK_POS write refused");
  end
  u_apb.apb_collect(data, error);
  if (error) test_fail("CTRL write refused");
endtask

// Clears ENABLE with a trigger in the PREADY cycle of the write, which is
// still taken, and one in the cycle after it, which is ignored
task automatic trig_disable_and_fire(output longint last);
  logic [31:0] data;
  bit          error;
  while (!u_apb.idle()) @(posedge clk);
  @(negedge clk);
  last = adc_index + 2;
  fire(last, trig_desc_at(walk.position));
  u_tx.fire_at(last + 1, trig_desc_at(walk.position));
  u_apb.apb_post(1'b1, REG_CTRL, '0);
  u_apb.apb_collect(data, error);
  if (error) test_fail("CTRL write refused");
endtask

// ----------------------------------------------------------------------------
// Short frames, triggers one to three cycles apart
// ----------------------------------------------------------------------------
// With a frame of one to three entries the entries that the sequencer reads
// ahead of the walk wrap within a burst. Bursts follow the walk, miss one
// trigger, repeat one or carry a foreign descriptor, and start at whatever
// position the burst before left.
task automatic test_trig_short_frames();
  line_entry_t lines  [$];
  tx_desc_t    descs  [$];
  longint      sample;
  longint      last;
  void'($value$plusargs("FRAME=%d", trig_frame));
  for (int i = 0; i < trig_frame; i++)
    lines.push_back(trig_entry(tx_desc_t'(40 + i), 1 + i % 2, 16 + 8 * i));
  bring_up(lines, trig_frame);

  sample = next_firing_sample();
  for (int spacing = 1; spacing <= 3; spacing++) begin
    for (int pattern = 0; pattern < 5; pattern++) begin
      case (pattern)
        0: trig_in_step(descs, 6);
        1: trig_in_step(descs, 7, 2);
        2: trig_in_step(descs, 6, -1, 1);
        3: trig_in_step(descs, 6, -1, -1, 2);
        default: trig_in_step(descs, TRIG_BURST_MAX - 1, 4, 9, 13);
      endcase
      trig_burst(sample, spacing, descs, last);
      sample = last + TRIG_GAP;
    end
  end

  trig_settle(last);
  trig_check_walk_pos();
  u_scoreboard.replay(log_start);
  check_trigger_record(test_name);
endtask

// ----------------------------------------------------------------------------
// Restart at every walk position
// ----------------------------------------------------------------------------
// The walk is moved to position p by relaxed triggers, then entry 0's
// descriptor arrives and the next triggers follow it one cycle apart: in
// step, with one repeated, with one missing, and with entry 0's descriptor
// twice in a row.
task automatic test_trig_restart();
  line_entry_t lines  [$];
  tx_desc_t    descs  [$];
  longint      sample;
  longint      last;
  int          after;
  void'($value$plusargs("FRAME=%d", trig_frame));
  for (int i = 0; i < trig_frame; i++)
    lines.push_back(trig_entry(tx_desc_t'(60 + i), 1 + i % 2, 16 + 4 * i));
  bring_up(lines, trig_frame);

  sample = next_firing_sample();
  for (int position = 0; position < trig_frame; position++) begin
    for (int variant = 0; variant < 4; variant++) begin
      while (walk.position != position) begin
        fire(sample, trig_desc_at(walk.position));
        sample += TRIG_STEP;
      end
      after = trig_next(0);
      descs.delete();
      descs.push_back(trig_desc_at(0));
      case (variant)
        0: for (int k = 0; k < 3; k++) descs.push_back(trig_desc_at(trig_next(after, k)));
        1: begin
          descs.push_back(trig_desc_at(after));
          descs.push_back(trig_desc_at(after));
          descs.push_back(trig_desc_at(trig_next(after)));
        end
        2: for (int k = 1; k < 4; k++) descs.push_back(trig_desc_at(trig_next(after, k)));
        default: begin
          descs.push_back(trig_desc_at(0));
          descs.push_back(trig_desc_at(after));
          descs.push_back(trig_desc_at(trig_next(after)));
        end
      endcase
      trig_burst(sample, 1, descs, last);
      sample = last + TRIG_GAP;
    end
  end

  trig_settle(last);
  trig_check_walk_pos();
  u_scoreboard.replay(log_start);
  check_trigger_record(test_name);
endtask

// ----------------------------------------------------------------------------
// Walk position written while disabled, trigger in the first enabled cycle
// ----------------------------------------------------------------------------
// Entries past the frame are programmed too, so a position written beyond
// the frame is decided on its own entry and then returns to 0. Each enable
// is checked on its own, since descriptor numbering restarts with it. While
// the burst runs, writes of WALK_POS and FRAME_LEN are refused.
localparam int TRIG_TABLE_ENTRIES = 6;

task automatic trig_walk_segment(int frame_length, int position, int spacing, int variant);
  tx_desc_t        descs [$];
  longint          last;
  logic     [31:0] value;
  write_reg(REG_FRAME_LENGTH, frame_length);
  write_reg(REG_WALK_POS, (position + 1) % TRIG_TABLE_ENTRIES);
  write_reg(REG_WALK_POS, position);
  read_reg(REG_WALK_POS, value);
  if (value != position) test_fail($sformatf("WALK_POS reads %0d, written %0d", value, position));
  if (variant == 0) write_reg(REG_WALK_POS, (position + 1) % TRIG_TABLE_ENTRIES);
  trig_clear_counts();
  walk.frame_length = frame_length;
  walk.position = position;

  // In step from the written position, or entry 0's descriptor first
  if (variant == 1) descs.push_back(trig_desc_at(0));
  for (int k = 0; k < 4; k++) begin
    int at = (variant == 1) ? trig_next(0, k + 1) : trig_next(position, k);
    if (variant == 0 && k == 0) at = position;
    descs.push_back(trig_desc_at(at));
  end
  if (variant == 0) trig_enable_and_fire(spacing, descs, last, position);
  else trig_enable_and_fire(spacing, descs, last);
  u_apb.apb_write(REG_WALK_POS, 32'((position + 2) % TRIG_TABLE_ENTRIES), 1'b1);
  u_apb.apb_write(REG_FRAME_LENGTH, 32'(frame_length % 4 + 1), 1'b1);
  wait_sample(last + 4);
  trig_disable_and_fire(last);

  trig_settle(last);
  trig_check_walk_pos();
  read_reg(REG_FRAME_LENGTH, value);
  if (value != frame_length)
    test_fail($sformatf("FRAME_LEN reads %0d, written %0d", value, frame_length));
  u_scoreboard.replay(log_start);
  check_trigger_record($sformatf(
                       "%s frame %0d position %0d spacing %0d variant %0d",
                       test_name,
                       frame_length,
                       position,
                       spacing,
                       variant
                       ));
endtask

task automatic test_trig_walk_pos();
  line_entry_t lines[$];
  void'($value$plusargs("FRAME=%d", trig_frame));
  for (int i = 0; i < TRIG_TABLE_ENTRIES; i++)
    lines.push_back(trig_entry(tx_desc_t'(70 + i), 1 + i % 2, 16 + 4 * i));
  apply_reset();
  restart_log();
  program_static();
  program_tables(lines, trig_frame);

  // Every position of the frame, the one after it and the last entry
  for (int position = 0; position <= trig_frame + 1; position++) begin
    for (int spacing = 1; spacing <= 3; spacing++) begin
      for (int variant = 0; variant < 2; variant++) begin
        trig_walk_segment(trig_frame, (position > trig_frame) ? TRIG_TABLE_ENTRIES - 1 : position,
                          spacing, variant);
      end
    end
  end

  // A new frame length with the walk at its last entry, so the entries read
  // ahead of the walk change with it
  for (int frame_length = 1; frame_length <= 4; frame_length++) begin
    trig_walk_segment(frame_length, frame_length - 1, 1, 0);
    trig_walk_segment(frame_length, frame_length - 1, 1, 1);
  end
endtask

// ----------------------------------------------------------------------------
// Line-table reads and writes during bursts and line setup
// ----------------------------------------------------------------------------
// Reads of both banks and writes of the shadow bank run back to back while
// bursts of one trigger per cycle, with restarts, keep the sequencer and
// line setup busy.
// Every read returns the word last written, and no access waits longer than
// the bound of the register interface.
task automatic test_trig_table_reads();
  localparam int ROUNDS = 4;
  localparam int BURSTS = 12;
  localparam int BURST_SPACING = 420;
  line_entry_t        bank_lines    [2] [$];
  line_words_t        words         [2] [3];
  tx_desc_t           descs         [$];
  longint             sample;
  longint             last;
  int                 active;
  int                 shadow;
  int                 reads = 0;
  int                 writes = 0;
  int                 read_max = 0;
  int                 write_max = 0;
  int                 round = 0;
  logic        [31:0] value;
  for (int i = 0; i < 3; i++) begin
    bank_lines[0].push_back(trig_entry(tx_desc_t'(80 + i), 1, 16 + 8 * i));
    bank_lines[1].push_back(trig_entry(tx_desc_t'(80 + i), 2, 24 + 8 * i));
  end
  bring_up_two_banks(bank_lines[0], bank_lines[1], 3);
  active = shadow_bank;
  shadow = 1 - shadow_bank;
  for (int i = 0; i < 3; i++) begin
    words[active][i] = encode_line_entry(bank_lines[0][i]);
    words[shadow][i] = encode_line_entry(bank_lines[1][i]);
  end

  sample = next_firing_sample();
  // In step, with entry 0's descriptor twice in each burst, so the walk
  // restarts while shadow word 0 of the restart targets is written
  for (int b = 0; b < BURSTS; b++) begin
    int position = walk.position;
    descs.delete();
    for (int k = 0; k < TRIG_BURST_MAX; k++) begin
      if (k == 5 + b % 3 || k == 13) position = 0;
      descs.push_back(trig_desc_at(position));
      position = walk.next_position(position);
    end
    trig_burst(sample, 1, descs, last);
    sample += BURST_SPACING;
  end

  while (adc_index < last) begin
    for (int bank = 0; bank < 2 && adc_index < last; bank++) begin
      for (int index = 0; index < 3; index++) begin
        for (int word32 = 0; word32 < 2 * LINE_WORDS64; word32++) begin
          logic [31:0] want = words[bank][index][word32/2][32*(word32%2)+:32];
          read_reg(line_word_addr(bank, index, word32), value);
          reads++;
          if (u_apb.last_wait_states > read_max) read_max = u_apb.last_wait_states;
          if (u_apb.last_wait_states > TRIG_LINE_READ_WAITS) begin
            tb_error($sformatf(
                     "line-table read bank %0d entry %0d word %0d waited %0d cycles",
                     bank,
                     index,
                     word32,
                     u_apb.last_wait_states
                     ));
          end
          if (value !== want) begin
            tb_error($sformatf(
                     "line-table read bank %0d entry %0d word %0d: 0x%08h, expected 0x%08h",
                     bank,
                     index,
                     word32,
                     value,
                     want
                     ));
          end
        end
      end
    end

    // Shadow bank: word 0 of every entry and one word past it, and a refused
    // write of the active bank
    for (int index = 0; index < 3; index++) begin
      for (int word32 = 0; word32 < 4; word32 += 3) begin
        logic [31:0] data = words[shadow][index][word32/2][32*(word32%2)+:32];
        if (word32 == 0) data[17] = data[17] ^ (round[0]);
        else data = data ^ 32'(round + 1);
        write_reg(line_word_addr(shadow, index, word32), data);
        writes++;
        words[shadow][index][word32/2][32*(word32%2)+:32] = data;
        if (u_apb.last_wait_states > write_max) write_max = u_apb.last_wait_states;
        if (u_apb.last_wait_states > TRIG_LINE_WRITE_WAITS) begin
          tb_error($sformatf(
                   "line-table write entry %0d word %0d waited %0d cycles",
                   index,
                   word32,
                   u_apb.last_wait_states
                   ));
        end
      end
      u_apb.apb_write(line_word_addr(active, index, 0), 32'hFFFF_FFFF, 1'b1);
    end
    round++;
  end
  $display(
      "TRIG: %0d line-table reads (longest wait %0d), %0d writes (longest wait %0d), %0d rounds",
      reads, read_max, writes, write_max, round);
  if (round < 2) test_fail("the reads did not span the bursts");

  trig_settle(last);
  trig_check_walk_pos();
  u_scoreboard.replay(log_start);
  check_trigger_record(test_name);
endtask

// ----------------------------------------------------------------------------
// Word 0 written in the shadow bank, then swapped in, during bursts
// ----------------------------------------------------------------------------
// Word 0 of the entry at the walk position, or one or two after it, is
// written in the shadow bank while triggers arrive one to three cycles
// apart, and the line table is swapped at the next line or frame right after.
// The write starts at every cycle offset from a trigger. A write of the same
// word in the active bank is refused and changes nothing. Which trigger
// takes the swap depends on decision timing, so the test looks for the
// trigger at which the swap applied: it must be one that arrived at most a
// decision lag before the swap request and no later than the first trigger
// after it that may take the swap, and with the written word in the new bank
// every descriptor must then follow the walk rules.
typedef struct {
  int          first;
  int          last;
  bit          at_frame;
  int          taken;
  int          target;
  line_entry_t table_after[$];
} trig_swap_t;

line_entry_t trig_initial              [$];
int          trig_initial_position = 0;
trig_swap_t  trig_swaps                [$];
tx_desc_t    trig_sent                 [$];
int          trig_restarts = 0;

// Decisions of every trigger sent under the swaps found so far
function automatic bit trig_decide_all(int swap_count);
  walk_model_c model = new();
  line_entry_t current       [$] = trig_initial;
  int          next_swap = 0;
  trig_restarts = 0;
  model.frame_length = walk.frame_length;
  model.position = trig_initial_position;
  foreach (current[i]) begin
    model.set_entry(i, current[i].valid, current[i].tx_desc, config_error(current[i]));
  end
  foreach (trig_sent[t]) begin
    trigger_record_t record = u_scoreboard.triggers[t];
    if (next_swap < swap_count && trig_swaps[next_swap].taken == t) begin
      if (trig_swaps[next_swap].at_frame && model.position != 0) return 1'b0;
      current = trig_swaps[next_swap].table_after;
      foreach (current[i]) begin
        model.set_entry(i, current[i].valid, current[i].tx_desc, config_error(current[i]));
      end
      next_swap++;
    end
    if (model.position != 0 && trig_sent[t] == model.entry_desc[0] &&
        model.entry_desc[model.position] != model.entry_desc[0]) begin
      trig_restarts++;
    end
    record.result = model.trigger(trig_sent[t]);
    record.entry = current[record.result.index];
    u_scoreboard.triggers[t] = record;
  end
  walk.position = model.position;
  return next_swap == swap_count;
endfunction

// Failures of the scoreboard under the decisions above, without reporting
function automatic int trig_quiet_check();
  u_scoreboard.report = 1'b0;
  u_scoreboard.failures = 0;
  u_scoreboard.first_failure = "";
  u_scoreboard.resolve();
  u_scoreboard.check_lines();
  u_scoreboard.report = 1'b1;
  return u_scoreboard.failures;
endfunction

// Finds the trigger that took the newest swap
task automatic trig_find_swap();
  int    newest = trig_swaps.size() - 1;
  int    found                          [$];
  string text = "";
  u_scoreboard.replay(log_start);
  for (int t = trig_swaps[newest].first; t <= trig_swaps[newest].last; t++) begin
    trig_swaps[newest].taken = t;
    if (trig_decide_all(trig_swaps.size()) && trig_quiet_check() == 0) found.push_back(t);
  end
  foreach (found[k]) text = {text, $sformatf(" %0d", found[k])};
  $display("TRIG: swap %0d (%s) may apply at triggers %0d to %0d, descriptors agree at:%s", newest,
           trig_swaps[newest].at_frame ? "frame" : "line", trig_swaps[newest].first,
           trig_swaps[newest].last, text);
  if (found.size() == 0) begin
    trig_swaps[newest].taken = trig_swaps[newest].first;
    void'(trig_decide_all(trig_swaps.size()));
    void'(trig_quiet_check());
    test_fail($sformatf(
              "swap %0d: no trigger of %0d to %0d explains the descriptors, first at %0d: %s",
              newest,
              trig_swaps[newest].first,
              trig_swaps[newest].last,
              trig_swaps[newest].first,
              u_scoreboard.first_failure
              ));
  end
  trig_swaps[newest].taken = found[0];
  void'(trig_decide_all(trig_swaps.size()));
  void'(trig_quiet_check());

  // A queued trigger after the swap must have been decided on the written
  // entry, or the word was never put to the test
  for (int t = found[0]; t < trig_sent.size(); t++) begin
    if (!u_scoreboard.rejected[t] &&
        u_scoreboard.triggers[t].result.index == line_index_t'(trig_swaps[newest].target)) begin
      return;
    end
  end
  test_fail($sformatf(
            "swap %0d: no queued trigger was decided on the written entry %0d",
            newest,
            trig_swaps[newest].target
            ));
endtask

// Cycle in which a line-table write of word 0 completes, as its ADC sample
longint trig_landed = -1;
logic [APB_ADDR_W-1:0] trig_watch = '1;

always @(posedge clk) begin
  if (psel && penable && pready && pwrite && !pslverr && paddr == trig_watch)
    trig_landed = adc_index;
end

task automatic test_trig_word0_swap();
  localparam int TRAIN = 4;
  localparam int LEAD = 30;
  localparam int EARLIEST = -8;
  int                 spacing = 1;
  int                 frame = 3;
  line_entry_t        bank_lines    [2]   [$];
  longint             sample;
  longint             last;
  longint             request;
  int                 active;
  int                 shadow;
  int                 iteration = 0;
  int                 waits_max = 0;
  int                 landings      [int];
  logic        [31:0] value;
  void'($value$plusargs("SPACING=%d", spacing));
  void'($value$plusargs("FRAME=%d", frame));
  for (int i = 0; i < frame; i++) begin
    bank_lines[0].push_back(trig_entry(tx_desc_t'(50 + i), 1, 16 + 8 * i));
    bank_lines[1].push_back(trig_entry(tx_desc_t'(50 + i), 2, 16 + 8 * i));
  end
  bring_up_two_banks(bank_lines[0], bank_lines[1], frame);
  active = shadow_bank;
  shadow = 1 - shadow_bank;
  trig_initial = bank_lines[0];
  trig_initial_position = 0;
  trig_swaps.delete();
  trig_sent.delete();

  for (int ahead = 0; ahead < frame; ahead++) begin
    for (int at_frame = 0; at_frame < 2; at_frame++) begin
      for (int offset = EARLIEST; offset <= TRAIN * spacing + 2; offset++) begin
        trig_swap_t         swap;
        line_entry_t        changed;
        line_words_t        encoded;
        int                 target;
        int                 cursor;
        int                 shadow_index = (shadow == shadow_bank) ? 0 : 1;
        int                 previous = (trig_swaps.size() > 0) ? trig_swaps[$].taken : -1;
        int                 after = -1;
        longint             lead;
        longint             first;
        logic        [31:0] in_use;

        // The shadow bank is free once the last line that used it is gone
        do begin
          read_reg(REG_BANKS, in_use);
        end while (in_use[8+4*shadow+TABLE_LINE]);

        // A lead line takes the front, so that no setup reads the table while
        // the train waits in the firing queue. The transmitter keeps its own
        // frame, so a written entry gives a token.
        lead   = next_firing_sample(40);
        cursor = walk.position;
        target = trig_next(walk.position, 1 + ahead);
        first  = lead + LEAD;
        for (int k = 0; k <= TRAIN; k++) begin
          longint at = (k == 0) ? lead : first + longint'(k - 1) * spacing;
          fire(at, tx_desc_t'(50 + cursor));
          trig_sent.push_back(tx_desc_t'(50 + cursor));
          cursor = (cursor + 1) % frame;
        end
        last = first + longint'(TRAIN - 1) * spacing;

        // Refused write of the active bank, the shadow write, then the swap
        changed = bank_lines[shadow_index][target];
        if (iteration % 2 == 0) changed.valid = !changed.valid;
        else
          changed.tx_desc = (changed.tx_desc >= 90) ? changed.tx_desc - 40 : changed.tx_desc + 40;
        encoded = encode_line_entry(changed);
        wait_sample(first + longint'(offset) - 2);
        u_apb.apb_write(line_word_addr(active, target, 0), encoded[0][31:0], 1'b1);
        trig_watch  = line_word_addr(shadow, target, 0);
        trig_landed = -1;
        write_reg(line_word_addr(shadow, target, 0), encoded[0][31:0]);
        if (u_apb.last_wait_states > waits_max) waits_max = u_apb.last_wait_states;
        if (u_apb.last_wait_states > TRIG_LINE_WRITE_WAITS) begin
          tb_error($sformatf("word 0 write waited %0d cycles", u_apb.last_wait_states));
        end
        bank_lines[shadow_index][target] = changed;
        write_reg(REG_SWAP,
                  32'(1) << ((at_frame ? SWAP_AT_FRAME_LSB : SWAP_AT_LINE_LSB) + TABLE_LINE));
        request = adc_index;
        if (trig_landed < 0) test_fail("the shadow write was not seen on the bus");
        if (landings.exists(int'(trig_landed - first))) landings[int'(trig_landed-first)]++;
        else landings[int'(trig_landed-first)] = 1;

        // Relaxed triggers until the swap has applied, a restart, then a
        // frame more, so that a queued trigger is decided on the written entry
        wait_sample(last + 1);
        sample = last + TRIG_STEP;
        forever begin
          read_reg(REG_SWAP, value);
          if (value[SWAP_AT_LINE_LSB+TABLE_LINE] == 1'b0) break;
          fire(sample, tx_desc_t'(50 + cursor));
          trig_sent.push_back(tx_desc_t'(50 + cursor));
          cursor = (cursor + 1) % frame;
          last   = sample;
          sample += TRIG_STEP;
          wait_sample(last + 8);
        end

        // The transmitter restarts its frame away from entry 0, so the
        // restart targets come from the new bank
        do begin
          fire(sample, tx_desc_t'(50 + cursor));
          trig_sent.push_back(tx_desc_t'(50 + cursor));
          cursor = (cursor + 1) % frame;
          sample += TRIG_STEP;
        end while (walk.position == 0 && frame > 1);
        for (int k = 0; k <= frame; k++) begin
          fire(sample + k, tx_desc_t'(50 + k % frame));
          trig_sent.push_back(tx_desc_t'(50 + k % frame));
        end
        cursor = 1 % frame;
        sample += frame + TRIG_STEP;

        for (int k = 0; k < frame; k++) begin
          fire(sample, tx_desc_t'(50 + cursor));
          trig_sent.push_back(tx_desc_t'(50 + cursor));
          cursor = (cursor + 1) % frame;
          last   = sample;
          sample += TRIG_STEP;
        end
        trig_settle(last);

        // Candidates arrived within the decision lag before the request,
        // and no later than the first trigger after it that may take it
        swap.first = -1;
        foreach (trig_sent[t]) begin
          longint arrived = u_scoreboard.triggers[t].sample;
          if (t <= previous) continue;
          if (swap.first < 0 && arrived >= request - TRIG_DECISION_LAG) swap.first = t;
          if (after < 0 && arrived > request) after = t;
        end
        if (swap.first < 0)
          test_fail($sformatf("swap %0d: no trigger after the request", iteration));
        swap.last = (after < 0) ? trig_sent.size() - 1 : after + (at_frame ? frame - 1 : 0);
        if (swap.last > trig_sent.size() - 1) swap.last = trig_sent.size() - 1;
        swap.at_frame = at_frame;
        swap.taken = -1;
        swap.target = target;
        swap.table_after = bank_lines[shadow_index];
        trig_swaps.push_back(swap);
        trig_find_swap();
        use_entries(bank_lines[shadow_index]);
        $display(
            "TRIG: swap %0d entry %0d, write at %0d, request at %0d, taken by trigger %0d",
            iteration, target, trig_landed - first, request - first, trig_swaps[$].taken);

        read_reg(REG_BANKS, value);
        if (value[TABLE_LINE] != shadow[0]) begin
          test_fail($sformatf("BANKS 0x%08h after swap %0d", value, iteration));
        end
        begin
          int swapped = active;
          active = shadow;
          shadow = swapped;
        end
        iteration++;
      end
    end
  end

  // The refused writes left the entries alone
  for (int bank = 0; bank < 2; bank++) begin
    int bank_index = (bank == shadow_bank) ? 0 : 1;
    for (int i = 0; i < frame; i++) begin
      line_words_t want = encode_line_entry(bank_lines[bank_index][i]);
      read_reg(line_word_addr(bank, i, 0), value);
      if (value != want[0][31:0]) begin
        test_fail(
            $sformatf(
            "bank %0d entry %0d word 0 reads 0x%08h, expected 0x%08h", bank, i, value, want[0][31:0]
            ));
      end
    end
  end

  // Writes landed before, among and after the decisions of the queued
  // triggers. A write is not granted while the sequencer asks to read, so
  // at one trigger per cycle it lands only after the sequencer has paused.
  begin
    int ahead_of = 0;
    int among = 0;
    int later = 0;
    foreach (landings[offset]) begin
      $display("TRIG: %0d writes landed %0d cycles after the first queued trigger",
               landings[offset], offset);
      if (offset <= 0) ahead_of++;
      else if (offset <= (TRAIN - 1) * spacing + 1) among++;
      else later++;
    end
    $display("TRIG: landing offsets before %0d, among %0d, after %0d the decisions", ahead_of,
             among, later);
    if (ahead_of == 0 || among == 0 || later == 0) test_fail("no write landed among the decisions");
  end
  $display("TRIG: %0d swaps at spacing %0d, longest word 0 write wait %0d cycles", iteration,
           spacing, waits_max);
  $display("TRIG: %0d triggers restarted the walk", trig_restarts);
  trig_check_walk_pos();
  check_trigger_record(test_name);
endtask

// ----------------------------------------------------------------------------
// Walk writes while triggers wait in the intake
// ----------------------------------------------------------------------------
// A storm of one trigger per cycle runs while word 0 of the walk entry is
// written in the inactive bank. Each such write stops decisions for at least
// three cycles and a storm never lets the intake catch up, so triggers wait
// when ENABLE is cleared, with the last storm trigger in the PREADY cycle of
// that write. WALK_POS or FRAME_LEN is then written in every second cycle.
// The first attempts must be refused, one must be taken within the 128-cycle
// drain of the intake, and none after it refused. Entry 1 expects entry 0's
// descriptor, so a storm trigger decided on the written walk would show as a
// CONFIG token. The enable after the write starts from the written walk.
localparam tx_desc_t TRIG_DRAIN_DESC = 8'd90;
localparam int TRIG_DRAIN_LEAD = 60;        // storm cycles before the first word 0 write
localparam int TRIG_DRAIN_WRITES = 4;       // word 0 writes during the storm
localparam int TRIG_DRAIN_LIMIT = 128;      // cycles from the disable to an empty intake
localparam int TRIG_DRAIN_TRIES = 80;
localparam int TRIG_DRAIN_LENGTH = 64;

bit  trig_storm_on = 1'b0;
bit  trig_storm_stopped = 1'b0;
longint trig_storm_last = 0;

// One trigger two samples ahead in every cycle, up to the PREADY cycle of the
// write that clears ENABLE, whose setup phase ends the storm
task automatic trig_storm_feed();
  forever begin
    @(negedge clk);
    if (!trig_storm_on) continue;
    if (psel && !penable && pwrite && paddr == REG_CTRL) begin
      trig_storm_on = 1'b0;
      trig_storm_stopped = 1'b1;
      continue;
    end
    trig_storm_last = adc_index + 2;
    fire(trig_storm_last, TRIG_DRAIN_DESC);
  end
endtask

task automatic trig_drain_round(string what, logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  logic        [31:0] value;
  bit                 error;
  bit                 refused      [TRIG_DRAIN_TRIES];
  int                 first_taken = -1;
  line_words_t        words = encode_line_entry(entries[0]);

  // Storm, word 0 writes, then the disable and the attempts back to back
  trig_clear_counts();
  set_enable(1'b1);
  trig_storm_stopped = 1'b0;
  trig_storm_on = 1'b1;
  repeat (TRIG_DRAIN_LEAD) @(posedge clk);
  for (int k = 0; k < TRIG_DRAIN_WRITES; k++) begin
    write_reg(line_word_addr(1 - shadow_bank, 0, 0), words[0][31:0]);
  end
  u_apb.apb_post(1'b1, REG_CTRL, '0);
  for (int k = 0; k < TRIG_DRAIN_TRIES; k++) u_apb.apb_post(1'b1, addr, data);
  u_apb.apb_collect(value, error);
  if (error) test_fail("CTRL write refused");
  if (!trig_storm_stopped) test_fail("the storm did not reach the disabling write");
  for (int k = 0; k < TRIG_DRAIN_TRIES; k++) begin
    u_apb.apb_collect(value, error);
    refused[k] = error;
    if (!error && first_taken < 0) begin
      first_taken = k;
      $display("TRIG: %s taken %0d cycles after the disable, %0d attempts refused", what,
               2 * (k + 1), k);
    end
  end

  // Refused while triggers wait, taken once the intake has drained
  if (first_taken < 0) test_fail($sformatf("%s refused %0d times", what, TRIG_DRAIN_TRIES));
  if (first_taken == 0) begin
    tb_error($sformatf("%s taken at the first attempt, with storm triggers waiting", what));
  end
  if (2 * (first_taken + 1) > TRIG_DRAIN_LIMIT + 2) begin
    tb_error($sformatf("%s still refused %0d cycles after the disable", what,
                       2 * first_taken));
  end
  for (int k = first_taken + 1; k < TRIG_DRAIN_TRIES; k++) begin
    if (refused[k]) tb_error($sformatf("%s refused again after it was taken", what));
  end

  // Every storm trigger decided on the walk before the write
  trig_settle(trig_storm_last);
  u_scoreboard.replay(log_start);
  check_trigger_record({test_name, " storm, ", what});
endtask

// Relaxed triggers from the written walk. The one numbered token_at meets
// entry 1 and is a CONFIG token.
task automatic trig_drain_after(string what, int position, int frame_length, int token_at);
  logic [31:0] value;
  longint sample;
  longint last;
  trig_clear_counts();
  walk.position = position;
  walk.frame_length = frame_length;
  trig_check_walk_pos();
  read_reg(REG_FRAME_LENGTH, value);
  if (value != frame_length) test_fail($sformatf("FRAME_LEN reads %0d, expected %0d", value,
                                                 frame_length));
  set_enable(1'b1);
  sample = next_firing_sample();
  for (int k = 0; k < 3; k++) begin
    fire(sample, TRIG_DRAIN_DESC);
    last = sample;
    sample += TRIG_STEP;
  end
  trig_settle(last);
  set_enable(1'b0);
  trig_check_walk_pos();
  u_scoreboard.replay(log_start);
  check_trigger_record({test_name, " after ", what});
  if (u_scoreboard.lines.size() <= token_at ||
      u_scoreboard.lines[token_at].desc.cause != DROP_CONFIG ||
      u_scoreboard.lines[token_at].desc.index != 1) begin
    test_fail($sformatf("%s: trigger %0d after the write was not decided on entry 1", what,
                        token_at));
  end
endtask

task automatic test_trig_walk_drain();
  line_entry_t lines[$];
  lines.push_back(trig_entry(TRIG_DRAIN_DESC, 1, TRIG_DRAIN_LENGTH));
  lines.push_back(trig_entry(TRIG_DRAIN_DESC, 1, TRIG_DRAIN_LENGTH));
  apply_reset();
  restart_log();
  program_static();
  program_tables(lines, 1);
  fork
    trig_storm_feed();
  join_none

  trig_drain_round("WALK_POS", REG_WALK_POS, 32'd1);
  trig_drain_after("WALK_POS", 1, 1, 0);
  trig_drain_round("FRAME_LEN", REG_FRAME_LENGTH, 32'd2);
  trig_drain_after("FRAME_LEN", 0, 2, 1);
endtask
