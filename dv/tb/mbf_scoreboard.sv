// ============================================================================
// mbf_scoreboard.sv : frame ring and descriptor checker
// ============================================================================

module mbf_scoreboard
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
();

  // One final descriptor with the slot contents written under it
  typedef struct {
    descriptor_t     desc;
    descriptor_t     opening;
    int unsigned     slot;
    longint unsigned cycle;
    int unsigned     beats;
    bit              had_in_progress;
    bit              desc_error;
    bit              open_error;
    bit              data_error;
    logic [31:0]     words[$];
  } line_record_t;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  axi_image_c                       image;
  logic            [AXI_ADDR_W-1:0] ring_base = '0;
  int unsigned                      slot_stride = 0;
  int unsigned                      slot_count = 1;
  logic            [AXI_ADDR_W-1:0] desc_base = '0;
  trigger_record_t                  triggers           [$];
  expected_line_t                   expected           [$];

  // Trigger sample of each trigger as sent, then of each descriptor once the
  // lines have been resolved
  longint                           trigger_samples    [$];
  string                            expect_file = "";
  bit                               report = 1'b1;

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  line_record_t                     lines              [$];
  int                               failures = 0;
  string                            first_failure = "";
  int                               replayed = 0;

  function automatic void fail(string text);
    failures++;
    if (first_failure == "") first_failure = text;
    if (report) tb_error($sformatf("SCOREBOARD: %s", text));
  endfunction

  function automatic void configure(logic [AXI_ADDR_W-1:0] ring, int unsigned stride,
                                    int unsigned count, logic [AXI_ADDR_W-1:0] descs);
    ring_base   = ring;
    slot_stride = stride;
    slot_count  = count;
    desc_base   = descs;
  endfunction

  function automatic void reset_results();
    lines.delete();
    triggers.delete();
    expected.delete();
    trigger_samples.delete();
    failures = 0;
    first_failure = "";
    replayed = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Log replay
  // --------------------------------------------------------------------------
  // Walks the write log in the order the slave accepted the beats, keeping a
  // shadow of the descriptor ring as it stood at every write.
  function automatic void replay(int first_write = 0);
    descriptor_t shown[int unsigned];
    descriptor_t opened[int unsigned];
    bit open_line[int unsigned];
    int unsigned beats[int unsigned];
    logic [31:0] words[int unsigned][int unsigned];
    longint desc_end = longint'(desc_base) + longint'(slot_count) * DESC_BYTES;
    longint ring_end = longint'(ring_base) + longint'(slot_count) * slot_stride;

    bit open_error[int unsigned];
    bit data_error[int unsigned];

    lines.delete();
    for (int i = first_write; i < image.writes.size(); i++) begin
      axi_write_t write = image.writes[i];
      longint     addr = longint'(write.addr);
      replayed++;

      // Writes answered with an error leave memory alone but mark their line
      if (write.error) begin
        if (addr >= longint'(desc_base) && addr < desc_end) begin
          int unsigned slot = int'((addr - longint'(desc_base)) / DESC_BYTES);
          descriptor_t desc = decode_descriptor(write.data);
          if (desc.state == DESC_IN_PROGRESS) begin
            open_line[slot] = 1'b1;
            opened[slot] = desc;
            open_error[slot] = 1'b1;
            data_error[slot] = 1'b0;
            beats[slot] = 0;
            words[slot].delete();
          end else begin
            line_record_t record;
            record.desc = desc;
            record.slot = slot;
            record.cycle = write.cycle;
            record.desc_error = 1'b1;
            record.had_in_progress = open_line.exists(slot) && open_line[slot];
            record.open_error = open_error.exists(slot) && open_error[slot];
            record.data_error = data_error.exists(slot) && data_error[slot];
            record.beats = (record.had_in_progress && beats.exists(slot)) ? beats[slot] : 0;
            if (record.had_in_progress) begin
              record.opening = opened[slot];
              for (
                  int unsigned w = 0;
                  w < record.desc.sample_count * NUM_BEAMS && words[slot].exists(w);
                  w++
              ) begin
                record.words.push_back(words[slot][w]);
              end
            end
            lines.push_back(record);
            open_line[slot]  = 1'b0;
            open_error[slot] = 1'b0;
            data_error[slot] = 1'b0;
          end
        end else if (addr >= longint'(ring_base) && addr < ring_end && slot_stride > 0) begin
          data_error[int'((addr-longint'(ring_base))/slot_stride)] = 1'b1;
        end
        continue;
      end

      if (addr >= longint'(desc_base) && addr < desc_end) begin
        descriptor_t desc;
        int unsigned slot = int'((addr - longint'(desc_base)) / DESC_BYTES);
        if (write.strb != '1)
          fail($sformatf("descriptor write at 0x%08h with strobe %h", write.addr, write.strb));
        desc = decode_descriptor(write.data);
        if (desc.state == DESC_IN_PROGRESS) begin
          if (open_line.exists(slot) && open_line[slot]) begin
            fail($sformatf("slot %0d restarted before its final descriptor", slot));
          end
          open_line[slot] = 1'b1;
          opened[slot] = desc;
          open_error[slot] = 1'b0;
          data_error[slot] = 1'b0;
          beats[slot] = 0;
          words[slot].delete();
        end else if (desc.state == DESC_COMPLETE || desc.state == DESC_DROPPED) begin
          line_record_t record;
          record.desc = desc;
          record.slot = slot;
          record.cycle = write.cycle;
          record.had_in_progress = open_line.exists(slot) && open_line[slot];
          record.desc_error = 1'b0;
          record.open_error = open_error.exists(slot) && open_error[slot];
          record.data_error = data_error.exists(slot) && data_error[slot];
          record.beats = (record.had_in_progress && beats.exists(slot)) ? beats[slot] : 0;
          if (record.had_in_progress) begin
            int unsigned limit;
            record.opening = opened[slot];
            limit = record.desc.sample_count * NUM_BEAMS;
            for (int unsigned w = 0; w < limit && words[slot].exists(w); w++) begin
              record.words.push_back(words[slot][w]);
            end
          end
          lines.push_back(record);
          open_line[slot]  = 1'b0;
          open_error[slot] = 1'b0;
        end else begin
          fail($sformatf("descriptor with state %0d at 0x%08h", desc.state, write.addr));
        end
        shown[slot] = desc;
      end else if (addr >= longint'(ring_base) && addr < ring_end && slot_stride > 0) begin
        int unsigned slot = int'((addr - longint'(ring_base)) / slot_stride);
        int unsigned offset = int'((addr - longint'(ring_base)) % slot_stride);
        if (shown.exists(slot) && shown[slot].state == DESC_COMPLETE) begin
          fail($sformatf(
               "slot %0d written at cycle %0d while its descriptor shows seq %0d complete",
               slot,
               write.cycle,
               shown[slot].seq
               ));
        end
        if (!(open_line.exists(slot) && open_line[slot])) begin
          fail($sformatf(
               "slot %0d written at cycle %0d without an in-progress descriptor", slot, write.cycle
               ));
        end else begin
          beats[slot]++;
          for (int k = 0; k < AXI_STRB_W / 4; k++) begin
            words[slot][(offset/4)+k] = write.data[32*k+:32];
          end
        end
      end else begin
        fail($sformatf("write outside the rings at 0x%08h, cycle %0d", write.addr, write.cycle));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Expected descriptors from the triggers
  // --------------------------------------------------------------------------
  // Compounding groups follow the accumulator rules: one descriptor at the
  // last member, a COMPOUND token on the held tag when another line breaks an
  // open group, and a token in a member's place counts as that member.
  typedef struct {
    bit             open;
    int             size;
    int             length;
    int             decim;
    int             member;
    bit             dropped;
    line_index_t    index;
    longint sample;
  } group_t;

  group_t         group;
  expected_line_t pending [$];
  bit             rejected[$];

  function automatic expected_line_t blank_line();
    expected_line_t want;
    want.complete = 1'b0;
    want.cause = DROP_NONE;
    want.check_index = 1'b1;
    want.index = '0;
    want.mode = OUT_BEAM;
    want.beams = 1;
    want.samples = 0;
    want.members = 1;
    want.rejects = 0;
    want.trigger_sample = 0;
    want.token_fields = 1'b0;
    return want;
  endfunction

  function automatic expected_line_t make_line(trigger_record_t record, bit complete,
                                               drop_cause_e cause, int members = 1);
    expected_line_t want;
    want.complete = complete;
    want.cause = complete ? DROP_NONE : cause;
    want.check_index = 1'b1;
    want.index = record.result.index;
    want.mode = record.entry.out_mode;
    want.beams = int'(record.entry.beams_minus_one) + 1;
    want.samples = (int'(record.entry.length) + int'(record.entry.decim_minus_one)) /
        (int'(record.entry.decim_minus_one) + 1);
    want.members = members;
    want.rejects = 0;
    want.trigger_sample = record.sample;
    want.token_fields = record.token_fields;
    return want;
  endfunction

  function automatic void close_group(drop_cause_e cause);
    expected_line_t want = blank_line();
    want.cause = cause;
    want.index = group.index;
    want.members = group.member + 1;
    want.trigger_sample = group.sample;
    pending.push_back(want);
    group.open = 1'b0;
  endfunction

  function automatic void decide(trigger_record_t record);
    line_entry_t entry = record.entry;
    int          size = int'(entry.comp_members_minus_one) + 1;
    int          decim = int'(entry.decim_minus_one) + 1;
    bit          member_line = (entry.out_mode == OUT_BEAM) && size > 1;
    bit          next_member;

    // Tokens
    if (!record.result.accepted) begin
      if (group.open) begin
        group.member++;
        group.index   = record.result.index;
        group.sample  = record.sample;
        group.dropped = 1'b1;
        if (group.member == group.size - 1) close_group(DROP_COMPOUND);
        return;
      end
      pending.push_back(make_line(record, 1'b0, record.result.cause));
      return;
    end

    next_member = group.open && member_line && size == group.size &&
        int'(entry.length) == group.length && decim == group.decim &&
        int'(entry.comp_member) == group.member + 1;
    if (group.open && !next_member) close_group(DROP_COMPOUND);

    // Group members
    if (member_line) begin
      if (!group.open) begin
        group.open = 1'b1;
        group.size = size;
        group.length = int'(entry.length);
        group.decim = decim;
        group.dropped = (entry.comp_member != 0);
      end
      group.member = int'(entry.comp_member);
      group.index  = record.result.index;
      group.sample = record.sample;
      group.dropped |= (record.force_cause != DROP_NONE);
      if (group.member < size - 1) return;
      if (group.dropped) begin
        close_group((record.force_cause != DROP_NONE) ? record.force_cause : DROP_COMPOUND);
      end else begin
        pending.push_back(make_line(record, 1'b1, DROP_NONE, size));
        group.open = 1'b0;
      end
      return;
    end

    // Plain and tap lines
    pending.push_back(make_line(record, record.force_cause == DROP_NONE, record.force_cause));
  endfunction

  // Descriptors the triggers give when none is rejected as BUSY
  function automatic int predicted_lines();
    pending.delete();
    group = '{default: 0};
    foreach (triggers[t]) decide(triggers[t]);
    predicted_lines = pending.size();
    pending.delete();
  endfunction

  // Lines up the descriptors found with the triggers. A BUSY descriptor takes
  // the next run of triggers, which the walk decided but the design rejected.
  function automatic void resolve(int first_line = 0);
    int next_trigger = 0;
    expected.delete();
    trigger_samples.delete();
    pending.delete();
    rejected.delete();
    foreach (triggers[t]) rejected.push_back(1'b0);
    group = '{default: 0};

    for (int n = first_line; n < lines.size(); n++) begin
      if (is_busy(lines[n].desc) && pending.size() == 0) begin
        expected_line_t want = blank_line();
        int             rejects = int'(lines[n].desc.overrange_count);
        want.cause   = DROP_BUSY;
        want.rejects = rejects;
        if (next_trigger < triggers.size()) begin
          want.index = triggers[next_trigger].result.index;
          want.trigger_sample = triggers[next_trigger].sample;
        end
        if (rejects == 0 || next_trigger + rejects > triggers.size()) begin
          fail($sformatf(
               "line %0d: BUSY run of %0d with %0d triggers left",
               n,
               rejects,
               triggers.size() - next_trigger
               ));
        end
        for (int t = next_trigger; t < next_trigger + rejects && t < triggers.size(); t++) begin
          rejected[t] = 1'b1;
        end
        next_trigger += rejects;
        expected.push_back(want);
        continue;
      end
      while (pending.size() == 0 && next_trigger < triggers.size()) begin
        decide(triggers[next_trigger]);
        next_trigger++;
      end
      if (pending.size() == 0) break;
      expected.push_back(pending.pop_front());
    end

    // Triggers left over owe descriptors
    while (next_trigger < triggers.size()) begin
      decide(triggers[next_trigger]);
      next_trigger++;
    end
    while (pending.size() > 0) expected.push_back(pending.pop_front());
    foreach (expected[n]) trigger_samples.push_back(expected[n].trigger_sample);
  endfunction

  // Early-trigger rule over the triggers taken as lines, after resolve
  function automatic bit expect_early();
    longint last_sample = 0;
    int     last_length = -1;
    foreach (triggers[t]) begin
      if (rejected[t] || !triggers[t].result.accepted) continue;
      if (last_length >= 0 && triggers[t].sample - last_sample < min_interval(last_length)) begin
        return 1'b1;
      end
      last_sample = triggers[t].sample;
      last_length = int'(triggers[t].entry.length);
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Invariants and expected outcomes
  // --------------------------------------------------------------------------
  function automatic void check_lines(int first_line = 0);
    for (int n = first_line; n < lines.size(); n++) begin
      line_record_t record = lines[n];
      int unsigned  expected_slot = (n - first_line) % slot_count;

      if (n > first_line && record.desc.seq != desc_seq_t'(lines[n-1].desc.seq + 1)) begin
        fail($sformatf("line %0d: sequence %0d follows %0d", n, record.desc.seq, lines[n-1].desc.seq
             ));
      end
      if (record.slot != expected_slot) begin
        fail($sformatf(
             "line %0d: descriptor in slot %0d, expected %0d", n, record.slot, expected_slot));
      end
      if (record.desc.state == DESC_COMPLETE && !record.had_in_progress) begin
        fail($sformatf("line %0d: complete without an in-progress descriptor", n));
      end
      if (record.desc.state == DESC_DROPPED && record.desc.cause == DROP_NONE) begin
        fail($sformatf("line %0d: dropped with no cause", n));
      end
      if (record.desc.state == DESC_COMPLETE && record.desc.cause != DROP_NONE) begin
        fail($sformatf("line %0d: complete with cause %s", n, record.desc.cause.name()));
      end
      if (record.desc.reserved != '0) fail($sformatf("line %0d: reserved bits set", n));
      if (n == first_line && record.desc.seq != 0) begin
        fail($sformatf("first descriptor has sequence %0d", record.desc.seq));
      end
      if (record.had_in_progress && (record.opening.seq != record.desc.seq ||
                                     record.opening.index != record.desc.index ||
                                     record.opening.timestamp != record.desc.timestamp)) begin
        fail($sformatf(
             "line %0d: in-progress %s differs from final %s",
             n,
             descriptor_text(
                 record.opening
             ),
             descriptor_text(
                 record.desc
             )
             ));
      end
      if (!record.had_in_progress && record.beats != 0) begin
        fail($sformatf("line %0d: data without an in-progress descriptor", n));
      end

      if (n - first_line < expected.size()) begin
        expected_line_t want = expected[n-first_line];
        if (want.complete && record.desc.state != DESC_COMPLETE) begin
          fail($sformatf("line %0d: expected complete, got %s", n, descriptor_text(record.desc)));
        end
        if (!want.complete && (record.desc.state != DESC_DROPPED ||
                               record.desc.cause != want.cause)) begin
          fail($sformatf(
               "line %0d: expected drop %s, got %s",
               n,
               want.cause.name(),
               descriptor_text(
                   record.desc
               )
               ));
        end
        // A line dropped at setup has the descriptor of a drop token
        if (want.token_fields && (record.had_in_progress || record.beats != 0 ||
                                  record.desc.sample_count != 0 ||
                                  record.desc.overrange_count != 0 || record.desc.beams != 1 ||
                                  record.desc.members != 1 || record.desc.out_mode != OUT_BEAM))
        begin
          fail($sformatf("line %0d: dropped at setup, but %s with %0d data beats", n,
                         descriptor_text(record.desc), record.beats));
        end
        if (want.check_index && record.desc.index != want.index) begin
          fail($sformatf("line %0d: table index %0d, expected %0d", n, record.desc.index, want.index
               ));
        end
        // A run item of the sequencer may follow the BUSY descriptor of the
        // line ahead of it, so only the first descriptor is ruled out.
        if (want.cause == DROP_BUSY) begin
          if (n == first_line) begin
            fail($sformatf("line %0d: BUSY descriptor not after a line or token", n));
          end
          if (record.desc.overrange_count != want.rejects || record.had_in_progress ||
              record.desc.sample_count != 0 || record.desc.beams != 1 ||
              record.desc.members != 1) begin
            fail($sformatf("line %0d: BUSY descriptor %s", n, descriptor_text(record.desc)));
          end
        end
        if (record.desc.state == DESC_COMPLETE && record.desc.members != want.members) begin
          fail($sformatf("line %0d: %0d members, expected %0d", n, record.desc.members, want.members
               ));
        end
        if (record.desc.state == DESC_COMPLETE) begin
          int beats = line_beats(want.mode, want.beams, want.samples);
          if (record.desc.out_mode != want.mode ||
              (want.mode == OUT_BEAM && record.desc.beams != want.beams)) begin
            fail($sformatf(
                 "line %0d: mode %0d with %0d beams, expected %0d with %0d",
                 n,
                 record.desc.out_mode,
                 record.desc.beams,
                 want.mode,
                 want.beams
                 ));
          end
          if (record.desc.sample_count != want.samples) begin
            fail($sformatf(
                 "line %0d: sample count %0d, expected %0d",
                 n,
                 record.desc.sample_count,
                 want.samples
                 ));
          end
          if (record.beats != beats) begin
            fail($sformatf("line %0d: %0d data beats, expected %0d", n, record.beats, beats));
          end
        end
      end else begin
        fail($sformatf("line %0d: descriptor with no trigger (%s)", n, descriptor_text(record.desc)
             ));
      end

      // Timestamps keep the spacing of the triggers
      if (n > first_line && n - first_line < trigger_samples.size()) begin
        longint want_gap = trigger_samples[n-first_line] - trigger_samples[n-first_line-1];
        longint got_gap = longint'(record.desc.timestamp) - longint'(lines[n-1].desc.timestamp);
        if (want_gap != got_gap) begin
          fail($sformatf(
               "line %0d: timestamp step %0d, triggers %0d samples apart", n, got_gap, want_gap));
        end
      end
    end

    if (lines.size() - first_line != expected.size()) begin
      fail($sformatf(
           "%0d descriptors for %0d expected lines", lines.size() - first_line, expected.size()));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Bit-true comparison
  // --------------------------------------------------------------------------
  // Each line of the file starts with "L n state cause samples words", then
  // one row of words (hex) per output sample.
  function automatic void check_expect_file(string name, int first_line = 0);
    int handle = $fopen(name, "r");
    int line_number, state, cause, samples, words;
    int compared = 0;
    if (handle == 0) begin
      fail($sformatf("cannot open expected file %s", name));
      return;
    end
    while ($fscanf(
        handle, " L %d %d %d %d %d", line_number, state, cause, samples, words
    ) == 5) begin
      int n = first_line + line_number;
      if (n >= lines.size()) begin
        fail($sformatf("expected line %0d has no descriptor", line_number));
        break;
      end
      if (int'(lines[n].desc.state) != state || int'(lines[n].desc.cause) != cause) begin
        fail($sformatf(
             "line %0d: state %0d cause %0d, model says %0d %0d",
             line_number,
             lines[n].desc.state,
             lines[n].desc.cause,
             state,
             cause
             ));
      end
      for (int s = 0; s < samples; s++) begin
        for (int w = 0; w < words; w++) begin
          logic [31:0] value;
          int          position = s * words + w;
          void'($fscanf(handle, "%h", value));
          if (state == DESC_COMPLETE && (position >= lines[n].words.size() ||
                                         lines[n].words[position] !== value)) begin
            fail($sformatf(
                 "line %0d sample %0d word %0d: 0x%08h, model 0x%08h",
                 line_number,
                 s,
                 w,
                 (position < lines[n].words.size()) ? lines[n].words[position] : 'x,
                 value
                 ));
            s = samples;
            break;
          end
        end
      end
      compared++;
    end
    $fclose(handle);
    if (compared == 0) fail($sformatf("expected file %s holds no line", name));
  endfunction

  // --------------------------------------------------------------------------
  // Random scans
  // --------------------------------------------------------------------------
  // The generator gives every trigger and the descriptors that the bit-true
  // model expects, each tagged with its trigger. A BUSY descriptor takes the
  // run of storm triggers that starts at its timestamp, and their expected
  // descriptors go.
  typedef struct {
    longint sample;
    bit             storm;
    int             index;
    bit             line;
    int             length;
    bit             rejected;
  } scan_trigger_t;

  typedef struct {
    int          trigger;
    int          state;
    drop_cause_e cause;
    int          samples;
    int          words;
    int          overrange;
    int          members;
    int          beams;
    bit          tap;
    int          index;
    bit          grouped;
    logic [31:0] lanes[$];
  } model_line_t;

  scan_trigger_t        scan_triggers             [               $];
  model_line_t          model_lines               [               $];
  bit                   bus_stress = 1'b0;

  // Triggers fired at the edge of a ring overrun, and how they came out
  bit                   overrun_edge              [int];
  int                   edge_lines = 0;
  int                   edge_overruns = 0;

  // Outcome counts of the last check, for the cover points
  int                   seen_causes               [int];
  int                   busy_runs = 0;
  int                   desc_errors = 0;
  int                   axi_marked = 0;
  int                   early_lines = 0;
  int                   group_sizes               [int];
  int                   decimations               [int];
  bit                   tap_slot_seen             [NUM_TAP_CHANNELS];
  logic          [31:0] found_events = '0;
  int                   last_checked_trigger = -1;
  int                   busy_first                [int];
  int                   found_complete = 0;
  int                   found_dropped = 0;

  function automatic void add_scan_trigger(longint sample, bit storm, int index, bit line,
                                           int length);
    scan_trigger_t trigger;
    trigger.sample = sample;
    trigger.storm = storm;
    trigger.index = index;
    trigger.line = line;
    trigger.length = length;
    trigger.rejected = 1'b0;
    scan_triggers.push_back(trigger);
  endfunction

  function automatic void load_model(string name);
    int handle = $fopen(name, "r");
    model_line_t m;
    int trigger, state, cause, samples, words, overrange, members, beams, tap, index, grouped;
    model_lines.delete();
    if (handle == 0) begin
      fail($sformatf("cannot open %s", name));
      return;
    end
    while ($fscanf(
        handle,
        " D %d %d %d %d %d %d %d %d %d %d %d",
        trigger,
        state,
        cause,
        samples,
        words,
        overrange,
        members,
        beams,
        tap,
        index,
        grouped
    ) == 11) begin
      m.trigger = trigger;
      m.state = state;
      m.cause = drop_cause_e'(cause);
      m.samples = samples;
      m.words = words;
      m.overrange = overrange;
      m.members = members;
      m.beams = beams;
      m.tap = tap[0];
      m.index = index;
      m.grouped = grouped[0];
      m.lanes.delete();
      for (int k = 0; k < samples * words; k++) begin
        logic [31:0] value;
        void'($fscanf(handle, "%h", value));
        m.lanes.push_back(value);
      end
      model_lines.push_back(m);
    end
    $fclose(handle);
    if (model_lines.size() == 0) fail($sformatf("%s holds no descriptor", name));
  endfunction

  // Firing-interval rule over the triggers taken as lines
  function automatic void early_triggers(ref bit early[$]);
    longint last_sample = 0;
    int     last_length = -1;
    early.delete();
    foreach (scan_triggers[t]) begin
      bit is_early = 1'b0;
      if (scan_triggers[t].line && !scan_triggers[t].rejected) begin
        longint legal = min_interval(last_length);
        is_early = last_length >= 0 && scan_triggers[t].sample - last_sample < legal;
        last_sample = scan_triggers[t].sample;
        last_length = (scan_triggers[t].length == 0) ? 1 : scan_triggers[t].length;
      end
      early.push_back(is_early);
    end
  endfunction

  // Trigger whose timestamp and index a model line's descriptor carries. The
  // model decides no trigger as BUSY, so a group whose last places were
  // rejected is written on its last item that was not, and a line or token
  // that was rejected has none.
  function automatic int descriptor_trigger(int m);
    int first = (m > 0) ? model_lines[m-1].trigger + 1 : 0;
    if (!scan_triggers[model_lines[m].trigger].rejected) return model_lines[m].trigger;
    if (!model_lines[m].grouped) return -1;
    for (int t = model_lines[m].trigger - 1; t >= first; t--) begin
      if (!scan_triggers[t].rejected) return t;
    end
    return -1;
  endfunction

  function automatic void check_scan(bit truncated, longint offset_guess, int first_line = 0);
    int     next = 0;
    int     last_trigger = -1;
    longint offset = 0;
    bit     offset_known = 1'b0;
    int     matched             [$];
    bit     early               [$];

    seen_causes.delete();
    group_sizes.delete();
    decimations.delete();
    busy_runs = 0;
    edge_lines = 0;
    edge_overruns = 0;
    desc_errors = 0;
    axi_marked = 0;
    early_lines = 0;
    found_events = '0;
    found_complete = 0;
    found_dropped = 0;
    foreach (scan_triggers[t]) scan_triggers[t].rejected = 1'b0;

    // Timestamp offset from the first descriptor that lies near a trigger
    for (int n = first_line; n < lines.size() && !offset_known; n++) begin
      if (is_busy(lines[n].desc)) continue;
      foreach (model_lines[m]) begin
        longint step = longint'(lines[n].desc.timestamp) -
            (scan_triggers[model_lines[m].trigger].sample + offset_guess);
        if (step >= -3 && step <= 3) begin
          offset = longint'(lines[n].desc.timestamp) - scan_triggers[model_lines[m].trigger].sample;
          offset_known = 1'b1;
          break;
        end
      end
    end

    // BUSY runs, each placed by the timestamp of its first trigger
    busy_first.delete();
    for (int n = first_line; n < lines.size(); n++) begin
      int first = -1;
      int rejects = int'(lines[n].desc.overrange_count);
      busy_first[n] = -1;
      if (!is_busy(lines[n].desc)) continue;
      foreach (scan_triggers[t]) begin
        if (first < 0 && scan_triggers[t].sample + offset == longint'(lines[n].desc.timestamp))
          first = t;
      end
      if (first < 0 || rejects == 0 || first + rejects > scan_triggers.size()) begin
        fail($sformatf(
             "line %0d: BUSY run of %0d at timestamp %0d matches no run of triggers",
             n,
             rejects,
             lines[n].desc.timestamp
             ));
        continue;
      end
      busy_first[n] = first;
      for (int t = first; t < first + rejects; t++) begin
        if (!scan_triggers[t].storm) begin
          fail($sformatf(
               "line %0d: BUSY run of %0d takes trigger %0d outside a storm", n, rejects, t));
        end
        scan_triggers[t].rejected = 1'b1;
      end
    end

    for (int n = first_line; n < lines.size(); n++) begin
      line_record_t record = lines[n];
      model_line_t  want;
      drop_cause_e  cause;
      check_invariants(n, first_line);
      if (record.desc.state == DESC_COMPLETE) begin
        found_complete++;
        found_events[EVENT_LINE_DONE] = 1'b1;
      end else begin
        found_dropped++;
        found_events[event_bit(record.desc.cause)] = 1'b1;
        seen_causes[int'(record.desc.cause)] = 1;
      end
      if (record.desc_error) begin
        desc_errors++;
        found_events[EVENT_DESC_ERROR] = 1'b1;
      end
      if (record.desc.flags[1]) found_events[EVENT_OVERRANGE] = 1'b1;
      if (record.desc.flags[2]) found_events[EVENT_COMPOUND_SATURATED] = 1'b1;
      if (record.desc.flags[3]) found_events[EVENT_FILTER_SATURATED] = 1'b1;
      matched.push_back(-1);

      // BUSY run, placed by the pre-pass
      if (is_busy(record.desc)) begin
        int rejects = int'(record.desc.overrange_count);
        int first = busy_first[n];
        busy_runs++;
        if (n == first_line || is_busy(lines[n-1].desc) || matched[$-1] < 0) begin
          fail($sformatf("line %0d: BUSY descriptor not after a line or token", n));
        end else if (first >= 0) begin
          model_line_t previous = model_lines[matched[$-1]];
          bit in_group = previous.grouped && first - 1 >= previous.trigger - previous.members + 1 &&
              first - 1 < previous.trigger;
          if (previous.trigger != first - 1 && !in_group) begin
            fail($sformatf(
                 "line %0d: BUSY run from trigger %0d follows trigger %0d's descriptor",
                 n,
                 first,
                 previous.trigger
                 ));
          end
        end
        if (first >= 0 && int'(record.desc.index) != scan_triggers[first].index) begin
          fail($sformatf(
               "line %0d: BUSY index %0d, expected %0d",
               n,
               record.desc.index,
               scan_triggers[first].index
               ));
        end
        if (record.had_in_progress || record.desc.sample_count != 0 || record.desc.beams != 1 ||
            record.desc.members != 1) begin
          fail($sformatf("line %0d: BUSY descriptor %s", n, descriptor_text(record.desc)));
        end
        if (first >= 0 && first + rejects - 1 > last_trigger) last_trigger = first + rejects - 1;
        matched[$] = -2;
        continue;
      end

      // Expected descriptor by the trigger's timestamp, so that one missing
      // or extra descriptor does not shift the rest
      begin
        int found = -1;
        int carrier = -1;
        for (int m = next; m < model_lines.size() && found < 0; m++) begin
          int t = descriptor_trigger(m);
          if (t >= 0 && longint'(record.desc.timestamp) == scan_triggers[t].sample + offset) begin
            found   = m;
            carrier = t;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "line %0d: descriptor with no expected line (%s)", n, descriptor_text(record.desc)));
          continue;
        end
        for (int m = next; m < found; m++) begin
          if (descriptor_trigger(m) < 0) continue;
          fail($sformatf(
               "line %0d: expected descriptor of trigger %0d (cause %s) is missing",
               n,
               model_lines[m].trigger,
               model_lines[m].cause.name()
               ));
        end
        want = model_lines[found];
        matched[$] = found;
        next = found + 1;
        if (want.trigger > last_trigger) last_trigger = want.trigger;

        // A group that lost a member to a BUSY run is a COMPOUND drop
        if (carrier != want.trigger) begin
          want.index = scan_triggers[carrier].index;
          want.state = DESC_DROPPED;
          want.cause = DROP_COMPOUND;
        end
        if (want.grouped) begin
          for (int t = want.trigger - want.members + 1; t < want.trigger; t++) begin
            if (t >= 0 && scan_triggers[t].rejected) begin
              want.state = DESC_DROPPED;
              want.cause = DROP_COMPOUND;
            end
          end
        end
      end
      if (int'(record.desc.index) != want.index) begin
        fail($sformatf(
             "line %0d: table index %0d, expected %0d (trigger %0d)",
             n,
             record.desc.index,
             want.index,
             want.trigger
             ));
      end

      // Outcome, with the bus errors that the log shows on this line
      cause = drop_cause_e'((want.state == DESC_COMPLETE) ? DROP_NONE : want.cause);
      if (record.open_error || record.data_error) axi_marked++;
      if (record.open_error && record.beats != 0) begin
        fail($sformatf("line %0d: data after an in-progress descriptor error", n));
      end
      if (overrun_allowed(want)) begin
        edge_lines++;
        if (record.desc.state == DESC_DROPPED && want.state == DESC_COMPLETE &&
            record.desc.cause == (want.grouped ? DROP_COMPOUND : DROP_OVERRUN)) begin
          edge_overruns++;
        end
      end
      if (!outcome_allowed(record, want)) begin
        fail($sformatf(
             "line %0d (trigger %0d): %s, model %s %s%s",
             n,
             want.trigger,
             descriptor_text(
                 record.desc
             ),
             (want.state == DESC_COMPLETE) ? "complete" : "dropped",
             cause.name(),
             (record.open_error || record.data_error) ? " with an AXI error" : ""
             ));
        continue;
      end
      if (want.grouped && record.desc.members != want.members) begin
        fail($sformatf("line %0d: %0d members, expected %0d", n, record.desc.members, want.members
             ));
      end
      if (record.desc.state != DESC_COMPLETE) continue;
      if (!want.tap) group_sizes[want.members] = 1;

      // Whole line, word for word
      if (record.desc.out_mode != (want.tap ? OUT_TAP : OUT_BEAM) ||
          (!want.tap && record.desc.beams != want.beams)) begin
        fail($sformatf(
             "line %0d: mode %0d with %0d beams, expected %0d with %0d",
             n,
             record.desc.out_mode,
             record.desc.beams,
             want.tap,
             want.beams
             ));
      end
      if (int'(record.desc.sample_count) != want.samples) begin
        fail($sformatf(
             "line %0d: %0d samples, expected %0d", n, record.desc.sample_count, want.samples));
        continue;
      end
      if (record.beats != line_beats(want.tap ? OUT_TAP : OUT_BEAM, want.beams, want.samples)) begin
        fail($sformatf("line %0d: %0d data beats for %0d samples", n, record.beats, want.samples));
      end
      if (!want.grouped && int'(record.desc.overrange_count) != want.overrange) begin
        fail($sformatf(
             "line %0d: overrange count %0d, expected %0d",
             n,
             record.desc.overrange_count,
             want.overrange
             ));
      end
      if (!want.grouped && record.desc.flags[1] != (want.overrange != 0)) begin
        fail($sformatf(
             "line %0d: overrange flag %0b with count %0d", n, record.desc.flags[1], want.overrange
             ));
      end
      for (int k = 0; k < want.lanes.size(); k++) begin
        if (k >= record.words.size() || record.words[k] !== want.lanes[k]) begin
          fail($sformatf(
               "line %0d (trigger %0d) sample %0d lane %0d: 0x%08h, model 0x%08h (%0d beats)",
               n,
               want.trigger,
               k / want.words,
               k % want.words,
               (k < record.words.size()) ? record.words[k] : 'x,
               want.lanes[k],
               record.beats
               ));
          break;
        end
      end
    end

    last_checked_trigger = last_trigger;

    // Descriptors still owed
    if (!truncated) begin
      for (; next < model_lines.size(); next++) begin
        fail($sformatf(
             "expected descriptor of trigger %0d (state %0d cause %0d) never written",
             model_lines[next].trigger,
             model_lines[next].state,
             model_lines[next].cause
             ));
      end
    end

    // Early flags of lines that stand alone
    early_triggers(early);
    foreach (early[t]) if (early[t] && t <= last_trigger) found_events[EVENT_EARLY_TRIGGER] = 1'b1;
    for (int n = first_line; n < lines.size(); n++) begin
      int m = matched[n-first_line];
      if (m < 0 || model_lines[m].grouped || !scan_triggers[model_lines[m].trigger].line) continue;
      if (early[model_lines[m].trigger]) early_lines++;
      if (lines[n].desc.flags[0] != early[model_lines[m].trigger]) begin
        fail($sformatf(
             "line %0d (trigger %0d): early flag %0b, expected %0b",
             n,
             model_lines[m].trigger,
             lines[n].desc.flags[0],
             early[model_lines[m].trigger]
             ));
      end
    end
  endfunction

  // A bus error on the line turns a complete line into an AXI drop, unless an
  // upstream cause comes first. Under heavy backpressure a full FIFO may drop
  // any line that would be complete. Both are written as COMPOUND for the
  // line of a compounding group.
  function automatic bit outcome_allowed(line_record_t record, model_line_t want);
    bit          axi = record.open_error || record.data_error;
    drop_cause_e axi_cause = want.grouped ? DROP_COMPOUND : DROP_AXI;
    drop_cause_e full_cause = want.grouped ? DROP_COMPOUND : DROP_OVERFLOW;
    drop_cause_e ring_cause = want.grouped ? DROP_COMPOUND : DROP_OVERRUN;
    if (record.desc.state == DESC_COMPLETE) return want.state == DESC_COMPLETE && !axi;
    if (record.desc.state != DESC_DROPPED) return 1'b0;
    if (axi && record.desc.cause == axi_cause) return 1'b1;
    if (bus_stress && want.state == DESC_COMPLETE && record.desc.cause == full_cause) return 1'b1;
    if (overrun_allowed(want) && record.desc.cause == ring_cause) return 1'b1;
    return want.state == DESC_DROPPED && record.desc.cause == want.cause;
  endfunction

  // A line fired at the edge of a ring overrun may come out as the model
  // gives it or as an OVERRUN drop, because the model cannot time the front
  // to the sample. DELAY is reported ahead of OVERRUN, so it stays.
  function automatic bit overrun_allowed(model_line_t want);
    drop_cause_e ring_cause = want.grouped ? DROP_COMPOUND : DROP_OVERRUN;
    int          first = want.grouped ? want.trigger - want.members + 1 : want.trigger;
    bit          at_edge = 1'b0;
    for (int t = first; t <= want.trigger; t++) if (overrun_edge.exists(t)) at_edge = 1'b1;
    if (!at_edge) return 1'b0;
    if (want.state == DESC_COMPLETE) return 1'b1;
    return want.cause == ring_cause || want.cause == DROP_WINDOW || want.cause == DROP_ADC;
  endfunction

  // Order, slot and whole-descriptor rules of one record
  function automatic void check_invariants(int n, int first_line);
    line_record_t record = lines[n];
    int unsigned  expected_slot = (n - first_line) % slot_count;
    if (n > first_line && record.desc.seq != desc_seq_t'(lines[n-1].desc.seq + 1)) begin
      fail($sformatf("line %0d: sequence %0d follows %0d", n, record.desc.seq, lines[n-1].desc.seq
           ));
    end
    if (n == first_line && record.desc.seq != 0) begin
      fail($sformatf("first descriptor has sequence %0d", record.desc.seq));
    end
    if (record.slot != expected_slot) begin
      fail($sformatf("line %0d: descriptor in slot %0d, expected %0d", n, record.slot, expected_slot
           ));
    end
    if (record.desc.state == DESC_COMPLETE && !record.had_in_progress) begin
      fail($sformatf("line %0d: complete without an in-progress descriptor", n));
    end
    if (record.desc.state == DESC_DROPPED && record.desc.cause == DROP_NONE) begin
      fail($sformatf("line %0d: dropped with no cause", n));
    end
    if (record.desc.state == DESC_COMPLETE && record.desc.cause != DROP_NONE) begin
      fail($sformatf("line %0d: complete with cause %s", n, record.desc.cause.name()));
    end
    if (record.desc.state != DESC_COMPLETE && record.desc.state != DESC_DROPPED) begin
      fail($sformatf("line %0d: final descriptor in state %0d", n, record.desc.state));
    end
    if (record.desc.reserved != '0) fail($sformatf("line %0d: reserved bits set", n));
    if (record.had_in_progress && (record.opening.seq != record.desc.seq ||
                                   record.opening.index != record.desc.index ||
                                   record.opening.timestamp != record.desc.timestamp ||
                                   record.opening.beams != record.desc.beams ||
                                   record.opening.out_mode != record.desc.out_mode ||
                                   record.opening.members != record.desc.members ||
                                   record.opening.sample_count != 0 ||
                                   record.opening.flags != 0)) begin
      fail($sformatf(
           "line %0d: in-progress %s differs from final %s",
           n,
           descriptor_text(
               record.opening
           ),
           descriptor_text(
               record.desc
           )
           ));
    end
    if (!record.had_in_progress && record.beats != 0) begin
      fail($sformatf("line %0d: data without an in-progress descriptor", n));
    end
    if (record.had_in_progress && record.desc.state == DESC_DROPPED && record.beats > line_beats(
            record.desc.out_mode, record.desc.beams, 65535
        )) begin
      fail($sformatf("line %0d: %0d beats under a drop", n, record.beats));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Whole check
  // --------------------------------------------------------------------------
  function automatic int check_all(int first_write = 0);
    replay(first_write);
    resolve();
    check_lines();
    if (expect_file != "") check_expect_file(expect_file);
    return failures;
  endfunction

  // Lines found in memory, in the format of the expected file
  function automatic void dump_lines(string name);
    int handle = $fopen(name, "w");
    if (handle == 0) begin
      fail($sformatf("cannot write %s", name));
      return;
    end
    foreach (lines[n]) begin
      bit complete = (lines[n].desc.state == DESC_COMPLETE);
      int words = (lines[n].desc.out_mode == OUT_TAP) ? 2 : int'(lines[n].desc.beams);
      int samples = complete ? int'(lines[n].desc.sample_count) : 0;
      $fwrite(handle, "L %0d %0d %0d %0d %0d\n", n, lines[n].desc.state, lines[n].desc.cause,
              samples, words);
      for (int s = 0; s < samples; s++) begin
        for (int w = 0; w < words; w++) begin
          int position = s * words + w;
          logic [31:0] value = (position < lines[n].words.size()) ? lines[n].words[position] : 'x;
          $fwrite(handle, "%08x%s", value, (w == words - 1) ? "\n" : " ");
        end
      end
    end
    $fclose(handle);
  endfunction

  // Signed I and Q of one beam and sample of a line
  function automatic void sample_iq(int n, int beams, int sample, int beam, output int i_value,
                                    output int q_value);
    int position = sample * beams + beam;
    if (position >= lines[n].words.size()) begin
      i_value = 0;
      q_value = 0;
      return;
    end
    i_value = int'($signed(lines[n].words[position][15:0]));
    q_value = int'($signed(lines[n].words[position][31:16]));
  endfunction

  initial begin
    if ($value$plusargs("EXPECT=%s", expect_file))
      $display("SCOREBOARD: expected lines from %s", expect_file);
  end

endmodule
