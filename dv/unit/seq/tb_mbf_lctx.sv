// ============================================================================
// tb_mbf_lctx.sv : line context store unit test
// ============================================================================

`timescale 1ns / 1ps

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_lctx;
  import mbf_pkg::*;

  localparam int SOURCES = 5;
  localparam int RELEASES = 2;
  localparam int CYCLES = 40000;
  localparam int COUNT_MAX = 65535;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         free_valid;
  line_tag_t                    free_tag;
  logic                         alloc;
  line_ctx_t                    alloc_ctx;
  logic                         cfg_we;
  line_tag_t                    cfg_tag;
  line_cfg_t                    cfg;
  line_event_t  [  SOURCES-1:0] events;
  logic         [ RELEASES-1:0] release_valid;
  line_tag_t    [ RELEASES-1:0] release_tag;
  logic         [LINE_TAGS-1:0] tag_busy;
  line_ctx_t    [LINE_TAGS-1:0] line_ctx;
  line_cfg_t    [LINE_TAGS-1:0] line_cfg;
  line_status_t [LINE_TAGS-1:0] line_status;

  always #5 clk = ~clk;

  mbf_lctx #(
      .EVENT_SOURCES  (SOURCES),
      .RELEASE_SOURCES(RELEASES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_free_valid   (free_valid),
      .o_free_tag     (free_tag),
      .i_alloc        (alloc),
      .i_alloc_ctx    (alloc_ctx),
      .i_cfg_we       (cfg_we),
      .i_cfg_tag      (cfg_tag),
      .i_cfg          (cfg),
      .i_event        (events),
      .i_release_valid(release_valid),
      .i_release_tag  (release_tag),
      .o_tag_busy     (tag_busy),
      .o_line_ctx     (line_ctx),
      .o_line_cfg     (line_cfg),
      .o_line_status  (line_status)
  );

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %0t %s", $time, message);
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  bit          m_busy            [LINE_TAGS];
  line_ctx_t   m_ctx             [LINE_TAGS];
  line_cfg_t   m_cfg             [LINE_TAGS];
  bit          m_cfg_valid       [LINE_TAGS];
  drop_cause_e m_cause           [LINE_TAGS];
  line_flags_t m_flags           [LINE_TAGS];
  int          m_count           [LINE_TAGS];
  int          m_newest;
  int          saturations = 0;
  int          second_causes = 0;

  function automatic int lowest_free();
    for (int t = 0; t < LINE_TAGS; t++) if (!m_busy[t]) return t;
    return -1;
  endfunction

  function automatic line_ctx_t random_ctx();
    line_ctx_t c;
    c                  = '0;
    c.seq              = seq_num_t'($urandom);
    c.index            = line_index_t'($urandom);
    c.tx_desc          = tx_desc_t'($urandom);
    c.timestamp        = $urandom;
    c.banks            = bank_set_t'($urandom);
    c.cause            = ($urandom_range(0, 3) == 0) ? DROP_SEQUENCE : DROP_NONE;
    c.rejects          = '0;
    c.reject_timestamp = '0;
    c.reject_index     = '0;
    c.adc_gaps         = 8'($urandom);
    c.place            = group_place_t'({$urandom, $urandom});
    c.group_skip       = '0;
    return c;
  endfunction

  task automatic check_outputs();
    int expected_free = lowest_free();
    if (free_valid !== (expected_free >= 0)) fail("free_valid");
    if ((expected_free >= 0) && (free_tag !== line_tag_t'(expected_free))) begin
      fail($sformatf("free tag %0d, expected %0d", free_tag, expected_free));
    end
    for (int t = 0; t < LINE_TAGS; t++) begin
      if (tag_busy[t] !== m_busy[t]) fail($sformatf("busy of tag %0d", t));
      if (!m_busy[t]) continue;
      if (line_ctx[t] !== m_ctx[t]) fail($sformatf("context of tag %0d", t));
      if (m_cfg_valid[t] && (line_cfg[t] !== m_cfg[t])) fail($sformatf("settings of tag %0d", t));
      if (line_status[t].cause !== m_cause[t]) begin
        fail(
            $sformatf(
            "cause of tag %0d is %s, expected %s", t, line_status[t].cause.name(), m_cause[t].name()
            ));
      end
      if (line_status[t].flags !== m_flags[t]) fail($sformatf("flags of tag %0d", t));
      if (line_status[t].overrange_count !== 16'(m_count[t])) begin
        fail($sformatf(
             "count of tag %0d is %0d, expected %0d", t, line_status[t].overrange_count, m_count[t]
             ));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus, driven and modelled at the falling edge
  // --------------------------------------------------------------------------
  task automatic step(int alloc_pct, int event_pct, int release_pct);
    @(negedge clk);
    step_inputs(alloc_pct, event_pct, release_pct);
  endtask

  task automatic step_inputs(int alloc_pct, int event_pct, int release_pct);
    int        free;
    line_ctx_t new_ctx;
    bit        released[LINE_TAGS];

    check_outputs();

    // Allocation, or a reject update of the newest line
    free  = lowest_free();
    alloc = (free >= 0) && ($urandom_range(0, 99) < alloc_pct);
    if (alloc) begin
      new_ctx   = random_ctx();
      alloc_ctx = new_ctx;
    end else begin
      alloc_ctx                  = random_ctx();
      alloc_ctx.rejects          = 8'($urandom);
      alloc_ctx.reject_timestamp = $urandom;
      alloc_ctx.reject_index     = line_index_t'($urandom);
      alloc_ctx.group_skip       = 4'($urandom);
    end

    // Settings write
    cfg_we = 1'b0;
    for (int tries = 0; tries < 4; tries++) begin
      int t = $urandom_range(0, LINE_TAGS - 1);
      if (m_busy[t] && ($urandom_range(0, 3) == 0)) begin
        cfg_we  = 1'b1;
        cfg_tag = line_tag_t'(t);
        cfg     = line_cfg_t'({$urandom, $urandom});
        break;
      end
    end

    // Events from every source, often to one tag
    for (int s = 0; s < SOURCES; s++) begin
      int t = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, LINE_TAGS - 1);
      events[s] = '0;
      if (m_busy[t] && ($urandom_range(0, 99) < event_pct)) begin
        events[s].valid = 1'b1;
        events[s].tag = line_tag_t'(t);
        events[s].cause = ($urandom_range(0, 2) == 0) ? drop_cause_e'($urandom_range(1, 10)) :
            DROP_NONE;
        events[s].flags = line_flags_t'($urandom_range(0, 15) & $urandom_range(0, 15));
        events[s].overrange_count = ($urandom_range(0, 199) == 0) ? 16'($urandom) :
            16'($urandom_range(0, 20));
      end
    end

    // Releases of distinct busy tags
    foreach (released[t]) released[t] = 1'b0;
    release_valid = '0;
    for (int r = 0; r < RELEASES; r++) begin
      int t = $urandom_range(0, LINE_TAGS - 1);
      if (m_busy[t] && !released[t] && ($urandom_range(0, 99) < release_pct)) begin
        release_valid[r] = 1'b1;
        release_tag[r]   = line_tag_t'(t);
        released[t]      = 1'b1;
      end
    end

    // Model of the coming clock edge
    for (int t = 0; t < LINE_TAGS; t++) begin
      int sum = m_count[t];
      bit hit = 1'b0;
      for (int s = 0; s < SOURCES; s++) begin
        if (events[s].valid && (events[s].tag == line_tag_t'(t))) begin
          hit = 1'b1;
          if (m_cause[t] == DROP_NONE) m_cause[t] = events[s].cause;
          else if (events[s].cause != DROP_NONE) second_causes++;
          m_flags[t] = m_flags[t] | events[s].flags;
          sum += events[s].overrange_count;
        end
      end
      if (sum > COUNT_MAX) begin
        sum = COUNT_MAX;
        saturations++;
      end
      if (hit) m_count[t] = sum;
    end
    if (cfg_we) begin
      m_cfg[cfg_tag]       = cfg;
      m_cfg_valid[cfg_tag] = 1'b1;
    end
    if (!alloc && (m_newest >= 0) && m_busy[m_newest]) begin
      m_ctx[m_newest].rejects          = alloc_ctx.rejects;
      m_ctx[m_newest].reject_timestamp = alloc_ctx.reject_timestamp;
      m_ctx[m_newest].reject_index     = alloc_ctx.reject_index;
      m_ctx[m_newest].group_skip       = alloc_ctx.group_skip;
    end
    for (int t = 0; t < LINE_TAGS; t++) if (released[t]) m_busy[t] = 1'b0;
    if (alloc) begin
      m_busy[free]      = 1'b1;
      m_ctx[free]       = new_ctx;
      m_cfg_valid[free] = 1'b0;
      m_cause[free]     = new_ctx.cause;
      m_flags[free]     = '0;
      m_count[free]     = 0;
      m_newest          = free;
    end
  endtask

  // Drives one cycle of a BUSY run into the newest line (no allocation)
  task automatic run_cycle(int rejects, bit release_newest);
    @(negedge clk);
    check_outputs();
    alloc                      = 1'b0;
    alloc_ctx                  = random_ctx();
    alloc_ctx.rejects          = 8'(rejects);
    alloc_ctx.reject_timestamp = 32'(1000 + rejects);
    alloc_ctx.reject_index     = line_index_t'(rejects);
    alloc_ctx.group_skip       = 4'(rejects);
    cfg_we                     = 1'b0;
    events                     = '0;
    release_valid              = '0;
    if (release_newest) begin
      release_valid[1] = 1'b1;
      release_tag[1]   = line_tag_t'(m_newest);
    end
    if ((m_newest >= 0) && m_busy[m_newest]) begin
      m_ctx[m_newest].rejects          = alloc_ctx.rejects;
      m_ctx[m_newest].reject_timestamp = alloc_ctx.reject_timestamp;
      m_ctx[m_newest].reject_index     = alloc_ctx.reject_index;
      m_ctx[m_newest].group_skip       = alloc_ctx.group_skip;
    end
    if (release_newest) m_busy[m_newest] = 1'b0;
  endtask

  task automatic newest_freed_run();
    int        freed;
    int        again;
    line_ctx_t frozen;
    // Release everything, then allocate four lines
    for (int n = 0; n < 40; n++) step(0, 0, 100);
    for (int n = 0; n < 4; n++) step(100, 0, 0);
    freed = m_newest;

    // Run on the newest line, freed in the middle of the run
    for (int r = 1; r <= 6; r++) run_cycle(r, r == 4);
    frozen = m_ctx[freed];
    for (int r = 7; r <= 20; r++) run_cycle(r, 1'b0);
    if (m_busy[freed]) fail("freed tag still busy in the model");

    // The freed tag is the lowest free one, so the next line takes it
    @(negedge clk);
    check_outputs();
    if (free_tag !== line_tag_t'(freed)) fail($sformatf("tag %0d not offered again", freed));
    step_inputs(100, 0, 0);
    again = m_newest;
    if (again != freed) fail("the freed tag was not reallocated");
    @(negedge clk);
    check_outputs();
    if (line_ctx[again].rejects !== m_ctx[again].rejects
        || line_ctx[again].group_skip !== m_ctx[again].group_skip)
      fail("run of the freed line reached the new line on its tag");
    if (m_ctx[again].rejects != 0) fail("new line does not start without a run");
    if (frozen.rejects != 8'd4) fail("run stopped at the wrong count");
    step_inputs(0, 0, 0);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n         = 1'b0;
    alloc         = 1'b0;
    alloc_ctx     = '0;
    cfg_we        = 1'b0;
    cfg_tag       = '0;
    cfg           = '0;
    events        = '0;
    release_valid = '0;
    release_tag   = '0;
    m_newest      = -1;
    foreach (m_busy[t]) m_busy[t] = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill, churn with events, drain, then random load
    for (int n = 0; n < 40; n++) step(100, 0, 0);
    for (int n = 0; n < CYCLES / 2; n++) step(20, 60, 5);
    for (int n = 0; n < 200; n++) step(0, 20, 60);
    for (int n = 0; n < CYCLES / 2; n++) step($urandom_range(0, 100), 30, 20);

    // The newest tag is freed while a BUSY run is still being counted. The
    // run stops reaching it, no other tag sees the run, and the next line on
    // that tag starts with the context of its own allocation.
    newest_freed_run();

    // Reset in mid-traffic and an allocation in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    alloc = 1'b0;
    events = '0;
    cfg_we = 1'b0;
    release_valid = '0;
    @(negedge clk);
    if (tag_busy !== '0) fail("tags busy after reset");
    rst_n = 1'b1;
    foreach (m_busy[t]) m_busy[t] = 1'b0;
    m_newest = -1;
    step_inputs(100, 0, 0);
    if (!alloc) fail("no allocation in the first cycle after reset");
    for (int n = 0; n < 50; n++) step(50, 30, 10);

    @(negedge clk);
    $display("INFO tb_mbf_lctx saturations %0d second causes %0d", saturations, second_causes);
    if ((saturations == 0) || (second_causes == 0)) fail("saturation or cause order not reached");
    if (errors != 0) begin
      $display("FAIL tb_mbf_lctx %0d errors", errors);
      $fatal(1, "tb_mbf_lctx failed");
    end
    $display("PASS tb_mbf_lctx");
    $finish;
  end

endmodule
/*verilator coverage_on*/
