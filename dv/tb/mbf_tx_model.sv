// ============================================================================
// mbf_tx_model.sv : transmit sequencer model, triggers by sample index
// ============================================================================

module mbf_tx_model
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_adc_valid,
    input  longint                 i_adc_index,
    output logic                   o_trigger,
    output logic   [TX_DESC_W-1:0] o_desc
);

  typedef struct {
    longint sample;
    tx_desc_t desc;
  } firing_t;

  typedef struct {
    longint sample;
    tx_desc_t        desc;
    longint unsigned cycle;
  } fired_t;

  // Firing in cycle offset of the valid gap that ends before sample
  typedef struct {
    longint sample;
    int             offset;
    tx_desc_t       desc;
  } gap_firing_t;

  firing_t         schedule                [$];
  fired_t          fired                   [$];
  bit              head_valid_r = 1'b0;
  firing_t         head_r;
  gap_firing_t     gap_schedule            [$];
  bit              gap_head_valid_r = 1'b0;
  gap_firing_t     gap_head_r;
  int              gap_run_r = 0;
  longint unsigned cycle = 0;
  bit              quiet = 1'b0;
  logic            sample_trigger;
  logic            gap_trigger;

  initial begin
    head_r.sample = -1;
    head_r.desc   = '0;
    gap_head_r    = '{sample: -1, offset: 0, desc: '0};
  end

  // Sorted insert; two firings on one sample are refused
  function automatic void fire_at(longint sample, tx_desc_t desc);
    firing_t firing;
    int      position = schedule.size();
    firing.sample = sample;
    firing.desc   = desc;
    for (int i = 0; i < schedule.size(); i++) begin
      if (schedule[i].sample == sample) $fatal(1, "TX: two triggers on sample %0d", sample);
      if (schedule[i].sample > sample) begin
        position = i;
        break;
      end
    end
    schedule.insert(position, firing);
  endfunction

  // A frame of firings every interval samples, leaving out the ones listed
  function automatic void fire_frame(longint first_sample, longint interval, tx_desc_t descs[$],
                                     int skip[$] = {});
    for (int i = 0; i < descs.size(); i++) begin
      bit skipped = 1'b0;
      foreach (skip[k]) if (skip[k] == i) skipped = 1'b1;
      if (!skipped) fire_at(first_sample + longint'(i) * interval, descs[i]);
    end
  endfunction

  // Gap firings in time order
  function automatic void fire_in_gap(longint sample, int offset, tx_desc_t desc);
    gap_firing_t firing;
    int          position = gap_schedule.size();
    firing.sample = sample;
    firing.offset = offset;
    firing.desc   = desc;
    for (int i = 0; i < gap_schedule.size(); i++) begin
      if (gap_schedule[i].sample == sample && gap_schedule[i].offset == offset)
        $fatal(1, "TX: two triggers in cycle %0d of the gap before sample %0d", offset, sample);
      if (gap_schedule[i].sample > sample ||
          (gap_schedule[i].sample == sample && gap_schedule[i].offset > offset)) begin
        position = i;
        break;
      end
    end
    gap_schedule.insert(position, firing);
  endfunction

  function automatic bit done();
    return schedule.size() == 0 && !head_valid_r && gap_schedule.size() == 0 && !gap_head_valid_r;
  endfunction

  function automatic void cancel();
    schedule.delete();
    gap_schedule.delete();
  endfunction

  function automatic void drop_head();
    foreach (schedule[i]) begin
      if (schedule[i].sample == head_r.sample) begin
        schedule.delete(i);
        return;
      end
    end
  endfunction

  function automatic void drop_gap_head();
    foreach (gap_schedule[i]) begin
      if (gap_schedule[i].sample == gap_head_r.sample && gap_schedule[i].offset == gap_head_r.offset)
      begin
        gap_schedule.delete(i);
        return;
      end
    end
  endfunction

  // While valid is low the ADC index holds the last sample presented
  assign sample_trigger = head_valid_r && i_adc_valid && (i_adc_index == head_r.sample);
  assign gap_trigger = gap_head_valid_r && !i_adc_valid && (i_adc_index == gap_head_r.sample - 1)
      && (gap_run_r == gap_head_r.offset);
  assign o_trigger = sample_trigger || gap_trigger;
  assign o_desc = sample_trigger ? head_r.desc : (gap_trigger ? gap_head_r.desc : '0);

  // --------------------------------------------------------------------------
  // Head of the schedule
  // --------------------------------------------------------------------------
  always @(posedge i_clk) begin
    cycle++;
    if (gap_trigger) begin
      fired_t entry;
      entry.sample = gap_head_r.sample;
      entry.desc   = gap_head_r.desc;
      entry.cycle  = cycle;
      fired.push_back(entry);
      if (!quiet)
        $display(
            "%t TX trigger desc=%0d in cycle %0d of the gap before sample %0d",
            $time,
            gap_head_r.desc,
            gap_head_r.offset,
            gap_head_r.sample
        );
      drop_gap_head();
    end else if (gap_head_valid_r && i_adc_valid && i_adc_index >= gap_head_r.sample) begin
      tb_error($sformatf(
               "TX: no cycle %0d in the gap before sample %0d", gap_head_r.offset, gap_head_r.sample
               ));
      drop_gap_head();
    end
    gap_run_r <= i_adc_valid ? 0 : gap_run_r + 1;

    if (sample_trigger) begin
      fired_t entry;
      entry.sample = head_r.sample;
      entry.desc   = head_r.desc;
      entry.cycle  = cycle;
      fired.push_back(entry);
      if (!quiet)
        $display("%t TX trigger desc=%0d at sample %0d", $time, head_r.desc, head_r.sample);
      drop_head();
    end else if (head_valid_r && i_adc_valid && i_adc_index > head_r.sample) begin
      tb_error($sformatf("TX: trigger for sample %0d was scheduled too late", head_r.sample));
      drop_head();
    end

    if (schedule.size() > 0) begin
      head_valid_r <= 1'b1;
      head_r <= schedule[0];
    end else begin
      head_valid_r <= 1'b0;
    end
    if (gap_schedule.size() > 0) begin
      gap_head_valid_r <= 1'b1;
      gap_head_r <= gap_schedule[0];
    end else begin
      gap_head_valid_r <= 1'b0;
    end
  end

endmodule
