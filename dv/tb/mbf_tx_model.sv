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

  firing_t         schedule            [$];
  fired_t          fired               [$];
  bit              head_valid_r = 1'b0;
  firing_t         head_r;
  longint unsigned cycle = 0;
  bit              quiet = 1'b0;

  initial begin
    head_r.sample = -1;
    head_r.desc   = '0;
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

  function automatic bit done();
    return schedule.size() == 0 && !head_valid_r;
  endfunction

  function automatic void cancel();
    schedule.delete();
  endfunction

  function automatic void drop_head();
    foreach (schedule[i]) begin
      if (schedule[i].sample == head_r.sample) begin
        schedule.delete(i);
        return;
      end
    end
  endfunction

  assign o_trigger = head_valid_r && i_adc_valid && (i_adc_index == head_r.sample);
  assign o_desc = o_trigger ? head_r.desc : '0;

  // --------------------------------------------------------------------------
  // Head of the schedule
  // --------------------------------------------------------------------------
  always @(posedge i_clk) begin
    cycle++;
    if (o_trigger) begin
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
  end

endmodule
