// ============================================================================
// tb_mbf_lctx_checker.sv : random run of the context store properties
// ============================================================================

`timescale 1ns / 1ps

module tb_mbf_lctx_checker;
  import mbf_pkg::*;

  localparam int SOURCES = 7;
  localparam int RELEASES = 2;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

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
  ) u_dut (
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

  // One checker per tag, so that every tag is watched
  for (genvar t = 0; t < LINE_TAGS; t++) begin : g_check
    mbf_lctx_checker #(
        .EVENT_SOURCES  (SOURCES),
        .RELEASE_SOURCES(RELEASES)
    ) u_check (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_watch_tag    (line_tag_t'(t)),
        .i_free_valid   (free_valid),
        .i_free_tag     (free_tag),
        .i_alloc        (alloc),
        .i_alloc_ctx    (alloc_ctx),
        .i_cfg_we       (cfg_we),
        .i_cfg_tag      (cfg_tag),
        .i_cfg          (cfg),
        .i_event        (events),
        .i_release_valid(release_valid),
        .i_release_tag  (release_tag),
        .i_tag_busy     (tag_busy),
        .i_line_ctx     (line_ctx),
        .i_line_cfg     (line_cfg),
        .i_line_status  (line_status)
    );
  end

  // --------------------------------------------------------------------------
  // Stimulus from the owners' side
  // --------------------------------------------------------------------------
  logic [LINE_TAGS-1:0] held;
  int                   allocations = 0;
  int                   full_cycles = 0;
  int                   saturations = 0;
  int                   late_causes = 0;
  int                   cycle;

  function automatic line_tag_t pick_held(logic [LINE_TAGS-1:0] from);
    int start;
    start = $urandom_range(LINE_TAGS - 1);
    for (int k = 0; k < LINE_TAGS; k++) begin
      if (from[(start+k)%LINE_TAGS]) begin
        return line_tag_t'((start + k) % LINE_TAGS);
      end
    end
    return '0;
  endfunction

  task automatic drive_idle();
    alloc         <= 1'b0;
    alloc_ctx     <= '0;
    cfg_we        <= 1'b0;
    cfg_tag       <= '0;
    cfg           <= '0;
    events        <= '0;
    release_valid <= '0;
    release_tag   <= '0;
  endtask

  task automatic drive_random(int release_percent);
    logic        [LINE_TAGS-1:0] left;
    line_ctx_t                   ctx;
    line_event_t                 event_word;

    ctx = {$urandom, $urandom, $urandom, $urandom};
    ctx.cause = drop_cause_e'(($urandom_range(3) == 0) ? $urandom_range(10) : 0);
    alloc     <= free_valid && ($urandom_range(99) < 40);
    alloc_ctx <= ctx;

    cfg_we    <= 1'b0;
    cfg_tag   <= '0;
    cfg       <= {$urandom, $urandom};
    if ((held != '0) && ($urandom_range(3) == 0)) begin
      cfg_we  <= 1'b1;
      cfg_tag <= pick_held(held);
    end

    for (int s = 0; s < SOURCES; s++) begin
      event_word = '0;
      if ((held != '0) && ($urandom_range(4) == 0)) begin
        event_word.valid = 1'b1;
        event_word.tag = pick_held(held);
        event_word.cause = drop_cause_e'(($urandom_range(2) == 0) ? $urandom_range(1, 10) : 0);
        event_word.flags = line_flags_t'($urandom);
        event_word.overrange_count = ($urandom_range(7) == 0) ? 16'(40000 + $urandom_range(25535)) :
            16'($urandom_range(3));
      end
      events[s] <= event_word;
    end

    left = held;
    for (int r = 0; r < RELEASES; r++) begin
      release_valid[r] <= 1'b0;
      release_tag[r]   <= line_tag_t'($urandom);
      if ((left != '0) && ($urandom_range(99) < release_percent)) begin
        line_tag_t tag;
        tag = pick_held(left);
        left[tag] = 1'b0;
        release_valid[r] <= 1'b1;
        release_tag[r]   <= tag;
      end
    end
  endtask

  // Owners' own view of the held tags, updated at each edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      logic [LINE_TAGS-1:0] next;
      next = held;
      for (int r = 0; r < RELEASES; r++) begin
        if (release_valid[r]) begin
          next[release_tag[r]] = 1'b0;
        end
      end
      if (alloc && free_valid) begin
        next[free_tag] = 1'b1;
      end
      held <= next;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      allocations += int'(alloc);
      full_cycles += int'(!free_valid);
      for (int t = 0; t < LINE_TAGS; t++) begin
        saturations += int'(tag_busy[t] && (line_status[t].overrange_count == '1));
      end
      for (int s = 0; s < SOURCES; s++) begin
        late_causes += int'(events[s].valid && (events[s].cause != DROP_NONE)
            && (line_status[events[s].tag].cause != DROP_NONE));
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Inputs change at the falling edge, after the owners' view is updated
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ((cycle % 5000) == 4999) begin
        rst_n <= 1'b0;
        drive_idle();
        @(negedge clk);
        rst_n <= 1'b1;
      end else begin
        // Phases with few and with many releases reach an empty and a full store
        drive_random(((cycle / 2000) % 2 == 0) ? 10 : 60);
      end
    end
    @(negedge clk);
    drive_idle();
    repeat (4) @(posedge clk);

    $display("allocations %0d, cycles with no free tag %0d, saturated counts %0d, late causes %0d",
             allocations, full_cycles, saturations, late_causes);
    if ((allocations < 1000) || (full_cycles == 0) || (saturations == 0) || (late_causes == 0)) begin
      $display("FAIL tb_mbf_lctx_checker stimulus missed a case");
      $fatal(1);
    end
    $display("PASS tb_mbf_lctx_checker");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("FAIL tb_mbf_lctx_checker watchdog");
    $fatal(1);
  end

endmodule
