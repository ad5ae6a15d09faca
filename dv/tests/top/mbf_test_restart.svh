// ============================================================================
// mbf_test_restart.svh : descriptor numbering when the block is re-enabled
// ============================================================================

localparam int RESTART_LENGTH = 192;
localparam int RESTART_START = 740;
localparam real RESTART_DEPTH = 10.0e-3;
localparam int RESTART_SPACING = 240;
localparam int RESTART_INTERVAL = RESTART_LENGTH + 16;
localparam int RESTART_STRIDE = 32'h800;
// The monitor's edges and the edge of the enabling write are known to one
// edge, so every bound on the ports is widened by one edge
localparam int RESTART_MARGIN = 1;
localparam tx_desc_t RESTART_DESC = 8'd2;
localparam tx_desc_t RESTART_FOREIGN = 8'd77;

// Ring settings written while the block is disabled. A restart takes those
// of the registers, and a run that continues keeps those of the run before.
localparam int RESTART_LAYOUTS = 2;
localparam logic [AXI_ADDR_W-1:0] RESTART_RING_BASE[RESTART_LAYOUTS] = '{
    32'h1000_0000,
    32'h1800_0000
};
localparam logic [AXI_ADDR_W-1:0] RESTART_DESC_BASE[RESTART_LAYOUTS] = '{
    32'h0800_0000,
    32'h0C00_0000
};
localparam int RESTART_SLOT_COUNT[RESTART_LAYOUTS] = '{6, 5};

// Points of the drain of the run before at which ENABLE rises again
typedef enum int {
  RISE_EARLY,
  RISE_BEFORE_LAST,
  RISE_BURSTS,
  RISE_FINAL_OWED,
  RISE_JUST_DONE,
  RISE_IDLE
} rise_point_e;

// ----------------------------------------------------------------------------
// Bus monitor
// ----------------------------------------------------------------------------
// Edge at which each AW was first presented and each write response taken,
// in burst order. All bursts use one ID, so the n-th response is burst n's.
bit     restart_monitor = 1'b0;
longint restart_edge = 0;
longint restart_aw_since = -1;
longint restart_aw_first[$];
longint restart_response[$];

always @(posedge clk) begin
  restart_edge++;
  if (restart_monitor) begin
    if (awvalid && restart_aw_since < 0) restart_aw_since = restart_edge;
    if (awvalid && awready) begin
      restart_aw_first.push_back(restart_aw_since);
      restart_aw_since = -1;
    end
    if (bvalid && bready) restart_response.push_back(restart_edge);
  end
end

// ----------------------------------------------------------------------------
// Triggers and items
// ----------------------------------------------------------------------------
typedef struct {
  longint sample;
  bit     line;
  int     run;
  int     layout;
} restart_trigger_t;

typedef struct {
  int     trigger;
  bit     opened;
  bit     closed;
  longint seq;
  int     first_burst;
  int     final_burst;
  int     layout;
  descriptor_t final_desc;
  logic [31:0] words[$];
} restart_item_t;

restart_trigger_t restart_triggers[$];
string            restart_faults[$];
int unsigned      restart_draw_state = 1;
int               restart_burst_base = 0;
longint           restart_origin = 0;
bit               restart_origin_known = 1'b0;
int               restart_layout = 0;
int               restart_epoch_layout[$];
int               restart_finals_scanned = 0;
int               restart_finals_seen = 0;

// Draws of the test's own timing, from +DRAW alone, so that a draw gives the
// same timing whatever the simulator's seed
function automatic int restart_draw(int low, int high);
  restart_draw_state = restart_draw_state * 32'd1664525 + 32'd1013904223;
  return low + int'((restart_draw_state >> 8) % (high - low + 1));
endfunction

// Layout whose descriptor ring (kind 0) or frame ring (kind 1) holds addr
function automatic int restart_layout_of(longint addr, bit kind, output int unsigned slot,
                                         output int unsigned offset);
  for (int l = 0; l < RESTART_LAYOUTS; l++) begin
    longint base = longint'(kind ? RESTART_RING_BASE[l] : RESTART_DESC_BASE[l]);
    longint size = kind ? RESTART_STRIDE : DESC_BYTES;
    if (addr >= base && addr < base + longint'(RESTART_SLOT_COUNT[l]) * size) begin
      slot = int'((addr - base) / size);
      offset = int'((addr - base) % size);
      return l;
    end
  end
  return -1;
endfunction

function automatic int restart_count_finals();
  for (; restart_finals_scanned < u_axi.image.writes.size(); restart_finals_scanned++) begin
    axi_write_t  write = u_axi.image.writes[restart_finals_scanned];
    int unsigned slot;
    int unsigned offset;
    if (restart_layout_of(longint'(write.addr), 1'b0, slot, offset) >= 0 &&
        decode_descriptor(write.data).state != DESC_IN_PROGRESS)
      restart_finals_seen++;
  end
  return restart_finals_seen;
endfunction

task automatic restart_set_layout(int layout);
  restart_layout = layout;
  write_reg(REG_RING_BASE, RESTART_RING_BASE[layout]);
  write_reg(REG_SLOT_STRIDE, RESTART_STRIDE);
  write_reg(REG_SLOT_COUNT, RESTART_SLOT_COUNT[layout]);
  write_reg(REG_DESC_BASE, RESTART_DESC_BASE[layout]);
endtask

task automatic restart_fire(longint sample, bit line, int run);
  restart_trigger_t trigger;
  trigger.sample = sample;
  trigger.line = line;
  trigger.run = run;
  trigger.layout = restart_layout;
  restart_triggers.push_back(trigger);
  if (line) begin
    fire(sample, RESTART_DESC);
    echo_point(sample, 0.0, RESTART_DEPTH);
  end else begin
    fire(sample, RESTART_FOREIGN);
  end
endtask

// Last trigger of the run, as an index into restart_triggers
function automatic int restart_last_of_run(int run);
  int last = -1;
  foreach (restart_triggers[i]) if (restart_triggers[i].run == run) last = i;
  return last;
endfunction

function automatic int restart_first_of_run(int run);
  foreach (restart_triggers[i]) if (restart_triggers[i].run == run) return i;
  return -1;
endfunction

function automatic int restart_trigger_of(longint timestamp);
  foreach (restart_triggers[i]) begin
    if (restart_triggers[i].sample - restart_origin == timestamp) return i;
  end
  return -1;
endfunction

// Replays the write log into one item per trigger. Every write must land in
// the entry or slot of its own sequence number.
task automatic restart_replay(ref restart_item_t items[$]);
  int open_item[int unsigned];
  items.delete();
  foreach (restart_triggers[i]) begin
    restart_item_t item;
    item.trigger = i;
    item.opened = 1'b0;
    item.closed = 1'b0;
    item.seq = -1;
    item.first_burst = -1;
    item.final_burst = -1;
    item.layout = -1;
    items.push_back(item);
  end

  foreach (u_axi.image.writes[w]) begin
    axi_write_t  write = u_axi.image.writes[w];
    int unsigned slot;
    int unsigned offset;
    int          desc_layout = restart_layout_of(longint'(write.addr), 1'b0, slot, offset);
    int          ring_layout;
    if (write.error) test_fail($sformatf("error response on burst #%0d", write.burst));
    if (desc_layout >= 0) begin
      descriptor_t desc = decode_descriptor(write.data);
      int          n;
      if (!restart_origin_known) begin
        restart_origin = restart_triggers[0].sample - longint'(desc.timestamp);
        restart_origin_known = 1'b1;
      end
      n = restart_trigger_of(longint'(desc.timestamp));
      if (n < 0) test_fail($sformatf("descriptor of no trigger: %s", descriptor_text(desc)));
      if (slot != desc.seq % RESTART_SLOT_COUNT[desc_layout]) begin
        test_fail($sformatf("descriptor %0d written to entry %0d of layout %0d", desc.seq, slot,
                            desc_layout));
      end
      if (items[n].seq >= 0 && items[n].seq != longint'(desc.seq)) begin
        test_fail($sformatf("trigger %0d written as descriptors %0d and %0d", n, items[n].seq,
                            desc.seq));
      end
      if (items[n].layout >= 0 && items[n].layout != desc_layout) begin
        test_fail($sformatf("trigger %0d written to two layouts", n));
      end
      if (items[n].closed) test_fail($sformatf("trigger %0d has two final descriptors", n));
      items[n].seq = longint'(desc.seq);
      items[n].layout = desc_layout;
      if (items[n].first_burst < 0) items[n].first_burst = int'(write.burst);
      if (desc.state == DESC_IN_PROGRESS) begin
        if (!restart_triggers[n].line) test_fail($sformatf("token %0d opened a slot", n));
        items[n].opened = 1'b1;
        open_item[desc_layout*RESTART_SLOT_COUNT[0]+slot] = n;
      end else begin
        int unsigned key = desc_layout * RESTART_SLOT_COUNT[0] + slot;
        items[n].closed = 1'b1;
        items[n].final_burst = int'(write.burst);
        items[n].final_desc = desc;
        if (open_item.exists(key) && open_item[key] == n) open_item.delete(key);
      end
      continue;
    end

    ring_layout = restart_layout_of(longint'(write.addr), 1'b1, slot, offset);
    if (ring_layout >= 0) begin
      int unsigned key = ring_layout * RESTART_SLOT_COUNT[0] + slot;
      int unsigned word = offset / 4;
      int          n;
      if (!open_item.exists(key)) begin
        test_fail($sformatf("data beat in closed slot %0d of layout %0d", slot, ring_layout));
      end
      n = open_item[key];
      for (int lane = 0; lane < 4; lane++) begin
        while (items[n].words.size() <= word + lane) items[n].words.push_back('0);
        items[n].words[word+lane] = write.data[32*lane+:32];
      end
    end else begin
      test_fail($sformatf("write at 0x%08h outside the rings", write.addr));
    end
  end
endtask

// Edges of an item's first AW and of the response to its final descriptor
function automatic longint restart_item_start(restart_item_t item);
  return restart_aw_first[item.first_burst-restart_burst_base];
endfunction

function automatic longint restart_item_end(restart_item_t item);
  return restart_response[item.final_burst-restart_burst_base];
endfunction

// ----------------------------------------------------------------------------
// Checks of one rise of ENABLE
// ----------------------------------------------------------------------------
// The restart is decided when the first item after the rise reaches the DMA,
// which the ports show only within bounds: after the rise, and before the
// item's first AW. The outcome is required where the bounds decide it and
// either outcome is taken otherwise, but it must agree with the event bit.
task automatic restart_check_rise(string name, restart_item_t items[$], int first_old,
                                  int first_new, longint rise_edge, longint seq_before,
                                  ref int restarts, ref int skips, ref int open_cases);
  logic [31:0] events;
  int          first_next = items.size();
  int          restart_at = -1;
  bit          must_restart = 1'b1;
  bit          must_skip = 1'b0;
  longint      new_start = restart_item_start(items[first_new]);
  longint      expect_seq = seq_before;
  foreach (restart_triggers[n]) begin
    if (n > first_new && restart_triggers[n].run != restart_triggers[first_new].run) begin
      first_next = n;
      break;
    end
  end

  // Numbers consecutive from the run before, but for one return to 0 at an
  // item that can have reached the DMA after the rise
  for (int n = first_old; n < first_next; n++) begin
    if (items[n].seq == expect_seq) begin
      expect_seq++;
      continue;
    end
    if (items[n].seq == 0 && restart_at < 0 &&
        (n >= first_new || restart_item_start(items[n]) >= rise_edge - 3 * RESTART_MARGIN)) begin
      restart_at = n;
      expect_seq = 1;
      continue;
    end
    restart_faults.push_back($sformatf("%s: trigger %0d has descriptor %0d, expected %0d", name,
                                       n, items[n].seq, expect_seq));
    expect_seq = items[n].seq + 1;
  end
  if (restart_at > first_new) begin
    restart_faults.push_back($sformatf("%s: numbering restarted at trigger %0d, after the first of the new run",
                        name, restart_at));
  end

  // What the bounds decide
  for (int n = first_old; n < first_new; n++) begin
    if (restart_item_end(items[n]) >= rise_edge - RESTART_MARGIN) must_restart = 1'b0;
    if (restart_item_start(items[n]) < rise_edge - RESTART_MARGIN &&
        restart_item_end(items[n]) > new_start + RESTART_MARGIN)
      must_skip = 1'b1;
  end
  if (must_restart && restart_at < 0) restart_faults.push_back($sformatf("%s: nothing owed, no restart", name));
  if (must_skip && restart_at >= 0) begin
    restart_faults.push_back($sformatf("%s: restart at trigger %0d while a descriptor was owed", name,
                        restart_at));
  end
  if (restart_at >= 0) begin
    for (int n = first_old; n < restart_at; n++) begin
      if (restart_item_end(items[n]) > restart_item_start(items[restart_at]) + RESTART_MARGIN) begin
        restart_faults.push_back($sformatf("%s: restart at trigger %0d while trigger %0d was owed", name,
                            restart_at, n));
      end
    end
  end

  // Event bit and interrupt
  read_reg(REG_EVENTS, events);
  if (events[EVENT_RESTART_SKIPPED] != (restart_at < 0)) begin
    restart_faults.push_back($sformatf("%s: RESTART_SKIPPED %0b with numbering %s", name,
                        events[EVENT_RESTART_SKIPPED], (restart_at < 0) ? "continued" : "restarted"));
  end
  @(negedge clk);
  if (irq !== events[EVENT_RESTART_SKIPPED]) restart_faults.push_back($sformatf("%s: interrupt %b", name, irq));
  write_reg(REG_EVENTS, 32'(1) << EVENT_RESTART_SKIPPED);

  // A restart takes the registers' settings of the new run
  if (restart_at >= 0) restart_epoch_layout.push_back(restart_triggers[first_new].layout);

  if (restart_at >= 0) restarts++;
  else skips++;
  if (!must_restart && !must_skip) open_cases++;
  $display("%s: %s, new run from trigger %0d with a %s%s, outcome %s by the port bounds", name,
           (restart_at >= 0) ? $sformatf("restart at trigger %0d", restart_at) : "no restart",
           first_new,
           restart_triggers[first_new].line ? "line" : "token",
           (restart_triggers[first_new].layout != restart_triggers[first_old].layout) ?
           " and the ring moved" : "",
           must_restart ? "required" : must_skip ? "ruled out" : "open");
endtask

// Every write after the first write of a new numbering belongs to it, and
// no entry ever goes back to an older descriptor
task automatic restart_check_order(restart_item_t items[$]);
  int     epoch_of_trigger[int];
  int     epoch = 0;
  int     newest_epoch = 0;
  longint entry_seq[int unsigned];
  int     entry_epoch[int unsigned];
  longint expect_seq = 0;
  foreach (items[n]) begin
    int layout;
    if (n > 0 && items[n].seq == 0 && expect_seq != 0) epoch++;
    epoch_of_trigger[n] = epoch;
    expect_seq = items[n].seq + 1;
    layout = (epoch == 0) ? 0 : restart_epoch_layout[epoch-1];
    if (items[n].layout != layout) begin
      test_fail($sformatf("trigger %0d written with the ring settings of layout %0d, not %0d", n,
                          items[n].layout, layout));
    end
  end
  foreach (u_axi.image.writes[w]) begin
    int unsigned slot;
    int unsigned offset;
    int          layout = restart_layout_of(longint'(u_axi.image.writes[w].addr), 1'b0, slot,
                                            offset);
    if (layout >= 0) begin
      descriptor_t desc = decode_descriptor(u_axi.image.writes[w].data);
      int unsigned key = layout * RESTART_SLOT_COUNT[0] + slot;
      int          n = restart_trigger_of(longint'(desc.timestamp));
      int          item_epoch = epoch_of_trigger[n];
      if (item_epoch < newest_epoch) begin
        test_fail($sformatf("descriptor %0d of an earlier run written after the next run began",
                            desc.seq));
      end
      if (entry_epoch.exists(key) && (item_epoch < entry_epoch[key] ||
          (item_epoch == entry_epoch[key] && longint'(desc.seq) < entry_seq[key]))) begin
        test_fail($sformatf("entry %0d of layout %0d went back from descriptor %0d to %0d", slot,
                            layout, entry_seq[key], desc.seq));
      end
      entry_epoch[key] = item_epoch;
      entry_seq[key] = longint'(desc.seq);
      if (item_epoch > newest_epoch) newest_epoch = item_epoch;
    end
  end
endtask

// Every line whole, equal word for word to the first, with its echo
task automatic restart_check_lines(restart_item_t items[$]);
  int samples = RESTART_LENGTH;
  int words = samples * 2;
  int reference = -1;
  int peak = 0;
  int peak_sample = -1;
  foreach (items[n]) begin
    descriptor_t desc = items[n].final_desc;
    if (!items[n].closed) test_fail($sformatf("trigger %0d has no final descriptor", n));
    if (!restart_triggers[n].line) begin
      if (desc.state != DESC_DROPPED || desc.cause != DROP_SEQUENCE || items[n].opened)
        test_fail($sformatf("token %0d: %s", n, descriptor_text(desc)));
      continue;
    end
    if (desc.state != DESC_COMPLETE || desc.sample_count != samples || desc.beams != 2 ||
        !items[n].opened)
      test_fail($sformatf("line %0d: %s", n, descriptor_text(desc)));
    if (items[n].words.size() < words) test_fail($sformatf("line %0d short of data", n));
    if (reference < 0) begin
      reference = n;
      continue;
    end
    for (int w = 0; w < words; w++) begin
      if (items[n].words[w] !== items[reference].words[w]) begin
        test_fail($sformatf("line %0d word %0d 0x%08h, line %0d has 0x%08h", n, w,
                            items[n].words[w], reference, items[reference].words[w]));
      end
    end
  end

  for (int s = 0; s < samples; s++) begin
    logic signed [15:0] i_value = items[reference].words[2*s][15:0];
    logic signed [15:0] q_value = items[reference].words[2*s][31:16];
    int magnitude = ((i_value < 0) ? -int'(i_value) : int'(i_value)) +
        ((q_value < 0) ? -int'(q_value) : int'(q_value));
    if (magnitude > peak) begin
      peak = magnitude;
      peak_sample = s;
    end
  end
  if (peak == 0) test_fail("lines are all zero");
  if (real'(peak_sample) < depth_to_output(RESTART_DEPTH, RESTART_START, 1) - 40.0 ||
      real'(peak_sample) > depth_to_output(RESTART_DEPTH, RESTART_START, 1) + 40.0)
    test_fail($sformatf("echo peak at sample %0d", peak_sample));
endtask

// Counters and events against the triggers. No trigger is early, and the
// event bit of the rule is cleared after each rise.
task automatic restart_check_counters();
  logic [31:0] value;
  logic [31:0] want_events = 32'(1) << EVENT_LINE_DONE;
  int          line_count = 0;
  int          token_count = 0;
  foreach (restart_triggers[n]) begin
    if (restart_triggers[n].line) line_count++;
    else token_count++;
  end
  if (token_count > 0) want_events[event_bit(DROP_SEQUENCE)] = 1'b1;
  read_reg(REG_LINE_COUNT, value);
  if (value != line_count) test_fail($sformatf("LINE_COUNT %0d, expected %0d", value, line_count));
  read_reg(REG_DROP_COUNT, value);
  if (value != token_count) begin
    test_fail($sformatf("DROP_COUNT %0d, expected %0d", value, token_count));
  end
  read_reg(REG_EVENTS, value);
  value[EVENT_SWAP_DONE] = 1'b0;
  if (value != want_events) test_fail($sformatf("EVENTS 0x%08h, expected 0x%08h", value, want_events));
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

// Waits for a point of the drain of the last run
task automatic restart_wait_point(rise_point_e point, int last);
  int     scanned = 0;
  int     waited = 0;
  int     target = (point == RISE_BEFORE_LAST) ? last - 1 : last;
  longint want = restart_triggers[target].sample - restart_origin;
  bit     found = 1'b0;
  if (point == RISE_EARLY) return;
  if (point == RISE_JUST_DONE || point == RISE_IDLE) begin
    while (restart_count_finals() < restart_triggers.size() || !u_axi.quiescent()) @(posedge clk);
    if (point == RISE_IDLE) repeat (100) @(posedge clk);
    return;
  end
  while (!found) begin
    @(posedge clk);
    if (++waited > 40000) test_fail($sformatf("drain point %s never came", point.name()));
    for (; scanned < u_axi.image.writes.size(); scanned++) begin
      axi_write_t  write = u_axi.image.writes[scanned];
      int unsigned slot;
      int unsigned offset;
      if (restart_layout_of(longint'(write.addr), 1'b0, slot, offset) >= 0) begin
        descriptor_t desc = decode_descriptor(write.data);
        if (longint'(desc.timestamp) != want || !restart_origin_known) continue;
        if (point != RISE_FINAL_OWED && desc.state == DESC_IN_PROGRESS) found = 1'b1;
        if (point == RISE_FINAL_OWED && desc.state != DESC_IN_PROGRESS) found = 1'b1;
      end
    end
  end
endtask

task automatic test_enable_owed();
  line_entry_t   lines[$];
  restart_item_t items[$];
  int            draw = 1;
  int            rounds = 3;
  longint        seq = 0;
  int            restarts = 0;
  int            skips = 0;
  int            open_cases = 0;
  int            run = 0;
  longint        sample;
  void'($value$plusargs("DRAW=%d", draw));
  void'($value$plusargs("ROUNDS=%d", rounds));
  restart_draw_state = draw;
  repeat (4) void'(restart_draw(0, 1));

  ring_base   = RESTART_RING_BASE[0];
  slot_stride = RESTART_STRIDE;
  slot_count  = RESTART_SLOT_COUNT[0];
  desc_base   = RESTART_DESC_BASE[0];
  restart_layout = 0;
  lines.push_back(focused_entry(RESTART_DESC, 2, RESTART_LENGTH, 1, RESTART_START, BEAM_SPACING));
  bring_up(lines, 1);
  write_reg(REG_IRQ_ENABLE, 32'(1) << EVENT_RESTART_SKIPPED);
  u_axi.response_latency = 32;
  u_axi.ready_low_percent = 30;
  restart_burst_base = u_axi.burst_count;
  restart_monitor = 1'b1;

  // One line written in full first, so that numbering is under way and a
  // restart shows in the numbers at every rise
  restart_fire(next_firing_sample(), 1'b1, run);
  while (restart_count_finals() == 0 || !u_axi.quiescent()) @(posedge clk);
  restart_replay(items);

  for (int round = 0; round < rounds; round++) begin
    for (int p = RISE_EARLY; p <= RISE_IDLE; p++) begin
      rise_point_e point = rise_point_e'(p);
      string       name = $sformatf("round %0d, %s", round, point.name());
      int          first_old;
      int          last;
      int          first_new;
      longint      rise_edge;
      int          gap;
      bit          token_first;

      // Three lines whose drain the rise meets
      sample = next_firing_sample();
      if (restart_triggers.size() > 0) begin
        longint earliest = restart_triggers[$].sample + RESTART_SPACING;
        if (sample < earliest) sample = earliest;
      end
      for (int n = 0; n < 3; n++) begin
        restart_fire(sample, 1'b1, run);
        sample += RESTART_SPACING;
      end
      first_old = restart_first_of_run(run);
      last = restart_last_of_run(run);

      // Off right after the run's last trigger, the ring moved on half the rises,
      // then on at the drain point
      while (!u_tx.done()) @(posedge clk);
      set_enable(1'b0);
      if (restart_draw(0, 1)) restart_set_layout(1 - restart_layout);
      restart_wait_point(point, last);
      set_enable(1'b1);
      rise_edge = restart_edge;
      run++;

      // The new run, a token first on half the rises. Its first trigger
      // follows the last line by the firing interval, a little more, or much
      // more, so that its item reaches the DMA at different points of the
      // drain. Closer triggers would lay one line's echo over the next.
      case (restart_draw(0, 3))
        0, 1: gap = RESTART_INTERVAL;
        2: gap = RESTART_INTERVAL + restart_draw(1, 24);
        default: gap = RESTART_INTERVAL + restart_draw(100, 400);
      endcase
      token_first = restart_draw(0, 1);
      sample = next_firing_sample(2);
      if (sample < restart_triggers[last].sample + gap) sample = restart_triggers[last].sample + gap;
      first_new = restart_triggers.size();
      for (int n = 0; n < 3; n++) begin
        restart_fire(sample, !(n == 0 && token_first), run);
        sample += RESTART_SPACING;
      end
      while (!u_tx.done()) @(posedge clk);
      while (restart_count_finals() < restart_triggers.size() || !u_axi.quiescent()) @(posedge clk);
      repeat (16) @(posedge clk);

      restart_replay(items);
      restart_check_rise(name, items, first_old, first_new, rise_edge, seq, restarts, skips,
                         open_cases);
      seq = items[first_new].seq;
    end
  end

  $display("%0d rises: %0d restarts, %0d continued, %0d decided by the DUT within the bounds",
           restarts + skips, restarts, skips, open_cases);
  foreach (restart_faults[i]) $display("RULE FAULT %s", restart_faults[i]);
  restart_replay(items);
  restart_check_order(items);
  restart_check_lines(items);
  restart_check_counters();
  if (restart_faults.size() != 0) begin
    test_fail($sformatf("%0d faults of the numbering rule, first: %s", restart_faults.size(),
                        restart_faults[0]));
  end
  if (restarts == 0 || skips == 0) test_fail("the rises did not give both outcomes");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_restart_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "enable_owed": test_enable_owed();
    default:       found = 1'b0;
  endcase
endtask
