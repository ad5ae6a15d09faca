// ============================================================================
// tb_mbf_seq.sv : scan sequencer, context store and bank unit test
// ============================================================================

`timescale 1ns / 1ps

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_seq #(
    parameter bit HAS_OPTIONS = 1'b1
);
  import mbf_pkg::*;

  localparam int CYCLE_LIMIT = 2000000;
  localparam int RANDOM_FIRINGS = 1500;
  localparam int TABLE_ENTRIES = 16;
  localparam int DECIDE_CYCLES = 10;
  localparam int FIRING_INTERVAL = 17;
  localparam int LOAD_ROUNDS = 4;
  localparam int LOAD_WRITES = 160;
  localparam int INTAKE_WAIT = 40;

  // --------------------------------------------------------------------------
  // DUT: register file, sequencer and context store as the top connects them
  // --------------------------------------------------------------------------
  logic                                             clk = 1'b0;
  logic                                             rst_n;
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic         [ APB_ADDR_W-1:0]                   paddr;
  logic         [           31:0]                   pwdata;
  logic         [            3:0]                   pstrb;
  logic         [           31:0]                   prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             irq;
  regs_cfg_t                                        cfg;
  logic                                             lt_gnt;
  logic                                             lt_rvalid;
  logic         [           63:0]                   lt_rdata;
  logic                                             geo_gnt;
  logic                                             geo_rvalid;
  element_t                                         geo_rdata;
  scale_t       [            1:0]                   geo_scale;
  apod_weight_t [            1:0][APOD_ENTRIES-1:0] apod_table;
  filter_bank_t [            1:0]                   filter_bank;
  logic         [  LINE_TAGS-1:0]                   tag_busy;
  line_ctx_t    [  LINE_TAGS-1:0]                   line_ctx;
  line_cfg_t    [  LINE_TAGS-1:0]                   line_cfg;
  line_status_t [  LINE_TAGS-1:0]                   line_status;
  timestamp_t                                       sample_count;
  logic         [GAP_COUNT_W-1:0]                   gap_count;
  logic                                             adc_valid;
  logic                                             seq_lt_req;
  logic                                             seq_lt_gnt;
  logic                                             seq_yield;
  logic                                             setup_read;
  line_index_t                                      seq_lt_index;
  logic         [            1:0][            63:0] seq_lt_rdata;
  logic                                             seq_lt_written;
  line_index_t                                      seq_lt_written_index;
  logic         [            1:0][            63:0] seq_entry0;
  bank_set_t                                        bank_active;
  bank_set_t                                        swap_pending;
  bank_set_t                                        swap_frame;
  bank_set_t                                        swap_apply;
  logic                                             walk_we;
  line_index_t                                      walk_wdata;
  line_index_t                                      walk_pos;
  logic                                             early_trigger;
  logic                                             trigger_lost;
  logic         [            2:0]                   queue_count;
  logic         [            2:0]                   options;
  logic                                            trigger_waiting;
  logic                                             tx_trigger;
  tx_desc_t                                         tx_desc;
  logic                                             req_valid;
  line_req_t                                        req;
  logic                                             req_ready;
  logic                                             free_valid;
  line_tag_t                                        free_tag;
  logic                                             alloc;
  line_ctx_t                                        alloc_ctx;
  line_event_t                                      seq_event;
  line_event_t  [            1:0]                   events;
  logic         [            1:0]                   release_valid;
  line_tag_t    [            1:0]                   release_tag;

  always #5 clk = ~clk;

  mbf_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .i_lt_req        (setup_read),
      .i_lt_bank       (1'b0),
      .i_lt_index      ('0),
      .i_lt_word       ('0),
      .o_lt_gnt        (lt_gnt),
      .o_lt_rvalid     (lt_rvalid),
      .o_lt_rdata      (lt_rdata),
      .i_geo_req       (1'b0),
      .i_geo_bank      (1'b0),
      .i_geo_element   ('0),
      .o_geo_gnt       (geo_gnt),
      .o_geo_rvalid    (geo_rvalid),
      .o_geo_rdata     (geo_rdata),
      .o_geo_scale     (geo_scale),
      .o_apod_table    (apod_table),
      .o_filter_bank   (filter_bank),
      .i_desc_event    ('0),
      .i_tag_busy      (tag_busy),
      .i_line_ctx      (line_ctx),
      .i_sample_count  (sample_count),
      .i_seq_lt_req    (seq_lt_req),
      .i_seq_lt_index  (seq_lt_index),
      .o_seq_lt_gnt    (seq_lt_gnt),
      .o_seq_yield     (seq_yield),
      .o_seq_lt_rdata  (seq_lt_rdata),
      .o_seq_lt_written      (seq_lt_written),
      .o_seq_lt_written_index(seq_lt_written_index),
      .o_seq_entry0          (seq_entry0),
      .o_bank_active   (bank_active),
      .o_swap_pending  (swap_pending),
      .o_swap_frame    (swap_frame),
      .i_swap_apply    (swap_apply),
      .o_walk_we       (walk_we),
      .o_walk_wdata    (walk_wdata),
      .i_walk_pos      (walk_pos),
      .i_early_trigger (early_trigger),
      .i_trigger_lost  (trigger_lost),
      .i_restart_skipped(1'b0),
      .i_queue_count   (queue_count),
      .i_options       (options),
      .i_trigger_waiting(trigger_waiting)
  );

  mbf_seq #(
      .HAS_COMPOUND(HAS_OPTIONS),
      .HAS_TAP     (HAS_OPTIONS),
      .HAS_WAVE_TX (HAS_OPTIONS)
  ) u_seq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_tx_trigger    (tx_trigger),
      .i_tx_desc       (tx_desc),
      .i_sample_count  (sample_count),
      .i_gap_count     (gap_count),
      .i_adc_valid     (adc_valid),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_free_valid    (free_valid),
      .i_free_tag      (free_tag),
      .o_alloc         (alloc),
      .o_alloc_ctx     (alloc_ctx),
      .o_event         (seq_event),
      .o_seq_lt_req    (seq_lt_req),
      .o_seq_lt_index  (seq_lt_index),
      .i_seq_lt_gnt    (seq_lt_gnt),
      .i_seq_yield     (seq_yield),
      .i_seq_lt_rdata  (seq_lt_rdata),
      .i_seq_lt_written      (seq_lt_written),
      .i_seq_lt_written_index(seq_lt_written_index),
      .i_seq_entry0          (seq_entry0),
      .i_bank_active   (bank_active),
      .i_swap_pending  (swap_pending),
      .i_swap_frame    (swap_frame),
      .o_swap_apply    (swap_apply),
      .i_walk_we       (walk_we),
      .i_walk_wdata    (walk_wdata),
      .o_walk_pos      (walk_pos),
      .o_early_trigger (early_trigger),
      .o_trigger_lost  (trigger_lost),
      .o_queue_count   (queue_count),
      .o_options       (options),
      .o_trigger_waiting(trigger_waiting)
  );

  assign events[0] = seq_event;
  assign events[1] = '0;

  mbf_lctx #(
      .EVENT_SOURCES  (2),
      .RELEASE_SOURCES(2)
  ) u_lctx (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_free_valid   (free_valid),
      .o_free_tag     (free_tag),
      .i_alloc        (alloc),
      .i_alloc_ctx    (alloc_ctx),
      .i_cfg_we       (1'b0),
      .i_cfg_tag      ('0),
      .i_cfg          ('0),
      .i_event        (events),
      .i_release_valid(release_valid),
      .i_release_tag  (release_tag),
      .o_tag_busy     (tag_busy),
      .o_line_ctx     (line_ctx),
      .o_line_cfg     (line_cfg),
      .o_line_status  (line_status)
  );

  // --------------------------------------------------------------------------
  // Watchdog and failures
  // --------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_mbf_seq watchdog");
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %0t %s", $time, message);
  endfunction

  always @(posedge clk) sample_count <= rst_n ? sample_count + 32'd1 : 32'd1000;

  // --------------------------------------------------------------------------
  // Line-table word 0 as the document lays it out
  // --------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int desc;
    int model;
    int beams_minus_one;
    int decim_minus_one;
    bit tap;
    int members_minus_one;
    int member;
    int length;
    int depth_step;
  } entry_t;

  function automatic logic [63:0] encode(entry_t e);
    logic [63:0] w;
    w        = '0;
    w[0]     = e.valid;
    w[8:1]   = 8'(e.desc);
    w[10:9]  = 2'(e.model);
    w[12:11] = 2'(e.beams_minus_one);
    w[16:13] = 4'(e.decim_minus_one);
    w[17]    = e.tap;
    w[21:18] = 4'(e.members_minus_one);
    w[25:22] = 4'(e.member);
    w[33:26] = 8'h80;
    w[49:34] = 16'(e.length);
    w[63:50] = 14'(e.depth_step);
    return w;
  endfunction

  function automatic entry_t plain(int desc, int length = 2000);
    entry_t e;
    e.valid             = 1'b1;
    e.desc              = desc;
    e.model             = 0;
    e.beams_minus_one   = 3;
    e.decim_minus_one   = 1;
    e.tap               = 1'b0;
    e.members_minus_one = 0;
    e.member            = 0;
    e.length            = length;
    e.depth_step        = 'h2000;
    return e;
  endfunction

  function automatic bit config_bad(entry_t e);
    bit beam = !e.tap;
    if (!e.valid) return 1;
    if (e.model == 3) return 1;
    if (!HAS_OPTIONS && ((e.model != 0) || e.tap || (e.members_minus_one != 0))) return 1;
    if (e.length == 0) return 1;
    if (beam && (e.beams_minus_one >= 2) && (e.decim_minus_one == 0)) return 1;
    if (beam && (e.members_minus_one != 0) && (e.length > 4096 * (e.decim_minus_one + 1))) return 1;
    if (beam && (e.depth_step < 'h2000)) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  entry_t       table_model         [           2] [TABLE_ENTRIES];
  int           m_walk;
  int           m_frame_len;
  int           m_seq;
  bit           m_enable;
  bank_set_t    m_active;
  bank_set_t    m_pending;
  bank_set_t    m_frame;
  bit           m_busy              [   LINE_TAGS];
  line_req_t    m_queue             [           $];
  line_ctx_t    m_alloc_expected    [           $];
  bit           m_early_expected    [           $];
  bit           m_prev_valid;
  longint       m_prev_ts;
  int           m_prev_len;
  bit           m_tail_valid;
  int           m_tail_tag;
  int           m_tail_rejects;
  timestamp_t   m_tail_reject_ts;
  int           m_tail_reject_index;
  group_place_t m_tail_place;
  int           m_tail_skip;
  bit           m_tail_skip_open;
  bit           m_tail_item;
  int           m_item_count;
  int           m_own_count;
  timestamp_t   m_own_ts;
  int           m_own_index;
  int           m_own_gaps;
  int           m_run_items;
  int           m_carries;
  int           m_skips;
  int           m_early_count;
  int           m_busy_count;
  int           m_token_count       [drop_cause_e];
  bit           m_tag_early         [   LINE_TAGS];

  function automatic int lowest_free();
    for (int t = 0; t < LINE_TAGS; t++) if (!m_busy[t]) return t;
    return -1;
  endfunction

  function automatic group_place_t place_of(entry_t e);
    group_place_t place;
    place.valid = HAS_OPTIONS && !e.tap && (e.members_minus_one != 0);
    place.members_minus_one = 4'(e.members_minus_one);
    place.member = 4'(e.member);
    place.length = 16'(e.length);
    place.decim_minus_one = 4'(e.decim_minus_one);
    return place;
  endfunction

  // Place that follows member m of the newest line's group after s places
  function automatic bit follows(group_place_t place, group_place_t previous, int skip);
    return place.valid && previous.valid
        && (place.members_minus_one == previous.members_minus_one)
        && (place.length == previous.length)
        && (place.decim_minus_one == previous.decim_minus_one)
        && (int'(place.member) == int'(previous.member) + skip + 1);
  endfunction

  function automatic void model_trigger(int desc, timestamp_t ts, int gaps);
    int           p;
    entry_t       wa;
    entry_t       w;
    entry_t       z;
    entry_t       used;
    bit           line_boundary;
    bank_set_t    apply;
    bank_set_t    banks;
    int           index;
    drop_cause_e  cause;
    int           tag;
    line_ctx_t    ctx;
    line_req_t    r;
    group_place_t place;
    bit           tail_open;

    p = m_walk;
    wa = table_model[m_active[TABLE_LINE]][p];
    line_boundary = (wa.members_minus_one == 0) || (wa.member == 0);
    for (int t = 0; t < NUM_TABLES; t++) begin
      apply[t] = m_pending[t] && ((m_frame[t] ? (p == 0) : line_boundary) || !m_enable);
    end
    banks = m_active ^ apply;
    w = table_model[banks[TABLE_LINE]][p];
    z = table_model[banks[TABLE_LINE]][0];
    if ((p != 0) && (desc == z.desc) && (w.desc != z.desc)) begin
      index = 0;
      used  = z;
      cause = config_bad(z) ? DROP_CONFIG : DROP_NONE;
    end else if (desc != w.desc) begin
      index = p;
      used  = w;
      cause = DROP_SEQUENCE;
    end else if ((p != 0) && (w.desc == z.desc)) begin
      index = p;
      used  = w;
      cause = DROP_CONFIG;
    end else begin
      index = p;
      used  = w;
      cause = config_bad(w) ? DROP_CONFIG : DROP_NONE;
    end
    m_walk = (index + 1 >= m_frame_len) ? 0 : index + 1;
    m_active = m_active ^ apply;
    m_pending = m_pending & ~apply;

    place = place_of(used);
    tail_open = m_tail_place.valid
        && (int'(m_tail_place.member) + m_tail_skip != int'(m_tail_place.members_minus_one));
    tag = lowest_free();
    if ((tag >= 0) && (m_queue.size() < 4)) begin
      bit early;
      bit carry;
      carry         = tail_open && follows(place, m_tail_place, m_tail_skip);
      m_busy[tag]   = 1'b1;
      ctx           = '0;
      ctx.seq       = seq_num_t'(m_seq);
      ctx.index     = line_index_t'(index);
      ctx.tx_desc   = tx_desc_t'(desc);
      ctx.timestamp = ts;
      ctx.banks     = banks;
      ctx.cause     = cause;
      ctx.adc_gaps  = GAP_COUNT_W'(gaps);
      ctx.place     = place;
      if (carry) begin
        ctx.rejects          = REJECT_COUNT_W'(m_tail_rejects);
        ctx.reject_timestamp = m_tail_reject_ts;
        ctx.reject_index     = line_index_t'(m_tail_reject_index);
        if (m_tail_rejects != 0) m_carries++;
      end else begin
        m_tail_rejects      = 0;
        m_tail_reject_ts    = '0;
        m_tail_reject_index = 0;
      end
      m_seq++;
      r.tag       = line_tag_t'(tag);
      r.index     = line_index_t'(index);
      r.banks     = banks;
      r.timestamp = ts;
      r.adc_gaps  = GAP_COUNT_W'(gaps);
      r.token     = (cause != DROP_NONE);
      m_queue.push_back(r);
      m_alloc_expected.push_back(ctx);
      early = 1'b0;
      if (cause == DROP_NONE) begin
        early = m_prev_valid && ((longint'(ts) - m_prev_ts) < ((m_prev_len + 16 > 144) ? longint'(m_prev_len + 16) : 144));
        m_prev_valid = 1'b1;
        m_prev_ts = ts;
        m_prev_len = used.length;
      end else begin
        m_token_count[cause]++;
      end
      m_tag_early[tag] = early;
      if (early) m_early_count++;
      m_tail_valid     = 1'b1;
      m_tail_tag       = tag;
      m_tail_place     = place;
      m_tail_skip      = 0;
      m_tail_skip_open = 1'b1;
      m_tail_item      = 1'b0;
    end else if ((m_own_count != 0) || (m_queue.size() == 0)) begin
      // Every tag held past the queue: the sequencer keeps the run
      m_busy_count++;
      if (m_own_count == 0) begin
        m_own_ts    = ts;
        m_own_index = index;
        m_own_gaps  = gaps;
      end
      m_own_count++;
    end else if (m_tail_item) begin
      m_busy_count++;
      m_item_count++;
    end else begin
      m_busy_count++;
      if (m_tail_rejects == 0) begin
        m_tail_reject_ts    = ts;
        m_tail_reject_index = index;
      end
      if (m_tail_rejects < 65535) m_tail_rejects++;
      if (tail_open && m_tail_skip_open && follows(place, m_tail_place, m_tail_skip)) begin
        m_tail_skip++;
        m_skips++;
      end else begin
        m_tail_skip_open = 1'b0;
      end
    end
  endfunction

  // The sequencer queues its own run as soon as a tag is free
  function automatic void model_run_push();
    int        tag;
    line_ctx_t ctx;
    line_req_t r;
    tag = lowest_free();
    if ((m_own_count == 0) || (tag < 0) || (m_queue.size() >= 4)) return;
    m_busy[tag]   = 1'b1;
    ctx           = '0;
    ctx.seq       = seq_num_t'(m_seq);
    ctx.index     = line_index_t'(m_own_index);
    ctx.timestamp = m_own_ts;
    ctx.banks     = m_active;
    ctx.cause     = DROP_BUSY;
    ctx.adc_gaps  = GAP_COUNT_W'(m_own_gaps);
    m_seq++;
    r.tag       = line_tag_t'(tag);
    r.index     = ctx.index;
    r.banks     = ctx.banks;
    r.timestamp = ctx.timestamp;
    r.adc_gaps  = ctx.adc_gaps;
    r.token     = 1'b1;
    m_queue.push_back(r);
    m_alloc_expected.push_back(ctx);
    m_tag_early[tag] = 1'b0;
    m_tail_valid     = 1'b1;
    m_tail_tag       = tag;
    m_tail_item      = 1'b1;
    m_tail_place     = '0;
    m_tail_rejects   = 0;
    m_tail_skip      = 0;
    m_tail_skip_open = 1'b0;
    m_item_count     = m_own_count;
    m_own_count      = 0;
    m_run_items++;
  endfunction

  // --------------------------------------------------------------------------
  // Allocation monitor
  // --------------------------------------------------------------------------
  int alloc_count = 0;
  bit m_unmodelled = 1'b0;
  int m_unmodelled_tags[$];

  always @(negedge clk) begin
    if (rst_n && alloc && m_unmodelled) begin
      m_unmodelled_tags.push_back(int'(free_tag));
      alloc_count++;
    end else if (rst_n && alloc) begin
      if (m_alloc_expected.size() == 0) begin
        fail("unexpected allocation");
      end else begin
        line_ctx_t expected;
        expected = m_alloc_expected.pop_front();
        if (alloc_ctx !== expected) begin
          fail($sformatf(
               "allocation ctx seq %0d index %0d desc %0d banks %b cause %s gaps %0d, expected seq %0d index %0d desc %0d banks %b cause %s gaps %0d",
               alloc_ctx.seq,
               alloc_ctx.index,
               alloc_ctx.tx_desc,
               alloc_ctx.banks,
               alloc_ctx.cause.name(),
               alloc_ctx.adc_gaps,
               expected.seq,
               expected.index,
               expected.tx_desc,
               expected.banks,
               expected.cause.name(),
               expected.adc_gaps
               ));
        end
      end
      alloc_count++;
    end
  end

  // --------------------------------------------------------------------------
  // Lost triggers and prefetch write coverage
  // --------------------------------------------------------------------------
  int lost_count = 0;
  int decide_count = 0;
  int trigger_count = 0;

  always @(posedge clk) begin
    if (rst_n && u_seq.decide) decide_count++;
    if (rst_n && tx_trigger && cfg.enable) trigger_count++;
  end

  int table_writes = 0;
  int decide_cycles[$];
  bit log_decisions = 1'b0;

  always @(posedge clk) begin
    if (rst_n && log_decisions && u_seq.decide) decide_cycles.push_back(cycle);
  end

  int merged_writes = 0;
  int refetch_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (trigger_lost) begin
        lost_count++;
        fail("trigger lost");
      end
      if (u_regs.u_ram.lt_we != '0) table_writes++;
      if (u_regs.u_ram.seq_read_r && (u_regs.u_ram.seq_hit != '0)) merged_writes++;
      if (u_seq.written_hit) refetch_writes++;
    end
  end

  // --------------------------------------------------------------------------
  // APB master, driven at the falling edge
  // --------------------------------------------------------------------------
  task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #1;
      if (pready) break;
      @(negedge clk);
      waits++;
      if (waits > 100) begin
        fail($sformatf("APB transfer at %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(logic [17:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic reg_read(logic [17:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, data, err);
    if (err !== 1'b0) fail($sformatf("read %h PSLVERR", addr));
  endtask

  // Write word 0 of an entry, with the bank rules predicted
  task automatic write_entry(int bank, int index, entry_t e, bit expect_err = 1'b0);
    logic [63:0] w;
    logic [17:0] addr;
    w    = encode(e);
    addr = 18'h10000 + 18'(bank * 18'h8000) + 18'(index * 128);
    reg_write(addr, w[31:0], expect_err);
    reg_write(addr + 18'h4, w[63:32], expect_err);
    if (!expect_err) table_model[bank][index] = e;
  endtask

  task automatic set_enable(bit enable);
    reg_write(18'h00008, 32'(enable));
    m_enable = enable;
    if (!enable) begin
      m_active  = m_active ^ m_pending;
      m_pending = '0;
    end
  endtask

  task automatic request_swap(bank_set_t line_mask, bank_set_t frame_mask);
    bank_set_t request = line_mask | frame_mask;
    bit expect_err = (request & m_pending) != 0;
    reg_write(18'h00020, {24'h0, frame_mask, line_mask}, expect_err);
    if (!expect_err) begin
      if (!m_enable) m_active = m_active ^ request;
      else begin
        m_pending = m_pending | request;
        m_frame   = (m_frame & ~request) | frame_mask;
      end
    end
  endtask

  task automatic set_frame(int length, int walk = 0);
    reg_write(18'h00028, 32'(length));
    reg_write(18'h0002C, 32'(walk));
    m_frame_len = length;
    m_walk      = walk;
  endtask

  // --------------------------------------------------------------------------
  // Firing, pops and releases
  // --------------------------------------------------------------------------
  task automatic fire(int desc, int spacing = DECIDE_CYCLES);
    timestamp_t ts;
    int gaps;
    @(posedge clk);
    gaps = $urandom_range(0, 2 ** GAP_COUNT_W - 1);
    tx_trigger <= 1'b1;
    tx_desc    <= tx_desc_t'(desc);
    gap_count  <= GAP_COUNT_W'(gaps);
    @(negedge clk);
    ts = sample_count;
    if (m_enable) model_trigger(desc, ts, gaps);
    @(posedge clk);
    tx_trigger <= 1'b0;
    repeat (spacing - 1) @(posedge clk);
    check_tail();
  endtask

  // Gap of the given number of low cycles with one trigger in each listed low
  // cycle (1 is the first), the counter stepped as the conditioning unit steps
  // it. Low cycles since reset are no gap, so the counter is still at 0 and
  // their triggers are expected one below it.
  task automatic fire_gap(int descs[$], int length, int low_cycles[$], bit counted = 1'b1);
    int prior;
    int expected;
    int k;
    prior    = counted ? int'(gap_count) : 0;
    expected = counted ? prior : prior - 1;
    k        = 0;
    for (int n = 1; n <= length; n++) begin
      @(posedge clk);
      adc_valid  <= 1'b0;
      gap_count  <= GAP_COUNT_W'(prior + ((counted && (n > 1)) ? 1 : 0));
      tx_trigger <= (k < low_cycles.size()) && (low_cycles[k] == n);
      if ((k < low_cycles.size()) && (low_cycles[k] == n)) begin
        tx_desc <= tx_desc_t'(descs[k]);
        @(negedge clk);
        if (m_enable) model_trigger(descs[k], sample_count, expected);
        k++;
      end
    end
    @(posedge clk);
    adc_valid  <= 1'b1;
    tx_trigger <= 1'b0;
    repeat (DECIDE_CYCLES) @(posedge clk);
    check_tail();
  endtask

  // One line waits in the firing queue while the given number of ADC gaps of
  // one low cycle each begin, counted as the conditioning unit counts them.
  // The count starts just below a multiple of 256, so a count kept in eight
  // bits would come back to the line's own count after 256 gaps.
  task automatic fire_across_gaps(int desc, int gaps);
    int start;
    start = ($urandom_range(0, 2 ** (GAP_COUNT_W - 8) - 1) << 8) | 8'hFE;
    @(posedge clk);
    tx_trigger <= 1'b1;
    tx_desc    <= tx_desc_t'(desc);
    gap_count  <= GAP_COUNT_W'(start);
    @(negedge clk);
    if (m_enable) model_trigger(desc, sample_count, start);
    @(posedge clk);
    tx_trigger <= 1'b0;
    repeat (DECIDE_CYCLES) @(posedge clk);
    for (int g = 1; g <= gaps; g++) begin
      adc_valid <= 1'b0;
      @(posedge clk);
      adc_valid <= 1'b1;
      gap_count <= GAP_COUNT_W'(start + g);
      @(posedge clk);
    end
    @(negedge clk);
    if (!req_valid) fail("line across gaps not queued");
    else if (int'(GAP_COUNT_W'(gap_count - req.adc_gaps)) != gaps) begin
      fail($sformatf(
           "line across %0d gaps carries gap count %0d against %0d, a difference of %0d",
           gaps,
           req.adc_gaps,
           gap_count,
           GAP_COUNT_W'(gap_count - req.adc_gaps)
           ));
    end
    pop_one();
  endtask

  // Triggers spacing cycles apart, each modelled in the cycle it arrives
  task automatic fire_burst(int descs[$], int spacing);
    foreach (descs[i]) begin
      int gaps;
      gaps = $urandom_range(0, 2 ** GAP_COUNT_W - 1);
      @(posedge clk);
      tx_trigger <= 1'b1;
      tx_desc    <= tx_desc_t'(descs[i]);
      gap_count  <= GAP_COUNT_W'(gaps);
      @(negedge clk);
      if (m_enable) model_trigger(descs[i], sample_count, gaps);
      if (spacing > 1) begin
        @(posedge clk);
        tx_trigger <= 1'b0;
        repeat (spacing - 2) @(posedge clk);
      end
    end
    @(posedge clk);
    tx_trigger <= 1'b0;
    repeat (4) @(posedge clk);
    check_tail();
  endtask

  task automatic pop_one();
    line_req_t expected;
    line_ctx_t ctx;
    @(posedge clk);
    req_ready <= 1'b1;
    @(negedge clk);
    if (!req_valid) fail("firing queue empty");
    else if (m_queue.size() == 0) fail("firing queue has an unexpected entry");
    else begin
      expected = m_queue.pop_front();
      if (req !== expected) begin
        fail($sformatf(
             "queue head tag %0d index %0d banks %b token %b, expected tag %0d index %0d banks %b token %b",
             req.tag,
             req.index,
             req.banks,
             req.token,
             expected.tag,
             expected.index,
             expected.banks,
             expected.token
             ));
      end
      ctx = line_ctx[req.tag];
      if (!tag_busy[req.tag]) fail("queued tag not busy");
      if ((ctx.index !== req.index) || (ctx.banks !== req.banks)
          || (ctx.timestamp !== req.timestamp)) begin
        fail("context store disagrees with the queue head");
      end
      if (line_status[req.tag].flags.early_trigger !== m_tag_early[req.tag]) begin
        fail($sformatf(
             "early flag of tag %0d is %b, expected %b",
             req.tag,
             line_status[req.tag].flags.early_trigger,
             m_tag_early[req.tag]
             ));
      end
      if (line_status[req.tag].cause !== ctx.cause) fail("status cause at allocation");
    end
    @(posedge clk);
    req_ready <= 1'b0;
    if (m_queue.size() == 0) m_tail_valid = 1'b0;
  endtask

  task automatic free_tag_of(int tag);
    @(posedge clk);
    release_valid[0] <= 1'b1;
    release_tag[0]   <= line_tag_t'(tag);
    @(posedge clk);
    release_valid[0] <= 1'b0;
    m_busy[tag] = 1'b0;
    model_run_push();
  endtask

  // Releases every tag that is busy and no longer queued
  task automatic release_done();
    bit queued[LINE_TAGS];
    foreach (m_queue[i]) queued[m_queue[i].tag] = 1'b1;
    for (int t = 0; t < LINE_TAGS; t++) begin
      if (m_busy[t] && !queued[t]) free_tag_of(t);
    end
  endtask

  task automatic drain();
    while (m_queue.size() != 0) pop_one();
    release_done();
  endtask

  task automatic check_tail();
    @(negedge clk);
    if (m_tail_valid && m_tail_item) begin
      if ((line_ctx[m_tail_tag].rejects !== '0)
          || (line_status[m_tail_tag].overrange_count !== OVR_COUNT_W'(m_item_count))) begin
        fail($sformatf(
             "run item tag %0d count %0d rejects %0d, expected %0d",
             m_tail_tag,
             line_status[m_tail_tag].overrange_count,
             line_ctx[m_tail_tag].rejects,
             m_item_count
             ));
      end
    end else if (m_tail_valid) begin
      line_ctx_t ctx = line_ctx[m_tail_tag];
      if (ctx.rejects !== REJECT_COUNT_W'(m_tail_rejects)) begin
        fail($sformatf("tag %0d rejects %0d, expected %0d", m_tail_tag, ctx.rejects, m_tail_rejects
             ));
      end else if ((m_tail_rejects != 0) && ((ctx.reject_timestamp !== m_tail_reject_ts)
                 || (ctx.reject_index !== line_index_t'(m_tail_reject_index)))) begin
        fail("reject timestamp or index differs");
      end
      if (ctx.group_skip !== 4'(m_tail_skip)) begin
        fail($sformatf(
             "tag %0d group skip %0d, expected %0d", m_tail_tag, ctx.group_skip, m_tail_skip));
      end
    end
    if (queue_count !== 3'(m_queue.size())) begin
      fail($sformatf("queue count %0d, expected %0d", queue_count, m_queue.size()));
    end
    if (walk_pos !== line_index_t'(m_walk)) begin
      fail($sformatf("walk %0d, expected %0d", walk_pos, m_walk));
    end
    if ((bank_active !== m_active) || (swap_pending !== m_pending)) begin
      fail($sformatf(
           "banks %b pending %b, expected %b %b", bank_active, swap_pending, m_active, m_pending));
    end
    if (m_alloc_expected.size() != 0) fail("expected allocation did not happen");
    if (u_seq.own_r.count !== REJECT_COUNT_W'(m_own_count)) begin
      fail($sformatf("own run %0d, expected %0d", u_seq.own_r.count, m_own_count));
    end
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    run_test();
  end

  // --------------------------------------------------------------------------
  // Table loads during a scan
  // --------------------------------------------------------------------------
  bit loading;

  // Back-to-back writes to the shadow bank, half of them to the walk entry
  task automatic load_shadow(int writes);
    int bank = !m_active[TABLE_LINE];
    int k = 0;
    while (k < writes) begin
      int pick = $urandom_range(0, 3);
      if (pick < 2) begin
        write_entry(bank, m_walk, plain(110 + $urandom_range(0, 40), 1));
        k += 2;
      end else if (pick == 2) begin
        write_entry(bank, $urandom_range(0, TABLE_ENTRIES - 1), plain(110 + $urandom_range(0, 40), 1
                    ));
        k += 2;
      end else begin
        reg_write(18'h10000 + 18'(bank * 18'h8000) + 18'($urandom_range(0, TABLE_ENTRIES - 1
                  ) * 128) + 18'($urandom_range(2, 31) * 4), $urandom);
        k++;
      end
    end
    loading = 1'b0;
  endtask

  // Triggers at the firing-interval rule of length-1 entries, each decided
  // before the next
  task automatic fire_paced();
    while (loading) begin
      int desc;
      timestamp_t ts;
      int gaps;
      desc = ($urandom_range(0, 9) < 8) ? table_model[m_active[TABLE_LINE]][m_walk].desc :
          $urandom_range(0, 255);
      gaps = $urandom_range(0, 2 ** GAP_COUNT_W - 1);
      @(posedge clk);
      tx_trigger <= 1'b1;
      tx_desc    <= tx_desc_t'(desc);
      gap_count  <= GAP_COUNT_W'(gaps);
      @(negedge clk);
      ts = sample_count;
      model_trigger(desc, ts, gaps);
      @(posedge clk);
      tx_trigger <= 1'b0;
      repeat (FIRING_INTERVAL - 2) @(posedge clk);
      @(negedge clk);
      if (m_alloc_expected.size() != 0) fail("paced trigger not decided within its interval");
      if (walk_pos !== line_index_t'(m_walk)) begin
        fail($sformatf("walk %0d, expected %0d", walk_pos, m_walk));
      end
    end
  endtask

  // Rewrites the low half of word 0 of the entry after the new walk entry,
  // which the decision reads ahead, so that the write lands in the cycle in
  // which that read leaves the table
  task automatic write_in_read_cycle(int bank, int desc);
    entry_t        e;
    logic   [63:0] w;
    int            ahead;
    @(posedge clk iff u_seq.decide);
    ahead = (m_walk + 1 >= m_frame_len) ? 0 : m_walk + 1;
    e = table_model[bank][ahead];
    e.desc = desc;
    w = encode(e);
    reg_write(18'h10000 + 18'(bank * 18'h8000) + 18'(ahead * 128), w[31:0]);
    table_model[bank][ahead] = e;
  endtask

  task automatic pop_paced();
    while (loading || (m_queue.size() != 0)) begin
      @(negedge clk);
      if (req_valid && (m_queue.size() != 0)) begin
        pop_one();
        release_done();
      end
    end
  endtask

  task automatic load_frame(int bank, int descs[$]);
    foreach (descs[i]) write_entry(bank, i, plain(descs[i]));
  endtask

  task automatic run_test();
    logic [31:0] data;
    int          tag;

    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    tx_trigger       = 1'b0;
    tx_desc          = '0;
    gap_count        = '0;
    adc_valid        = 1'b0;
    req_ready        = 1'b0;
    release_valid    = '0;
    release_tag      = '0;
    m_walk           = 0;
    m_frame_len      = 1;
    m_seq            = 0;
    m_enable         = 1'b0;
    m_active         = '0;
    m_pending        = '0;
    m_frame          = '0;
    m_prev_valid     = 1'b0;
    m_tail_valid     = 1'b0;
    m_tail_place     = '0;
    m_tail_skip      = 0;
    m_tail_rejects   = 0;
    m_tail_skip_open = 1'b0;
    m_tail_item      = 1'b0;
    m_item_count     = 0;
    m_own_count      = 0;
    m_run_items      = 0;
    setup_read       = 1'b0;
    m_carries        = 0;
    m_skips          = 0;
    m_early_count    = 0;
    m_busy_count     = 0;
    foreach (m_busy[t]) m_busy[t] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Both banks filled while disabled: bank 1 first, then swap and bank 0
    for (int i = 0; i < TABLE_ENTRIES; i++) write_entry(1, i, plain(100 + i));
    request_swap(4'b1111, 4'b0000);
    for (int i = 0; i < TABLE_ENTRIES; i++) write_entry(0, i, plain(10 + i));
    request_swap(4'b1111, 4'b0000);
    if (m_active !== 4'b0000) fail("model banks after set-up");

    // ------------------------------------------------------------------------
    // Walk, wrap and tokens in order
    // ------------------------------------------------------------------------
    set_frame(4);
    fire(10);
    if (alloc_count != 0) fail("trigger while disabled was taken");
    set_enable(1'b1);
    reg_write(18'h0002C, 32'h2, 1'b1);
    fire_gap('{10}, 4, '{3}, 1'b0);
    fire(11);
    fire(12);
    fire(13);
    drain();
    fire(10);
    fire(11);
    fire(99);
    fire(13);
    drain();
    if (m_token_count[DROP_SEQUENCE] != 1) fail("mismatch not seen as a token");

    // ------------------------------------------------------------------------
    // Triggers in ADC gaps: first, middle and last low cycle, a gap of one
    // cycle, then two in one gap
    // ------------------------------------------------------------------------
    fire_gap('{10}, 5, '{1});
    fire_gap('{11}, 5, '{3});
    fire_gap('{12}, 5, '{5});
    fire_gap('{13}, 1, '{1});
    drain();
    fire_gap('{10, 11}, 5, '{2, 4});
    fire(12);
    fire(13);
    drain();

    // ------------------------------------------------------------------------
    // Exactly 256 and 257 gaps across one queued line
    // ------------------------------------------------------------------------
    fire_across_gaps(10, 256);
    fire_across_gaps(11, 257);
    fire(12);
    fire(13);
    drain();

    // ------------------------------------------------------------------------
    // Restart after a missing and after an extra trigger
    // ------------------------------------------------------------------------
    fire(10);
    fire(11);
    fire(13);
    fire(10);
    fire(11);
    drain();
    if (walk_pos !== 8'd2) fail("walk did not recover after a missing trigger");
    fire(12);
    fire(13);
    fire(10);
    fire(11);
    fire(11);
    fire(12);
    fire(13);
    fire(10);
    drain();
    if (walk_pos !== 8'd1) fail("walk did not recover after an extra trigger");

    // ------------------------------------------------------------------------
    // Entry 0's descriptor recurring in the frame
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    write_entry(m_active[TABLE_LINE], 2, plain(10), 1'b1);
    write_entry(!m_active[TABLE_LINE], 0, plain(10));
    write_entry(!m_active[TABLE_LINE], 1, plain(11));
    write_entry(!m_active[TABLE_LINE], 2, plain(10));
    write_entry(!m_active[TABLE_LINE], 3, plain(12));
    request_swap(4'b0001, 4'b0000);
    set_frame(4);
    set_enable(1'b1);
    repeat (3) begin
      fire(10);
      fire(11);
      fire(10);
      fire(12);
      drain();
    end
    if (m_token_count[DROP_CONFIG] != 3) fail("recurring descriptor not a CONFIG drop");

    // ------------------------------------------------------------------------
    // Configuration checks
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    begin
      entry_t e[8];
      foreach (e[i]) e[i] = plain(20 + i);
      e[1].valid = 1'b0;
      e[2].model = 3;
      e[3].beams_minus_one = 2;
      e[3].decim_minus_one = 0;
      e[4].members_minus_one = 1;
      e[4].length = 4097 * 2;
      e[5].depth_step = 'h1FFF;
      e[6].length = 0;
      e[7].tap = 1'b1;
      e[7].depth_step = 0;
      e[7].beams_minus_one = 3;
      e[7].decim_minus_one = 0;
      for (int i = 0; i < 8; i++) write_entry(!m_active[TABLE_LINE], i, e[i]);
      request_swap(4'b0001, 4'b0000);
      set_frame(8);
      set_enable(1'b1);
      for (int i = 0; i < 8; i++) begin
        fire(20 + i);
        if ((i % 3) == 2) drain();
      end
      drain();
      // Removed options
      set_enable(1'b0);
      foreach (e[i]) e[i] = plain(30 + i);
      e[1].model = 1;
      e[2].model = 2;
      e[3].tap = 1'b1;
      e[4].members_minus_one = 3;
      e[4].member = 0;
      e[5].members_minus_one = 1;
      e[5].member = 1;
      e[5].length = 8192;
      e[6].beams_minus_one = 1;
      e[6].decim_minus_one = 0;
      for (int i = 0; i < 8; i++) write_entry(!m_active[TABLE_LINE], i, e[i]);
      request_swap(4'b0001, 4'b0000);
      set_enable(1'b1);
      for (int i = 0; i < 8; i++) begin
        fire(30 + i);
        if ((i % 3) == 2) drain();
      end
      drain();
    end

    // ------------------------------------------------------------------------
    // Full queue and a BUSY run, then no free tag with lines queued
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    load_frame(!m_active[TABLE_LINE], '{40, 41, 42, 43, 44, 45, 46, 47});
    request_swap(4'b0001, 4'b0000);
    set_frame(8);
    set_enable(1'b1);
    m_busy_count = 0;
    for (int i = 0; i < 8; i++) fire(40 + i);
    if (m_busy_count != 4) fail("queue full did not reject");
    pop_one();
    fire(44);
    fire(45);
    drain();
    begin
      int descs [$] = '{46, 47, 40, 41, 42, 43, 44, 45};
      int k = 0;
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 4; i++) begin
          fire(descs[k%8]);
          k++;
        end
        if (round < 3) begin
          for (int i = 0; i < 4; i++) pop_one();
        end else begin
          pop_one();
        end
      end
      fire(descs[k%8]);
      fire(descs[(k+1)%8]);
      k += 2;
      pop_one();
      fire(descs[k%8]);
    end
    drain();

    // ------------------------------------------------------------------------
    // Early triggers
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    load_frame(!m_active[TABLE_LINE], '{50, 51, 52});
    write_entry(!m_active[TABLE_LINE], 1, plain(51, 20));
    write_entry(!m_active[TABLE_LINE], 2, plain(52, 60));
    request_swap(4'b0001, 4'b0000);
    set_frame(3);
    set_enable(1'b1);
    reg_write(18'h00010, 32'h0003_FFFF);
    repeat (2100) @(posedge clk);
    m_early_count = 0;
    fire(50, 40);
    pop_one();
    fire(51, 2040);
    pop_one();
    fire(52, 30);
    pop_one();
    fire(50, 2100);
    pop_one();
    fire(51, 40);
    pop_one();
    drain();
    if (m_early_count != 2) fail($sformatf("model saw %0d early triggers", m_early_count));
    reg_read(18'h00010, data);
    if (!data[12]) fail("early-trigger status bit not set");

    // ------------------------------------------------------------------------
    // Swap rules: next line, next frame, compounding group
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    load_frame(!m_active[TABLE_LINE], '{60, 61, 62, 63, 64, 65});
    begin
      entry_t g;
      for (int m = 0; m < 3; m++) begin
        g = plain(61 + m);
        g.members_minus_one = HAS_OPTIONS ? 2 : 0;
        g.member = HAS_OPTIONS ? m : 0;
        write_entry(!m_active[TABLE_LINE], 1 + m, g);
      end
    end
    request_swap(4'b0001, 4'b0000);
    for (int i = 0; i < 6; i++) write_entry(!m_active[TABLE_LINE], i, plain(60 + i));
    set_frame(6);
    set_enable(1'b1);
    fire(60);
    request_swap(4'b1000, 4'b0000);
    fire(61);
    if (m_pending != 0) fail("line swap not taken at the first member");
    request_swap(4'b0110, 4'b0000);
    fire(62);
    fire(63);
    drain();
    fire(64);
    if (m_pending != 0) fail("line swap still pending after the group");
    drain();
    // In-use bank is locked until its lines are released
    request_swap(4'b0000, 4'b0100);
    fire(65);
    fire(60);
    begin
      int tag_held = m_queue[0].tag;
      pop_one();
      pop_one();
      reg_write(18'h22000 + 18'(int'(!m_active[TABLE_APOD]) * 18'h200), 32'h123, 1'b1);
      release_done();
      repeat (3) @(posedge clk);
      reg_write(18'h22000 + 18'(int'(!m_active[TABLE_APOD]) * 18'h200), 32'h123, 1'b0);
      if (m_busy[tag_held]) fail("tag not released");
    end
    drain();
    // Line-table swap at the next frame
    write_entry(!m_active[TABLE_LINE], 0, plain(60));
    for (int i = 1; i < 6; i++) write_entry(!m_active[TABLE_LINE], i, plain(70 + i));
    request_swap(4'b0000, 4'b0001);
    fire(61);
    fire(62);
    fire(63);
    fire(64);
    drain();
    fire(65);
    fire(60);
    fire(71);
    fire(72);
    drain();
    if (m_pending != 0) fail("frame swap still pending");

    // ------------------------------------------------------------------------
    // Shadow loads during a scan: writes every two cycles, triggers at the
    // firing-interval rule, then the loaded bank swapped in
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    for (int i = 0; i < TABLE_ENTRIES; i++)
      write_entry(!m_active[TABLE_LINE], i, plain(110 + i, 1));
    request_swap(4'b0001, 4'b0000);
    set_frame(TABLE_ENTRIES);
    set_enable(1'b1);
    m_busy_count = 0;
    begin
      int paced_start = alloc_count;
      int writes_start = table_writes;
      int cycle_start = cycle;
      for (int round = 0; round < LOAD_ROUNDS; round++) begin
        int bank;
        int desc;
        int merged_start;
        repeat (3) @(posedge clk);
        loading = 1'b1;
        fork
          load_shadow(LOAD_WRITES);
          fire_paced();
          pop_paced();
        join
        drain();

        // Word 0 of the walk entry rewritten while the prefetch is held
        bank = !m_active[TABLE_LINE];
        repeat (4) @(posedge clk);
        desc = 160 + round;
        write_entry(bank, m_walk, plain(desc, 1));
        request_swap(4'b0001, 4'b0000);
        fire(desc, FIRING_INTERVAL - 1);
        if (m_queue.size() != 0 && m_queue[m_queue.size()-1].token) begin
          fail("rewritten walk entry not used after the swap");
        end
        drain();

        // Rewritten in the read-data cycle of the prefetch
        repeat (3) @(posedge clk);
        bank = !m_active[TABLE_LINE];
        merged_start = merged_writes;
        fork
          fire(table_model[m_active[TABLE_LINE]][m_walk].desc, FIRING_INTERVAL - 1);
          write_in_read_cycle(bank, 170 + round);
        join
        if (merged_writes != merged_start + 1) fail("write missed the prefetch read-data cycle");
        request_swap(4'b0001, 4'b0000);
        fire(table_model[bank][m_walk].desc, FIRING_INTERVAL - 1);
        fire(170 + round, FIRING_INTERVAL - 1);
        if (m_queue.size() != 0 && m_queue[m_queue.size()-1].token) begin
          fail("merged walk entry not used after the swap");
        end
        drain();
      end
      $display(
          "INFO tb_mbf_seq shadow loads: %0d decisions, %0d table writes in %0d cycles, %0d merged, %0d refetched",
          alloc_count - paced_start, table_writes - writes_start, cycle - cycle_start,
          merged_writes, refetch_writes);
      if (2 * (table_writes - writes_start) < (cycle - cycle_start) / 2)
        fail("table writes too sparse");
      if (merged_writes == 0) fail("no write merged into a prefetch read");
      if (refetch_writes == 0) fail("no write to a held prefetch");
      if (m_busy_count != 0) fail("BUSY during shadow loads");
    end

    // ------------------------------------------------------------------------
    // Bursts of triggers one and two cycles apart: into an empty queue, with
    // lines queued and with the queue full. Every trigger is decided, in
    // order, as a line, a token or a BUSY reject.
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    for (int i = 0; i < 8; i++) write_entry(!m_active[TABLE_LINE], i, plain(200 + i));
    request_swap(4'b0001, 4'b0000);
    set_frame(8);
    set_enable(1'b1);
    begin
      int triggers_start = trigger_count;
      int decides_start = decide_count;
      int busy_start = m_busy_count;
      for (int spacing = 1; spacing <= 2; spacing++) begin
        int descs[$];
        // Empty queue: four accepted, the rest one BUSY run
        descs.delete();
        for (int i = 0; i < 12; i++) descs.push_back(200 + ((m_walk + i) % 8));
        fire_burst(descs, spacing);
        pop_one();
        pop_one();
        release_done();
        // Two lines queued: two accepted, then a run
        descs.delete();
        for (int i = 0; i < 7; i++) descs.push_back(200 + ((m_walk + i) % 8));
        fire_burst(descs, spacing);
        // Queue full: the whole burst counts into the newest line's run
        descs.delete();
        for (int i = 0; i < 9; i++) descs.push_back(200 + ((m_walk + i) % 8));
        fire_burst(descs, spacing);
        drain();
        // Mismatches, restarts and recurring descriptors at full rate
        for (int round = 0; round < 30; round++) begin
          descs.delete();
          for (int i = 0; i < $urandom_range(1, 10); i++) begin
            int pick = $urandom_range(0, 9);
            if (pick < 6) descs.push_back(table_model[m_active[TABLE_LINE]][(m_walk+i)%8].desc);
            else if (pick < 8) descs.push_back(200);
            else descs.push_back($urandom_range(0, 255));
          end
          fire_burst(descs, spacing);
          repeat ($urandom_range(0, 4)) if (m_queue.size() != 0) pop_one();
          if ($urandom_range(0, 1)) release_done();
        end
        drain();
      end
      $display("INFO tb_mbf_seq bursts: %0d triggers, %0d decisions, %0d BUSY",
               trigger_count - triggers_start, decide_count - decides_start,
               m_busy_count - busy_start);
      if (decide_count - decides_start != trigger_count - triggers_start)
        fail("bursts: decisions differ from triggers");
      if (m_busy_count == busy_start) fail("bursts: no BUSY run");
    end

    // ------------------------------------------------------------------------
    // Read-ahead waits at a trigger per cycle: a restart whose target words
    // are not kept, one with both kept, and one after each kept word was
    // dropped by a write to its entry in the shadow bank
    // ------------------------------------------------------------------------
    begin
      int      restart_burst[$] = '{200, 201, 202, 203};
      int      writes[4] = '{-1, -1, 1, 2};
      int      expected[4][3] = '{'{3, 1, 1}, '{1, 1, 1}, '{3, 1, 1}, '{1, 2, 1}};
      set_enable(1'b0);
      set_frame(8, 3);
      set_enable(1'b1);
      foreach (writes[k]) begin
        if (writes[k] >= 0) write_entry(!m_active[TABLE_LINE], writes[k], plain(210 + k));
        decide_cycles.delete();
        log_decisions = 1'b1;
        fire_burst(restart_burst, 1);
        log_decisions = 1'b0;
        if (decide_cycles.size() != 4) begin
          fail($sformatf("read-ahead case %0d: %0d decisions", k, decide_cycles.size()));
        end else begin
          for (int d = 0; d < 3; d++) begin
            if (decide_cycles[d+1] - decide_cycles[d] != expected[k][d]) begin
              fail($sformatf("read-ahead case %0d: decision %0d after %0d cycles, expected %0d",
                             k, d + 1, decide_cycles[d+1] - decide_cycles[d], expected[k][d]));
            end
          end
        end
        if (walk_pos !== 8'd4) fail($sformatf("read-ahead case %0d: walk at %0d", k, walk_pos));
        drain();
      end
    end

    // ------------------------------------------------------------------------
    // BUSY runs during compounding groups of 4 and 13, starting on each
    // member: the places the run takes are counted in the member's context,
    // and a later member of the same group takes the run over
    // ------------------------------------------------------------------------
    if (HAS_OPTIONS) begin
      int sizes[2] = '{4, 13};
      foreach (sizes[z]) begin
        int size = sizes[z];
        set_enable(1'b0);
        for (int i = 0; i < TABLE_ENTRIES; i++) begin
          entry_t e = plain(120 + i, 300);
          if (i >= 3 && i < 3 + size) begin
            e.members_minus_one = size - 1;
            e.member = i - 3;
          end
          write_entry(!m_active[TABLE_LINE], i, e);
        end
        request_swap(4'b0001, 4'b0000);
        set_frame(TABLE_ENTRIES);
        set_enable(1'b1);
        for (int k = 0; k < size; k++) begin
          for (int run = 1; run <= 3; run++) begin
            int descs[$];
            drain();
            set_enable(1'b0);
            reg_write(18'h0002C, 32'(k));
            m_walk = k;
            set_enable(1'b1);
            // Three lines ahead of member k, which fills the queue
            fire(120 + k);
            fire(120 + k + 1);
            fire(120 + k + 2);
            descs.delete();
            for (int i = 0; i <= run; i++) descs.push_back(120 + ((k + 3 + i) % TABLE_ENTRIES));
            fire_burst(descs, (run % 2) + 1);
            pop_one();
            fire(120 + ((k + 4 + run) % TABLE_ENTRIES));
            fire(120 + ((k + 5 + run) % TABLE_ENTRIES));
          end
        end
        drain();
      end
      $display("INFO tb_mbf_seq group runs: %0d carried, %0d places skipped", m_carries, m_skips);
      if (m_carries == 0 || m_skips == 0) fail("no BUSY run carried or skipped in a group");
    end

    // ------------------------------------------------------------------------
    // Every tag held past the queue: the rejects form a run of the sequencer,
    // queued as a run item once a tag is free, and later rejects extend it
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    for (int i = 0; i < 8; i++) write_entry(!m_active[TABLE_LINE], i, plain(40 + i));
    request_swap(4'b0001, 4'b0000);
    set_frame(8);
    set_enable(1'b1);
    for (int round = 0; round < 3; round++) begin
      drain();
      for (int held = 0; held < LINE_TAGS; held++) begin
        fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
        pop_one();
      end
      repeat (round + 2) fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      if (u_seq.own_r.count != REJECT_COUNT_W'(round + 2)) fail("own run not counted");
      free_tag_of($urandom_range(0, LINE_TAGS - 1));
      repeat (3) @(posedge clk);
      check_tail();
      // Rejects while the run item is the newest queued item
      repeat (round + 1) fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      // The line after the run item
      release_done();
      fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      pop_one();
      pop_one();
    end
    drain();
    $display("INFO tb_mbf_seq run items: %0d", m_run_items);
    if (m_run_items != 3) fail("run items missing");

    // ------------------------------------------------------------------------
    // Line setup holds the table while triggers come in every cycle: the
    // triggers that find the intake full count into the run behind the
    // trigger ahead of them, and none is lost
    // ------------------------------------------------------------------------
    for (int round = 0; round < 4; round++) begin
      int start_walk;
      int decides_start;
      int overflows;
      int total;
      int first_index;
      timestamp_t first_ts;
      bit hold_tags = (round >= 2);
      drain();
      if (hold_tags) begin
        // Every tag held past the queue, so the run is the sequencer's own
        for (int held = 0; held < LINE_TAGS; held++) begin
          fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
          pop_one();
        end
      end else begin
        repeat (4) fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      end
      start_walk    = m_walk;
      decides_start = decide_count;
      overflows     = 0;
      total         = 60 + 20 * round;
      // Descriptors outside the table, so every decision is a SEQUENCE reject
      @(posedge clk);
      for (int n = 0; n < total; n++) begin
        tx_trigger <= 1'b1;
        tx_desc    <= tx_desc_t'(250);
        gap_count  <= 8'(n);
        // Setup reads of 16 cycles at a closer spacing than the block's
        setup_read <= (n >= 3 + round) && (((n - 3 - round) % 24) < 16);
        @(negedge clk);
        if (n == 0) begin
          first_ts    = sample_count;
          first_index = m_walk;
        end
        if (u_seq.overflow) overflows++;
        if (u_seq.o_seq_lt_req && u_seq.i_seq_lt_gnt && setup_read)
          fail("sequencer read during setup");
        @(posedge clk);
      end
      tx_trigger <= 1'b0;
      setup_read <= 1'b0;
      repeat (INTAKE_WAIT) @(posedge clk);
      @(negedge clk);
      m_busy_count += total;
      for (int d = 0; d < decide_count - decides_start; d++) m_walk = (m_walk + 1) % m_frame_len;
      if (decide_count - decides_start + overflows != total) begin
        fail($sformatf(
             "setup storm: %0d decided and %0d undecided of %0d",
             decide_count - decides_start,
             overflows,
             total
             ));
      end
      if (overflows == 0) fail("setup storm: no trigger found the intake full");
      if (hold_tags) begin
        if (u_seq.own_r.count !== REJECT_COUNT_W'(total) || u_seq.own_r.timestamp !== first_ts
            || u_seq.own_r.index !== line_index_t'(first_index)) begin
          fail($sformatf("setup storm: own run %0d, expected %0d", u_seq.own_r.count, total));
        end
        m_own_count = total;
        m_own_ts    = first_ts;
        m_own_index = first_index;
        m_own_gaps  = 0;
        release_done();
      end else begin
        if (m_tail_rejects == 0) begin
          m_tail_reject_ts    = first_ts;
          m_tail_reject_index = first_index;
        end
        m_tail_rejects += total;
        m_tail_skip_open = 1'b0;
      end
      $display("INFO tb_mbf_seq setup storm %0d: %0d triggers, %0d undecided, walk %0d to %0d",
               round, total, overflows, start_walk, m_walk);
      check_tail();
    end
    drain();

    // A storm with the queue drained in every cycle: the undecided triggers
    // start the run of the line or token accepted ahead of them. Counted
    // without the model: every trigger is an item or in exactly one run.
    begin
      int total = 60;
      int runs = 0;
      int own = 0;
      int items = 0;
      int undecided = 0;
      m_unmodelled = 1'b1;
      m_unmodelled_tags.delete();
      @(posedge clk);
      req_ready <= 1'b1;
      for (int n = 0; n < total; n++) begin
        tx_trigger <= 1'b1;
        tx_desc    <= tx_desc_t'(250);
        setup_read <= (n >= 2) && (((n - 2) % 24) < 16);
        @(negedge clk);
        if (u_seq.overflow) undecided++;
        @(posedge clk);
      end
      tx_trigger <= 1'b0;
      setup_read <= 1'b0;
      repeat (INTAKE_WAIT) @(posedge clk);
      @(negedge clk);
      foreach (m_unmodelled_tags[i]) runs += int'(line_ctx[m_unmodelled_tags[i]].rejects);
      own   = int'(u_seq.own_r.count);
      items = m_unmodelled_tags.size();
      $display(
          "INFO tb_mbf_seq drained storm: %0d triggers, %0d items, %0d in runs, %0d in the own run, %0d undecided",
          total, items, runs, own, undecided);
      if (items + runs + own != total) fail("drained storm: triggers not accounted for");
      if (runs == 0 || undecided == 0) fail("drained storm: no run after an accepted trigger");
      // Releasing a tag queues the own run, which the queue drains at once
      for (int i = 0; i < items; i++) free_tag_of(m_unmodelled_tags[i]);
      repeat (4) @(posedge clk);
      req_ready <= 1'b0;
      @(negedge clk);
      if (u_seq.own_r.count != 0 || req_valid) fail("drained storm: own run not queued");
      if (own != 0) begin
        if (m_unmodelled_tags.size() != items + 1) fail("drained storm: no run item");
        else if (line_status[m_unmodelled_tags[items]].overrange_count != OVR_COUNT_W'(own)) begin
          fail("drained storm: run item count");
        end
        free_tag_of(m_unmodelled_tags[items]);
        m_seq++;
      end
      m_unmodelled = 1'b0;
      foreach (m_busy[t]) m_busy[t] = 1'b0;
      m_busy_count += runs + own;
      m_token_count[DROP_SEQUENCE] += items;
      m_seq += items;
      m_walk = int'(walk_pos);
      m_tail_valid = 1'b0;
      m_tail_place = '0;
      check_tail();
    end

    // ------------------------------------------------------------------------
    // A queue slot frees in the middle of a trigger in every cycle, so a
    // reject is followed at once by an accepted trigger: the reject stays in
    // the run of the line ahead, and every trigger is counted once
    // ------------------------------------------------------------------------
    for (int gap = 0; gap < 8; gap++) begin
      int total = 8;
      int runs = 0;
      int old_tag;
      drain();
      repeat (4) fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      old_tag = m_tail_tag;
      m_unmodelled = 1'b1;
      m_unmodelled_tags.delete();
      fork
        begin
          @(posedge clk);
          for (int n = 0; n < total; n++) begin
            tx_trigger <= 1'b1;
            tx_desc    <= tx_desc_t'(250);
            @(posedge clk);
          end
          tx_trigger <= 1'b0;
        end
        begin
          repeat (gap + 1) @(posedge clk);
          req_ready <= 1'b1;
          @(posedge clk);
          req_ready <= 1'b0;
        end
      join
      repeat (INTAKE_WAIT) @(posedge clk);
      @(negedge clk);
      runs = int'(line_ctx[old_tag].rejects) - m_tail_rejects;
      foreach (m_unmodelled_tags[i]) runs += int'(line_ctx[m_unmodelled_tags[i]].rejects);
      if (m_unmodelled_tags.size() + runs != total) begin
        fail($sformatf(
             "slot freed after %0d cycles: %0d items and %0d rejects for %0d triggers",
             gap,
             m_unmodelled_tags.size(),
             runs,
             total
             ));
      end
      // Back in step with the model: pop and free everything
      m_unmodelled = 1'b0;
      req_ready <= 1'b1;
      repeat (8) @(posedge clk);
      req_ready <= 1'b0;
      for (int t = 0; t < LINE_TAGS; t++) if (tag_busy[t]) free_tag_of(t);
      m_queue.delete();
      foreach (m_busy[t]) m_busy[t] = 1'b0;
      m_busy_count += runs;
      m_token_count[DROP_SEQUENCE] += m_unmodelled_tags.size();
      m_seq += m_unmodelled_tags.size();
      m_walk = int'(walk_pos);
      m_tail_valid = 1'b0;
      m_tail_place = '0;
      m_tail_rejects = 0;
      check_tail();
    end

    // ------------------------------------------------------------------------
    // Register writes to the shadow bank during a trigger in every cycle: the
    // sequencer pauses for each write, whose wait stays within its bound
    // (checked by the register file's assertion), and every trigger is
    // counted in the newest line's run
    // ------------------------------------------------------------------------
    begin
      int total = 400;
      int decides_start;
      int overflows = 0;
      int pauses = 0;
      int first_index;
      timestamp_t first_ts;
      drain();
      repeat (4) fire(table_model[m_active[TABLE_LINE]][m_walk].desc);
      decides_start = decide_count;
      fork
        begin
          @(posedge clk);
          for (int n = 0; n < total; n++) begin
            tx_trigger <= 1'b1;
            tx_desc    <= tx_desc_t'(250);
            @(negedge clk);
            if (n == 0) begin
              first_ts    = sample_count;
              first_index = m_walk;
            end
            if (u_seq.overflow) overflows++;
            if (seq_yield) pauses++;
            @(posedge clk);
          end
          tx_trigger <= 1'b0;
        end
        begin
          repeat (20) @(posedge clk);
          load_shadow(40);
        end
      join
      repeat (INTAKE_WAIT) @(posedge clk);
      @(negedge clk);
      for (int d = 0; d < decide_count - decides_start; d++) m_walk = (m_walk + 1) % m_frame_len;
      if (decide_count - decides_start + overflows != total)
        fail("write storm: triggers not accounted for");
      if (pauses == 0) fail("write storm: the sequencer never paused for a write");
      if (m_tail_rejects == 0) begin
        m_tail_reject_ts    = first_ts;
        m_tail_reject_index = first_index;
      end
      m_tail_rejects += total;
      m_tail_skip_open = 1'b0;
      m_busy_count += total;
      $display("INFO tb_mbf_seq write storm: %0d triggers, %0d undecided, %0d pause cycles", total,
               overflows, pauses);
      check_tail();
      drain();
    end

    // ------------------------------------------------------------------------
    // Random firings against the model
    // ------------------------------------------------------------------------
    set_enable(1'b0);
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      entry_t e = plain(80 + i, $urandom_range(1, 400));
      if ($urandom_range(0, 9) == 0) e.valid = 1'b0;
      write_entry(!m_active[TABLE_LINE], i, e);
    end
    request_swap(4'b0001, 4'b0000);
    set_frame($urandom_range(4, TABLE_ENTRIES));
    set_enable(1'b1);
    for (int n = 0; n < RANDOM_FIRINGS; n++) begin
      int pick = $urandom_range(0, 99);
      int desc;
      if (pick < 70) desc = table_model[m_active[TABLE_LINE]][m_walk].desc;
      else if (pick < 80) desc = 80;
      else if (pick < 90) desc = 80 + $urandom_range(0, TABLE_ENTRIES - 1);
      else desc = $urandom_range(0, 255);
      begin
        int busy_tags = 0;
        foreach (m_busy[t]) busy_tags += m_busy[t];
        if (busy_tags >= 12) release_done();
      end
      fire(desc, $urandom_range(DECIDE_CYCLES, 300));
      if ($urandom_range(0, 99) < 45) begin
        int pops = $urandom_range(0, m_queue.size());
        repeat (pops) pop_one();
      end
      if ($urandom_range(0, 99) < 30) release_done();
      if ($urandom_range(0, 99) < 3) begin
        request_swap(bank_set_t'($urandom) & ~m_pending,
                     bank_set_t'($urandom) & ~m_pending & 4'b0110);
      end
      if ($urandom_range(0, 199) == 0) begin
        drain();
        set_enable(1'b0);
        if ($urandom_range(0, 1)) begin
          int walk = $urandom_range(0, m_frame_len - 1);
          reg_write(18'h0002C, 32'(walk));
          m_walk = walk;
        end
        set_enable(1'b1);
      end
    end
    drain();

    $display("INFO tb_mbf_seq allocations %0d busy %0d early %0d sequence %0d config %0d",
             alloc_count, m_busy_count, m_early_count, m_token_count[DROP_SEQUENCE],
             m_token_count[DROP_CONFIG]);
    if (lost_count != 0) fail($sformatf("%0d triggers lost", lost_count));
    if (errors != 0) begin
      $display("FAIL tb_mbf_seq %0d errors", errors);
      $fatal(1, "tb_mbf_seq failed");
    end
    $display("PASS tb_mbf_seq");
    $finish;
  endtask

endmodule
/*verilator coverage_on*/
