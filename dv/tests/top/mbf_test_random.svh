// ============================================================================
// mbf_test_random.svh : constrained-random scans against the bit-true model
// ============================================================================

localparam int RANDOM_LEAD = 400;
localparam int RANDOM_QUIET = 3000;
localparam int RANDOM_RESET_CYCLES = 8;
localparam int RANDOM_SWAP_SLACK = 300;
localparam int RANDOM_RESET_POLL = 20000;

typedef struct {
  string          kind;
  longint sample;
  logic [31:0]    addr;
  logic [31:0]    data;
  logic [31:0]    mask;
  bit             error;
} scan_event_t;

typedef struct {
  bit          write;
  logic [31:0] addr;
  logic [31:0] data;
  logic [31:0] mask;
  bit          error;
} apb_expect_t;

scan_event_t random_events[$];
apb_expect_t random_apb[$];
longint random_base = 0;
longint random_end = 0;
longint random_ts_offset = 0;
int random_apb_checked = 0;
int random_apb_refused = 0;
int random_reset_state = -1;
int random_table_reads = 0;
int random_register_reads = 0;
int random_refused_writes = 0;
int random_refused_reads = 0;
logic [31:0] random_line_base = '0;
logic [31:0] random_drop_base = '0;

// ----------------------------------------------------------------------------
// Cover points of the random scans
// ----------------------------------------------------------------------------
// Each point names a draw that a seed must reach. A run prints the points it
// reached, and the coverage report gathers them over the seeds.
function automatic void random_cover(string name);
  $display("COVER random %s", name);
endfunction

// ----------------------------------------------------------------------------
// Files of a phase
// ----------------------------------------------------------------------------
task automatic read_axi_settings(string name);
  int    handle = $fopen(name, "r");
  string key;
  int    value;
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  u_axi.aimed.delete();
  while ($fscanf(
      handle, " %s", key
  ) == 1) begin
    if (key == "error") begin
      string  kind;
      longint sample;
      int     burst;
      int     resp;
      void'($fscanf(handle, " %s %d %d %d", kind, sample, burst, resp));
      u_axi.add_aim((kind == "data") ? 0 : (kind == "open") ? 1 : 2, sample, burst, 2'(resp));
      continue;
    end
    void'($fscanf(handle, " %d", value));
    case (key)
      "latency":   u_axi.response_latency = value;
      "jitter":    u_axi.response_jitter = value;
      "ready_low": u_axi.ready_low_percent = value;
      "stress":    u_scoreboard.bus_stress = value[0];
      default:     test_fail($sformatf("%s: unknown setting %s", name, key));
    endcase
  end
  $fclose(handle);
  $display("RANDOM: AXI latency %0d+%0d, ready low %0d%%, %0d aimed errors", u_axi.response_latency,
           u_axi.response_jitter, u_axi.ready_low_percent, u_axi.aimed.size());
  if (u_axi.response_latency == 0) random_cover("axi_latency_0");
  if (u_axi.response_latency >= 64) random_cover("axi_latency_64_or_more");
  if (u_axi.ready_low_percent > 0) random_cover("axi_ready_low");
endtask

// Triggers and ADC files go to their models at once, the rest is kept
task automatic read_schedule(string folder);
  int    handle = $fopen({folder, "/schedule.txt"}, "r");
  string kind;
  longint sample;
  random_events.delete();
  u_scoreboard.scan_triggers.delete();
  if (handle == 0) test_fail($sformatf("cannot open %s/schedule.txt", folder));
  while ($fscanf(
      handle, " %s %d", kind, sample
  ) == 2) begin
    scan_event_t item;
    item.kind   = kind;
    item.sample = sample;
    item.mask   = '1;
    item.error  = 1'b0;
    case (kind)
      "T": begin
        int desc, storm, index, line, length;
        void'($fscanf(handle, " %d %d %d %d %d", desc, storm, index, line, length));
        u_scoreboard.add_scan_trigger(random_base + sample, storm[0], index, line[0], length);
        u_tx.fire_at(random_base + sample, tx_desc_t'(desc));
      end
      "E": begin
        string name;
        void'($fscanf(handle, " %s", name));
        u_adc.play_file({folder, "/", name}, random_base + sample);
      end
      "G": begin
        int cycles;
        void'($fscanf(handle, " %d", cycles));
        u_adc.add_gap(random_base + sample, cycles);
        random_cover("adc_gap");
      end
      "W", "S": begin
        int error;
        void'($fscanf(handle, " %h %h %d", item.addr, item.data, error));
        item.error = error[0];
        if (item.addr == 32'(REG_LINE_COUNT)) random_line_base = item.data;
        if (item.addr == 32'(REG_DROP_COUNT)) random_drop_base = item.data;
        random_events.push_back(item);
      end
      "R": begin
        int error;
        void'($fscanf(handle, " %h %h %h %d", item.addr, item.data, item.mask, error));
        item.error = error[0];
        random_events.push_back(item);
      end
      "X": begin
        int aim;
        void'($fscanf(handle, " %d", aim));
        item.data = aim;
        random_events.push_back(item);
      end
      "Z": random_end = random_base + sample;
      default: test_fail($sformatf("schedule: unknown event %s", kind));
    endcase
  end
  $fclose(handle);
  $display("RANDOM: %0d triggers, %0d bus events, end at sample %0d",
           u_scoreboard.scan_triggers.size(), random_events.size(), random_end);
endtask

// ----------------------------------------------------------------------------
// APB traffic
// ----------------------------------------------------------------------------
function automatic void post_access(scan_event_t item);
  apb_expect_t want;
  want.write = (item.kind != "R");
  want.addr  = item.addr;
  want.data  = item.data;
  want.mask  = item.mask;
  want.error = item.error;
  random_apb.push_back(want);
  u_apb.apb_post(want.write, APB_ADDR_W'(item.addr), want.write ? item.data : '0);
endfunction

// Responses in order; a read is judged on its mask
task automatic collect_accesses();
  forever begin
    logic        [31:0] value;
    bit                 error;
    apb_expect_t        want;
    while (random_apb.size() == 0) @(posedge clk);
    u_apb.apb_collect(value, error);
    want = random_apb.pop_front();
    random_apb_checked++;
    if (error) random_apb_refused++;
    if (!want.write && !error && want.addr >= 32'(LINE_TABLE_BASE)) random_table_reads++;
    if (!want.write && !error && want.addr < 32'(LINE_TABLE_BASE)) random_register_reads++;
    if (want.write && error && want.error) random_refused_writes++;
    if (!want.write && error && want.error) random_refused_reads++;
    if (error != want.error) begin
      tb_error($sformatf(
               "APB %s 0x%05h: PSLVERR %0b, expected %0b",
               want.write ? "write" : "read",
               want.addr,
               error,
               want.error
               ));
    end else if (!want.write && !error && ((value ^ want.data) & want.mask) != 0) begin
      tb_error($sformatf(
               "APB read 0x%05h: 0x%08h, expected 0x%08h under mask 0x%08h",
               want.addr,
               value,
               want.data,
               want.mask
               ));
    end else if (!want.write && error && value != 0) begin
      tb_error($sformatf("APB read 0x%05h returns 0x%08h with PSLVERR", want.addr, value));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Reset under traffic
// ----------------------------------------------------------------------------
// The sequencer state at the reset is classed from a STATUS read just
// before: lines queued (aim 0), lines past the queue (aim 1), or idle
// (aim 2). STATUS is read until it shows the aimed state, within a bound. An
// AXI write open at the ports is noted on its own.
task automatic reset_under_traffic(int aim);
  logic   [31:0] status;
  logic   [31:0] value;
  bit            error;
  bit            burst_open;
  longint        start = cycle;
  while (!u_apb.idle() || random_apb.size() > 0) @(posedge clk);

  // STATUS is polled until it shows the state aimed at, or for a while
  forever begin
    u_apb.apb_read(REG_STATUS, status);
    if (aim == 0 && status[2:0] != 0) break;
    if (aim == 1 && status[2:0] == 0 && status[8:4] != 0 && (awvalid || wvalid ||
                                                              u_axi.outstanding > 0))
      break;
    if (aim == 2 && status[8:0] == 0) break;
    if (cycle - start > RANDOM_RESET_POLL) break;
  end
  burst_open = awvalid || wvalid || u_axi.outstanding > 0 || u_axi.bursts.size() > 0;
  if (status[2:0] != 0) random_reset_state = 0;
  else if (status[8:4] != 0) random_reset_state = 1;
  else random_reset_state = 2;
  random_cover($sformatf(
               "reset_%s",
               (random_reset_state == 0) ? "lines_queued" :
                         (random_reset_state == 1) ? "lines_in_flight" : "idle"
               ));
  if (burst_open) random_cover("reset_axi_outstanding");

  @(posedge clk);
  rst_n <= 1'b0;
  repeat (RANDOM_RESET_CYCLES - 1) @(posedge clk);
  // The echo still playing is ended as well. The expected lines of the next
  // phase start from a zero filter mean, which holds only while the lanes
  // stay at zero from the reset to the next phase's stream.
  u_tx.cancel();
  u_adc.stop_echoes();
  u_adc.gap_index = -1;
  u_adc.gap_queue_index.delete();
  u_adc.gap_queue_cycles.delete();
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  u_apb.apb_post(1'b0, REG_ID, '0);
  @(negedge clk);
  if (!(rst_n && psel && !penable)) test_fail("setup phase not in the first cycle after reset");
  u_apb.apb_collect(value, error);
  if (error || value != ID_VALUE) begin
    test_fail($sformatf("first access after reset: ID 0x%08h, PSLVERR %0b", value, error));
  end
  random_cover("apb_first_cycle_after_reset");
endtask

// ----------------------------------------------------------------------------
// One phase: programming, scan, and the check of what reached memory
// ----------------------------------------------------------------------------
task automatic run_random_phase(string folder);
  logic   [31:0] count;
  logic   [31:0] value;
  int            next = 0;
  bit            reset_done = 1'b0;
  longint        quiet_since;

  restart_log();
  u_scoreboard.bus_stress = 1'b0;
  random_line_base = '0;
  random_drop_base = '0;
  play_program({folder, "/program.txt"});
  u_axi.ring_base   = ring_base;
  u_axi.slot_stride = slot_stride;
  u_axi.slot_count  = slot_count;
  u_axi.desc_base   = desc_base;
  u_axi.slot_timestamp.delete();
  u_axi.slot_bursts.delete();
  read_axi_settings({folder, "/axi.txt"});

  // Timestamp of a sample index, from a read of the sample counter
  read_reg(REG_SAMPLE_COUNT, count);
  random_ts_offset = longint'(count) - adc_index;
  random_base = next_firing_sample(RANDOM_LEAD);
  read_schedule(folder);
  u_axi.shift_aims(random_base + random_ts_offset);
  u_scoreboard.load_model({folder, "/expect.txt"});
  read_covers({folder, "/covers.txt"});
  read_overrun_edges({folder, "/overrun.txt"});

  // Bus events at their samples
  while (next < random_events.size()) begin
    scan_event_t item = random_events[next];
    if (adc_index < random_base + item.sample) begin
      @(posedge clk);
      continue;
    end
    next++;
    if (item.kind == "X") begin
      reset_under_traffic(int'(item.data));
      reset_done = 1'b1;
      break;
    end
    // A swap request must reach the block between the two triggers it was
    // drawn for, so it waits for the table loads ahead of it, within bounds.
    if (item.kind == "S") begin
      while (!u_apb.idle() || random_apb.size() > 0) begin
        @(posedge clk);
        if (adc_index > random_base + item.sample + RANDOM_SWAP_SLACK) begin
          test_fail($sformatf("swap request at sample %0d held up by the APB queue", item.sample));
        end
      end
      if (!item.error) random_cover(item.data[7:4] != 0 ? "swap_at_frame" : "swap_at_line");
    end
    post_access(item);
  end

  // Drain
  if (!reset_done) begin
    while (adc_index < random_end || !u_tx.done()) @(posedge clk);
    while (random_apb.size() > 0) @(posedge clk);
    quiet_since = cycle;
    while (cycle - quiet_since < RANDOM_QUIET) begin
      @(posedge clk);
      if (!u_axi.quiescent() || awvalid || wvalid) quiet_since = cycle;
    end
  end

  // Memory against the model
  u_scoreboard.replay(log_start);
  u_scoreboard.check_scan(reset_done, random_ts_offset);
  if (u_axi.protocol_errors != 0) tb_error("AXI protocol error");
  report_scan(folder);
  if (reset_done) return;

  // Counters, events and the interrupt
  read_reg(REG_LINE_COUNT, value);
  if (value != random_line_base + 32'(u_scoreboard.found_complete)) begin
    tb_error($sformatf(
             "LINE_COUNT %0d, loaded with %0d before %0d complete descriptors",
             value,
             random_line_base,
             u_scoreboard.found_complete
             ));
  end
  read_reg(REG_DROP_COUNT, value);
  if (value != random_drop_base + 32'(u_scoreboard.found_dropped)) begin
    tb_error($sformatf(
             "DROP_COUNT %0d, loaded with %0d before %0d dropped descriptors",
             value,
             random_drop_base,
             u_scoreboard.found_dropped
             ));
  end
  read_reg(REG_EVENTS, value);
  if ((value & 32'h0001_FFFF) != u_scoreboard.found_events) begin
    tb_error($sformatf("EVENTS 0x%08h, descriptors give 0x%08h", value, u_scoreboard.found_events));
  end
  read_reg(REG_IRQ_PENDING, count);
  repeat (2) @(posedge clk);
  if (irq != (count != 0)) tb_error($sformatf("IRQ %0b with IRQ_PENDING 0x%08h", irq, count));
endtask

// Triggers fired at the edge of a ring overrun
task automatic read_overrun_edges(string name);
  int handle = $fopen(name, "r");
  int trigger;
  u_scoreboard.overrun_edge.delete();
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  while ($fscanf(handle, " O %d", trigger) == 1) u_scoreboard.overrun_edge[trigger] = 1'b1;
  $fclose(handle);
endtask

// Draws of each trigger, reported once the check has reached the trigger
string random_draws[int][$];

task automatic read_covers(string name);
  int    handle = $fopen(name, "r");
  int    trigger;
  string draw;
  random_draws.delete();
  if (handle == 0) test_fail($sformatf("cannot open %s", name));
  while ($fscanf(handle, " C %d %s", trigger, draw) == 2) random_draws[trigger].push_back(draw);
  $fclose(handle);
endtask

function automatic void report_scan(string folder);
  foreach (random_draws[t]) begin
    if (t > u_scoreboard.last_checked_trigger) continue;
    for (int k = 0; k < random_draws[t].size(); k++) random_cover(random_draws[t][k]);
  end
  $display("RANDOM: %s: %0d descriptors, %0d complete, %0d dropped, %0d BUSY runs", folder,
           u_scoreboard.lines.size(), u_scoreboard.found_complete, u_scoreboard.found_dropped,
           u_scoreboard.busy_runs);
  $display("RANDOM: %0d APB accesses checked (%0d refused), %0d aimed AXI errors hit",
           random_apb_checked, random_apb_refused, u_axi.aimed_hits);
  $display("RANDOM: %0d lines at the edge of a ring overrun, %0d of them OVERRUN drops",
           u_scoreboard.edge_lines, u_scoreboard.edge_overruns);
  foreach (u_scoreboard.seen_causes[c]) begin
    drop_cause_e cause = drop_cause_e'(c);
    string       name = cause.name();
    random_cover($sformatf("drop_%s", name.substr(5, name.len() - 1).tolower()));
  end
  for (int i = 0; i < u_axi.aimed.size(); i++) begin
    string name = u_axi.aim_hit_name(i);
    if (name != "") random_cover({"axi_error_", name});
  end
  if (u_scoreboard.found_events[EVENT_OVERRANGE]) random_cover("overrange_line");
  if (random_table_reads > 0) random_cover("apb_table_read");
  if (random_register_reads > 0) random_cover("apb_register_read");
  if (random_refused_writes > 0) random_cover("apb_refused_write");
  if (random_refused_reads > 0) random_cover("apb_refused_read");
  foreach (u_scoreboard.group_sizes[m]) random_cover($sformatf("group_%0d", m));
  if (u_scoreboard.desc_errors > 0) random_cover("descriptor_error");
  if (u_scoreboard.early_lines > 0) random_cover("early_trigger");
  if (u_scoreboard.axi_marked > 0) random_cover("axi_error_line");
endfunction

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic test_random();
  string folder;
  if (!$value$plusargs("SCENE=%s", folder)) test_fail("no +SCENE folder");
  events_ignored = '0;
  apply_reset();
  fork
    collect_accesses();
  join_none
  run_random_phase({folder, "/phase0"});
  run_random_phase({folder, "/phase1"});
endtask
