// ============================================================================
// mbf_top.sv : Mindanao-BF receive beamformer top level
// ============================================================================

module mbf_top
  import mbf_pkg::*;
#(
    parameter bit HAS_COMPOUND = 1'b1,
    parameter bit HAS_TAP      = 1'b1,
    parameter bit HAS_WAVE_TX  = 1'b1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // ADC lanes
    input  logic                               i_adc_valid,
    input  logic [NUM_CHANNELS-1:0][ADC_W-1:0] i_adc_data,
    input  logic [NUM_CHANNELS-1:0]            i_adc_overrange,
    // Transmit sequencer
    input  logic                               i_tx_trigger,
    input  logic [   TX_DESC_W-1:0]            i_tx_desc,
    // APB4 slave
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic [  APB_ADDR_W-1:0]            i_paddr,
    input  logic [  APB_DATA_W-1:0]            i_pwdata,
    input  logic [             3:0]            i_pstrb,
    input  logic [             2:0]            i_pprot,
    output logic [  APB_DATA_W-1:0]            o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    // AXI4 write master
    output logic [    AXI_ID_W-1:0]            o_awid,
    output logic [  AXI_ADDR_W-1:0]            o_awaddr,
    output logic [             7:0]            o_awlen,
    output logic [             2:0]            o_awsize,
    output logic [             1:0]            o_awburst,
    output logic                               o_awlock,
    output logic [             3:0]            o_awcache,
    output logic [             2:0]            o_awprot,
    output logic [             3:0]            o_awqos,
    output logic                               o_awvalid,
    input  logic                               i_awready,
    output logic [  AXI_DATA_W-1:0]            o_wdata,
    output logic [  AXI_STRB_W-1:0]            o_wstrb,
    output logic                               o_wlast,
    output logic                               o_wvalid,
    input  logic                               i_wready,
    input  logic [    AXI_ID_W-1:0]            i_bid,
    input  logic [             1:0]            i_bresp,
    input  logic                               i_bvalid,
    output logic                               o_bready,
    // Interrupt
    output logic                               o_irq
);

  localparam int EVENT_DBUF = 0;
  localparam int EVENT_DELAY = 1;
  localparam int EVENT_BFILT = 2;
  localparam int EVENT_COMP = 3;
  localparam int EVENT_DMA = 4;
  localparam int EVENT_SEQ = 5;
  localparam int EVENT_SETUP = 6;
  localparam int EVENT_SOURCES = 7;
  localparam int RELEASE_DMA = 0;
  localparam int RELEASE_COMP = 1;
  localparam int RELEASE_SOURCES = 2;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Every unit takes its reset from a register of its own, so no path starts
  // at the reset port but the one into mbf_reset. Reset therefore takes
  // effect one cycle after the port is sampled low.
  localparam int RESET_REGS = 0;
  localparam int RESET_SEQ = 1;
  localparam int RESET_LCTX = 2;
  localparam int RESET_COND = 3;
  localparam int RESET_DELAY = 4;
  localparam int RESET_APOD = 5;
  localparam int RESET_DBUF = 6;
  localparam int RESET_ROT = 7;
  localparam int RESET_SUM = 8;
  localparam int RESET_BFILT = 9;
  localparam int RESET_DMA = 10;
  localparam int RESET_BASE = 11;
  localparam int RESET_COPIES = RESET_BASE + int'(HAS_COMPOUND) + int'(HAS_TAP);

  // Copies that gate the handshake outputs, one per output
  localparam int PORT_PREADY = 0;
  localparam int PORT_PSLVERR = 1;
  localparam int PORT_PRDATA = 2;
  localparam int PORT_AWVALID = 3;
  localparam int PORT_WVALID = 4;
  localparam int PORT_BREADY = 5;
  localparam int PORT_IRQ = 6;
  localparam int PORT_COPIES = 7;

  logic [RESET_COPIES-1:0] unit_rst_n;
  logic [ PORT_COPIES-1:0] port_rst_n;

  mbf_reset #(
      .COPIES(RESET_COPIES),
      .PORTS (PORT_COPIES)
  ) u_reset (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_rst_n     (unit_rst_n),
      .o_port_rst_n(port_rst_n)
  );

  // --------------------------------------------------------------------------
  // Registers, tables and sequencer
  // --------------------------------------------------------------------------
  regs_cfg_t                                            cfg;
  scale_t       [                1:0]                   geo_scale;
  apod_weight_t [                1:0][APOD_ENTRIES-1:0] apod_table;
  filter_bank_t [                1:0]                   filter_bank;
  desc_event_t                                          desc_event;
  line_event_t  [  EVENT_SOURCES-1:0]                   line_event;
  logic         [RELEASE_SOURCES-1:0]                   release_valid;
  line_tag_t    [RELEASE_SOURCES-1:0]                   release_tag;
  logic         [      LINE_TAGS-1:0]                   tag_busy;
  line_ctx_t    [      LINE_TAGS-1:0]                   line_ctx;
  line_cfg_t    [      LINE_TAGS-1:0]                   line_cfg;
  line_status_t [      LINE_TAGS-1:0]                   line_status;

  logic                                                 lt_req;
  logic                                                 lt_bank;
  line_index_t                                          lt_index;
  logic         [                3:0]                   lt_word;
  logic                                                 lt_gnt;
  logic                                                 lt_rvalid;
  logic         [               63:0]                   lt_rdata;
  logic                                                 geo_req;
  logic                                                 geo_bank;
  logic         [      ELEMENT_W-1:0]                   geo_element;
  logic                                                 geo_gnt;
  logic                                                 geo_rvalid;
  element_t                                             geo_rdata;

  timestamp_t                                           sample_count;
  logic         [    GAP_COUNT_W-1:0]                   gap_count;
  logic                                                 req_valid;
  line_req_t                                            req;
  logic                                                 req_ready;
  logic                                                 free_valid;
  line_tag_t                                            free_tag;
  logic                                                 alloc;
  line_ctx_t                                            alloc_ctx;

  logic                                                 seq_lt_req;
  line_index_t                                          seq_lt_index;
  logic                                                 seq_lt_gnt;
  logic                                                 seq_yield;
  logic         [                1:0][            63:0] seq_lt_rdata;
  logic                                                 seq_lt_written;
  line_index_t                                          seq_lt_written_index;
  logic         [                1:0][            63:0] seq_entry0;
  bank_set_t                                            bank_active;
  bank_set_t                                            swap_pending;
  bank_set_t                                            swap_frame;
  bank_set_t                                            swap_apply;
  logic                                                 walk_we;
  line_index_t                                          walk_wdata;
  line_index_t                                          walk_pos;
  logic                                                 early_trigger;
  logic                                                 trigger_lost;
  logic                                                 restart_skipped;
  logic         [                2:0]                   queue_count;
  logic         [                2:0]                   options;
  logic                                                 trigger_waiting;

  logic         [     APB_DATA_W-1:0]                   regs_prdata;
  logic                                                 regs_pready;
  logic                                                 regs_pslverr;
  logic                                                 regs_irq;

  mbf_regs u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (unit_rst_n[RESET_REGS]),
      .i_psel                (i_psel),
      .i_penable             (i_penable),
      .i_pwrite              (i_pwrite),
      .i_paddr               (i_paddr),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .i_pprot               (i_pprot),
      .o_prdata              (regs_prdata),
      .o_pready              (regs_pready),
      .o_pslverr             (regs_pslverr),
      .o_irq                 (regs_irq),
      .o_cfg                 (cfg),
      .i_lt_req              (lt_req),
      .i_lt_bank             (lt_bank),
      .i_lt_index            (lt_index),
      .i_lt_word             (lt_word),
      .o_lt_gnt              (lt_gnt),
      .o_lt_rvalid           (lt_rvalid),
      .o_lt_rdata            (lt_rdata),
      .i_geo_req             (geo_req),
      .i_geo_bank            (geo_bank),
      .i_geo_element         (geo_element),
      .o_geo_gnt             (geo_gnt),
      .o_geo_rvalid          (geo_rvalid),
      .o_geo_rdata           (geo_rdata),
      .o_geo_scale           (geo_scale),
      .o_apod_table          (apod_table),
      .o_filter_bank         (filter_bank),
      .i_desc_event          (desc_event),
      .i_tag_busy            (tag_busy),
      .i_line_ctx            (line_ctx),
      .i_sample_count        (sample_count),
      .i_seq_lt_req          (seq_lt_req),
      .i_seq_lt_index        (seq_lt_index),
      .o_seq_lt_gnt          (seq_lt_gnt),
      .o_seq_yield           (seq_yield),
      .o_seq_lt_rdata        (seq_lt_rdata),
      .o_seq_lt_written      (seq_lt_written),
      .o_seq_lt_written_index(seq_lt_written_index),
      .o_seq_entry0          (seq_entry0),
      .o_bank_active         (bank_active),
      .o_swap_pending        (swap_pending),
      .o_swap_frame          (swap_frame),
      .i_swap_apply          (swap_apply),
      .o_walk_we             (walk_we),
      .o_walk_wdata          (walk_wdata),
      .i_walk_pos            (walk_pos),
      .i_early_trigger       (early_trigger),
      .i_trigger_lost        (trigger_lost),
      .i_restart_skipped     (restart_skipped),
      .i_queue_count         (queue_count),
      .i_options             (options),
      .i_trigger_waiting     (trigger_waiting)
  );

  mbf_seq #(
      .HAS_COMPOUND(HAS_COMPOUND),
      .HAS_TAP     (HAS_TAP),
      .HAS_WAVE_TX (HAS_WAVE_TX)
  ) u_seq (
      .i_clk                 (i_clk),
      .i_rst_n               (unit_rst_n[RESET_SEQ]),
      .i_cfg                 (cfg),
      .i_tx_trigger          (i_tx_trigger),
      .i_tx_desc             (i_tx_desc),
      .i_sample_count        (sample_count),
      .i_gap_count           (gap_count),
      .i_adc_valid           (i_adc_valid),
      .o_req_valid           (req_valid),
      .o_req                 (req),
      .i_req_ready           (req_ready),
      .i_free_valid          (free_valid),
      .i_free_tag            (free_tag),
      .o_alloc               (alloc),
      .o_alloc_ctx           (alloc_ctx),
      .o_event               (line_event[EVENT_SEQ]),
      .o_seq_lt_req          (seq_lt_req),
      .o_seq_lt_index        (seq_lt_index),
      .i_seq_lt_gnt          (seq_lt_gnt),
      .i_seq_yield           (seq_yield),
      .i_seq_lt_rdata        (seq_lt_rdata),
      .i_seq_lt_written      (seq_lt_written),
      .i_seq_lt_written_index(seq_lt_written_index),
      .i_seq_entry0          (seq_entry0),
      .i_bank_active         (bank_active),
      .i_swap_pending        (swap_pending),
      .i_swap_frame          (swap_frame),
      .o_swap_apply          (swap_apply),
      .i_walk_we             (walk_we),
      .i_walk_wdata          (walk_wdata),
      .o_walk_pos            (walk_pos),
      .o_early_trigger       (early_trigger),
      .o_trigger_lost        (trigger_lost),
      .o_queue_count         (queue_count),
      .o_options             (options),
      .o_trigger_waiting     (trigger_waiting)
  );

  // --------------------------------------------------------------------------
  // Line context store
  // --------------------------------------------------------------------------
  logic      cfg_we;
  line_tag_t cfg_tag;
  line_cfg_t line_cfg_in;

  mbf_lctx #(
      .EVENT_SOURCES  (EVENT_SOURCES),
      .RELEASE_SOURCES(RELEASE_SOURCES)
  ) u_lctx (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n[RESET_LCTX]),
      .o_free_valid   (free_valid),
      .o_free_tag     (free_tag),
      .i_alloc        (alloc),
      .i_alloc_ctx    (alloc_ctx),
      .i_cfg_we       (cfg_we),
      .i_cfg_tag      (cfg_tag),
      .i_cfg          (line_cfg_in),
      .i_event        (line_event),
      .i_release_valid(release_valid),
      .i_release_tag  (release_tag),
      .o_tag_busy     (tag_busy),
      .o_line_ctx     (line_ctx),
      .o_line_cfg     (line_cfg),
      .o_line_status  (line_status)
  );

  // --------------------------------------------------------------------------
  // Channel conditioning
  // --------------------------------------------------------------------------
  logic                            cond_valid;
  timestamp_t                      cond_index;
  ring_sample_t [NUM_CHANNELS-1:0] cond_samples;

  mbf_cond u_cond (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n[RESET_COND]),
      .i_hp_bypass    (cfg.hp_bypass),
      .i_hp_shift     (cfg.hp_shift),
      .i_lane_map     (cfg.lane_map),
      .i_dead_channels(cfg.dead_channels),
      .i_adc_valid    (i_adc_valid),
      .i_adc_data     (i_adc_data),
      .i_adc_overrange(i_adc_overrange),
      .o_sample_count (sample_count),
      .o_gap_count    (gap_count),
      .o_valid        (cond_valid),
      .o_index        (cond_index),
      .o_samples      (cond_samples)
  );

  // --------------------------------------------------------------------------
  // Focusing delay engine
  // --------------------------------------------------------------------------
  logic                                                                 setup_entry_valid;
  line_tag_t                                                            setup_tag;
  bank_set_t                                                            setup_banks;
  line_entry_t                                                          setup_entry;
  spoint_t      [       NUM_BEAMS-1:0]                                  setup_origin;
  logic                                                                 setup_elem_valid;
  logic         [       CHANNEL_W-1:0]                                  setup_channel;
  element_t                                                             setup_elem;
  spoint_t                                                              setup_pos;
  logic                                                                 setup_done;
  logic                                                                 next_valid;
  timestamp_t                                                           next_ts;
  ptr_t         [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                next_ptr;
  logic                                                                 front_valid;
  marker_t                                                              front_marker;
  depth_index_t                                                         front_depth;
  timestamp_t                                                           line_ts;
  logic         [     GAP_COUNT_W-1:0]                                  line_gaps;
  logic                                                                 line_tap;
  logic         [NUM_TAP_CHANNELS-1:0][   CHANNEL_W-1:0]                line_tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                front_ptr;
  frac_t        [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                front_frac;
  logic         [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                active;
  apod_weight_t [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                weight;
  logic                                                                 ahead_valid;
  marker_t                                                              ahead_marker;
  timestamp_t                                                           ahead_ts;
  logic                                                                 ahead_tap;
  logic         [NUM_TAP_CHANNELS-1:0][   CHANNEL_W-1:0]                ahead_tap_channels;
  ptr_t         [    NUM_CHANNELS-1:0][   NUM_BEAMS-1:0]                ptr_ahead;
  logic         [                 1:0][NUM_CHANNELS-1:0][NUM_BEAMS-1:0] active_ahead;
  logic                                                                 dbuf_ready;
  logic                                                                 apod_ready;
  logic                                                                 advance;

  // --------------------------------------------------------------------------
  // Front enable
  // --------------------------------------------------------------------------
  // The front moves as one pipeline. Each unit takes its own copy of the
  // enable, so no single gate drives the whole front. The copies are kept
  // apart in synthesis, because merged copies would bring back that gate.
  (* keep *)logic                                                                 advance_delay;
  (* keep *)logic                                                                 advance_apod;
  (* keep *)logic                                                                 advance_dbuf;
  (* keep *)logic                                                                 advance_rot;

  assign advance       = front_valid && dbuf_ready && apod_ready;
  assign advance_delay = front_valid && dbuf_ready && apod_ready;
  assign advance_apod  = front_valid && dbuf_ready && apod_ready;
  assign advance_dbuf  = front_valid && dbuf_ready && apod_ready;
  assign advance_rot   = front_valid && dbuf_ready && apod_ready;

  mbf_delay #(
      .HAS_TAP    (HAS_TAP),
      .HAS_WAVE_TX(HAS_WAVE_TX)
  ) u_delay (
      .i_clk               (i_clk),
      .i_rst_n             (unit_rst_n[RESET_DELAY]),
      .i_req_valid         (req_valid),
      .i_req               (req),
      .o_req_ready         (req_ready),
      .o_lt_req            (lt_req),
      .o_lt_bank           (lt_bank),
      .o_lt_index          (lt_index),
      .o_lt_word           (lt_word),
      .i_lt_gnt            (lt_gnt),
      .i_lt_rvalid         (lt_rvalid),
      .i_lt_rdata          (lt_rdata),
      .o_geo_req           (geo_req),
      .o_geo_bank          (geo_bank),
      .o_geo_element       (geo_element),
      .i_geo_gnt           (geo_gnt),
      .i_geo_rvalid        (geo_rvalid),
      .i_geo_rdata         (geo_rdata),
      .i_geo_scale         (geo_scale),
      .o_setup_entry_valid (setup_entry_valid),
      .o_setup_tag         (setup_tag),
      .o_setup_banks       (setup_banks),
      .o_setup_entry       (setup_entry),
      .o_setup_origin      (setup_origin),
      .o_setup_elem_valid  (setup_elem_valid),
      .o_setup_channel     (setup_channel),
      .o_setup_elem        (setup_elem),
      .o_setup_pos         (setup_pos),
      .o_setup_done        (setup_done),
      .o_cfg_we            (cfg_we),
      .o_cfg_tag           (cfg_tag),
      .o_cfg               (line_cfg_in),
      .o_next_valid        (next_valid),
      .o_next_ts           (next_ts),
      .o_next_ptr          (next_ptr),
      .o_front_valid       (front_valid),
      .o_front_marker      (front_marker),
      .o_front_depth       (front_depth),
      .o_line_ts           (line_ts),
      .o_line_gaps         (line_gaps),
      .o_line_tap          (line_tap),
      .o_line_tap_channels (line_tap_channels),
      .o_ptr               (front_ptr),
      .o_frac              (front_frac),
      .i_active            (active),
      .i_advance           (advance_delay),
      .o_ahead_valid       (ahead_valid),
      .o_ahead_marker      (ahead_marker),
      .o_ahead_ts          (ahead_ts),
      .o_ahead_tap         (ahead_tap),
      .o_ahead_tap_channels(ahead_tap_channels),
      .o_ptr_ahead         (ptr_ahead),
      .o_event             (line_event[EVENT_DELAY]),
      .o_setup_event       (line_event[EVENT_SETUP])
  );

  // --------------------------------------------------------------------------
  // Aperture and apodization engine
  // --------------------------------------------------------------------------
  mbf_apod u_apod (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_APOD]),
      .i_apod_table       (apod_table),
      .i_setup_entry_valid(setup_entry_valid),
      .i_setup_tag        (setup_tag),
      .i_setup_banks      (setup_banks),
      .i_setup_entry      (setup_entry),
      .i_setup_origin     (setup_origin),
      .i_setup_elem_valid (setup_elem_valid),
      .i_setup_channel    (setup_channel),
      .i_setup_elem       (setup_elem),
      .i_setup_pos        (setup_pos),
      .i_setup_done       (setup_done),
      .i_front_valid      (front_valid),
      .i_front_marker     (front_marker),
      .i_front_depth      (front_depth),
      .i_advance          (advance_apod),
      .o_ready            (apod_ready),
      .o_weight           (weight),
      .o_active           (active),
      .i_ahead_valid      (ahead_valid),
      .i_ahead_marker     (ahead_marker),
      .o_active_ahead     (active_ahead)
  );

  // --------------------------------------------------------------------------
  // Channel delay buffer
  // --------------------------------------------------------------------------
  logic                                               window_valid;
  marker_t                                            window_marker;
  ring_sample_t [    NUM_CHANNELS-1:0][NUM_BEAMS-1:0] window_sample;
  logic                                               tap_valid;
  marker_t                                            tap_marker;
  ring_sample_t [NUM_TAP_CHANNELS-1:0]                tap_samples;

  mbf_dbuf u_dbuf (
      .i_clk               (i_clk),
      .i_rst_n             (unit_rst_n[RESET_DBUF]),
      .i_valid             (cond_valid),
      .i_index             (cond_index),
      .i_samples           (cond_samples),
      .i_gap_count         (gap_count),
      .i_next_valid        (next_valid),
      .i_next_ts           (next_ts),
      .i_next_ptr          (next_ptr),
      .i_front_valid       (front_valid),
      .i_front_marker      (front_marker),
      .i_line_ts           (line_ts),
      .i_line_gaps         (line_gaps),
      .i_line_tap          (line_tap),
      .i_line_tap_channels (line_tap_channels),
      .i_ptr               (front_ptr),
      .i_active            (active),
      .i_advance           (advance_dbuf),
      .o_ready             (dbuf_ready),
      .i_ahead_token       (ahead_marker.token),
      .i_ahead_ts          (ahead_ts),
      .i_ahead_tap         (ahead_tap),
      .i_ahead_tap_channels(ahead_tap_channels),
      .i_ptr_ahead         (ptr_ahead),
      .i_active_ahead      (active_ahead),
      .o_valid             (window_valid),
      .o_marker            (window_marker),
      .o_sample            (window_sample),
      .o_tap_valid         (tap_valid),
      .o_tap_marker        (tap_marker),
      .o_tap_samples       (tap_samples),
      .o_event             (line_event[EVENT_DBUF])
  );

  // --------------------------------------------------------------------------
  // Phase rotation and summation
  // --------------------------------------------------------------------------
  logic                                        rot_valid;
  marker_t                                     rot_marker;
  product_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] rot_i;
  product_t  [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] rot_q;
  logic                                        sum_valid;
  marker_t                                     sum_marker;
  beam_sum_t [   NUM_BEAMS-1:0]                sum_i;
  beam_sum_t [   NUM_BEAMS-1:0]                sum_q;

  mbf_rot u_rot (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_ROT]),
      .i_filter_bank      (filter_bank),
      .i_setup_entry_valid(setup_entry_valid),
      .i_setup_tag        (setup_tag),
      .i_setup_banks      (setup_banks),
      .i_setup_entry      (setup_entry),
      .i_front_valid      (front_valid),
      .i_front_marker     (front_marker),
      .i_front_depth      (front_depth),
      .i_frac             (front_frac),
      .i_weight           (weight),
      .i_advance          (advance_rot),
      .i_valid            (window_valid),
      .i_marker           (window_marker),
      .i_sample           (window_sample),
      .o_valid            (rot_valid),
      .o_marker           (rot_marker),
      .o_prod_i           (rot_i),
      .o_prod_q           (rot_q)
  );

  mbf_sum u_sum (
      .i_clk   (i_clk),
      .i_rst_n (unit_rst_n[RESET_SUM]),
      .i_valid (rot_valid),
      .i_marker(rot_marker),
      .i_prod_i(rot_i),
      .i_prod_q(rot_q),
      .o_valid (sum_valid),
      .o_marker(sum_marker),
      .o_sum_i (sum_i),
      .o_sum_q (sum_q)
  );

  // --------------------------------------------------------------------------
  // Beam filter
  // --------------------------------------------------------------------------
  logic                     filt_valid;
  marker_t                  filt_marker;
  iq_pair_t [NUM_BEAMS-1:0] filt_iq;

  mbf_bfilt u_bfilt (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RESET_BFILT]),
      .i_filter_bank(filter_bank),
      .i_line_ctx   (line_ctx),
      .i_line_cfg   (line_cfg),
      .i_valid      (sum_valid),
      .i_marker     (sum_marker),
      .i_sum_i      (sum_i),
      .i_sum_q      (sum_q),
      .o_valid      (filt_valid),
      .o_marker     (filt_marker),
      .o_iq         (filt_iq),
      .o_event      (line_event[EVENT_BFILT])
  );

  // --------------------------------------------------------------------------
  // Compounding accumulator
  // --------------------------------------------------------------------------
  logic                     out_valid;
  marker_t                  out_marker;
  iq_pair_t [NUM_BEAMS-1:0] out_iq;

  if (HAS_COMPOUND) begin : g_comp
    localparam int RESET_COMP = RESET_BASE;

    mbf_comp u_comp (
        .i_clk          (i_clk),
        .i_rst_n        (unit_rst_n[RESET_COMP]),
        .i_line_ctx     (line_ctx),
        .i_line_cfg     (line_cfg),
        .i_line_status  (line_status),
        .i_valid        (filt_valid),
        .i_marker       (filt_marker),
        .i_iq           (filt_iq),
        .o_valid        (out_valid),
        .o_marker       (out_marker),
        .o_iq           (out_iq),
        .o_event        (line_event[EVENT_COMP]),
        .o_release_valid(release_valid[RELEASE_COMP]),
        .o_release_tag  (release_tag[RELEASE_COMP])
    );
  end else begin : g_no_comp
    assign out_valid = filt_valid;
    assign out_marker = filt_marker;
    assign out_iq = filt_iq;
    assign line_event[EVENT_COMP] = '0;
    assign release_valid[RELEASE_COMP] = 1'b0;
    assign release_tag[RELEASE_COMP] = '0;
  end

  // --------------------------------------------------------------------------
  // Channel-data tap, delayed to the beam path's latency
  // --------------------------------------------------------------------------
  logic                                tap_out_valid;
  marker_t                             tap_out_marker;
  ring_sample_t [NUM_TAP_CHANNELS-1:0] tap_out_samples;

  if (HAS_TAP) begin : g_tap
    localparam int BACK_LATENCY = ROT_LATENCY + SUM_LATENCY + BFILT_LATENCY +
        (HAS_COMPOUND ? COMP_LATENCY : 0);
    localparam int RESET_TAP = RESET_BASE + int'(HAS_COMPOUND);

    mbf_tap_delay #(
        .LATENCY(BACK_LATENCY)
    ) u_tap_delay (
        .i_clk    (i_clk),
        .i_rst_n  (unit_rst_n[RESET_TAP]),
        .i_valid  (tap_valid),
        .i_marker (tap_marker),
        .i_samples(tap_samples),
        .o_valid  (tap_out_valid),
        .o_marker (tap_out_marker),
        .o_samples(tap_out_samples)
    );
  end else begin : g_no_tap
    // The delay buffer keeps its tap port, which this build leaves unread
    logic unused_tap;

    assign unused_tap = ^{tap_valid, tap_marker, tap_samples};
    assign tap_out_valid = 1'b0;
    assign tap_out_marker = '0;
    assign tap_out_samples = '0;
  end

  // --------------------------------------------------------------------------
  // Output DMA
  // --------------------------------------------------------------------------
  logic dma_awvalid;
  logic dma_wvalid;
  logic dma_bready;

  mbf_dma u_dma (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_DMA]),
      .i_cfg            (cfg),
      .i_line_ctx       (line_ctx),
      .i_line_cfg       (line_cfg),
      .i_line_status    (line_status),
      .i_valid          (out_valid),
      .i_marker         (out_marker),
      .i_iq             (out_iq),
      .i_tap_valid      (tap_out_valid),
      .i_tap_marker     (tap_out_marker),
      .i_tap_samples    (tap_out_samples),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awsize         (o_awsize),
      .o_awburst        (o_awburst),
      .o_awlock         (o_awlock),
      .o_awcache        (o_awcache),
      .o_awprot         (o_awprot),
      .o_awqos          (o_awqos),
      .o_awvalid        (dma_awvalid),
      .i_awready        (i_awready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_wlast          (o_wlast),
      .o_wvalid         (dma_wvalid),
      .i_wready         (i_wready),
      .i_bid            (i_bid),
      .i_bresp          (i_bresp),
      .i_bvalid         (i_bvalid),
      .o_bready         (dma_bready),
      .o_event          (line_event[EVENT_DMA]),
      .o_desc_event     (desc_event),
      .o_restart_skipped(restart_skipped),
      .o_release_valid  (release_valid[RELEASE_DMA]),
      .o_release_tag    (release_tag[RELEASE_DMA])
  );

  // --------------------------------------------------------------------------
  // Handshake outputs in reset
  // --------------------------------------------------------------------------
  // The units leave normal values on these outputs in the cycle after the
  // port is first sampled low, and only reset them at the next edge. Each is
  // held low by its own reset copy in that cycle, so no transfer completes
  // at the edge that resets the unit behind it.
  assign o_prdata  = port_rst_n[PORT_PRDATA] ? regs_prdata : '0;
  assign o_pready  = regs_pready && port_rst_n[PORT_PREADY];
  assign o_pslverr = regs_pslverr && port_rst_n[PORT_PSLVERR];
  assign o_irq     = regs_irq && port_rst_n[PORT_IRQ];
  assign o_awvalid = dma_awvalid && port_rst_n[PORT_AWVALID];
  assign o_wvalid  = dma_wvalid && port_rst_n[PORT_WVALID];
  assign o_bready  = dma_bready && port_rst_n[PORT_BREADY];

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Checked against the register unit's copy, from the second edge on, when
  // every copy has sampled the port once
  a_ports_quiet_in_reset :
  assert property (@(posedge i_clk) 1'b1 |=> unit_rst_n[RESET_REGS] || (
      !o_pready && !o_pslverr && o_prdata == '0 && !o_irq &&
      !o_awvalid && !o_wvalid && !o_bready))
  else $error("a handshake output is high while the reset register is asserted");

  logic check_rst_n;

  assign check_rst_n = unit_rst_n[RESET_DBUF];

  a_one_stream_at_dma :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) !(out_valid && tap_out_valid))
  else $error("beam and tap beats met at the DMA");

  a_advance_needs_front :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) advance |-> front_valid);

  // The activity formed a cycle ahead agrees with that of this cycle
  a_active_ahead :
  assert property (@(posedge i_clk) disable iff (!check_rst_n) $past(
      check_rst_n
  ) && front_valid |-> active == $past(
      advance ? active_ahead[1] : active_ahead[0]
  ));

  // --------------------------------------------------------------------------
  // Line switch
  // --------------------------------------------------------------------------
  // The cycles lost between two lines count from the latest of the previous
  // beat with a last marker, the next line's setup done, and the last cycle
  // in which its start beat waited for a sample not yet in the ring.
  localparam int SWITCH_CYCLES = 16;

  logic                                   start_beat;
  logic                                   start_data_ready;
  logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] switch_need;
  logic                                   switch_open_r;
  int                                     switch_lost_r;

  assign start_beat = front_valid && front_marker.start && !front_marker.token;

  always_comb begin
    start_data_ready = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        switch_need[c][b] = line_tap ? 1'b0 : active[c][b];
      end
    end
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      switch_need[line_tap_channels[t]][0] |= line_tap;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (switch_need[c][b] && $signed(
                u_dbuf.ring_count_r - (line_ts + timestamp_t'(front_ptr[c][b]))
            ) <= 0) begin
          start_data_ready = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!check_rst_n) begin
      switch_open_r <= 1'b0;
      switch_lost_r <= 0;
    end else if ((advance && front_marker.last) || setup_done
                 || (start_beat && !start_data_ready)) begin
      switch_open_r <= 1'b1;
      switch_lost_r <= 0;
    end else begin
      if (advance && start_beat) begin
        switch_open_r <= 1'b0;
      end
      switch_lost_r <= switch_lost_r + 1;
    end
  end

  a_line_switch :
  assert property (@(posedge i_clk) disable iff (!check_rst_n)
                   switch_open_r && advance && start_beat |-> switch_lost_r <= SWITCH_CYCLES)
  else $error("line switch lost %0d cycles", switch_lost_r);
`endif

endmodule
