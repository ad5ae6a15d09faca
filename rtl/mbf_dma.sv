// ============================================================================
// mbf_dma.sv : output DMA, frame ring and line descriptors
// ============================================================================

module mbf_dma
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the ring settings and the enable are used here
    // verilator lint_off UNUSEDSIGNAL
    input  regs_cfg_t                           i_cfg,
    input  line_ctx_t    [       LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [       LINE_TAGS-1:0] i_line_cfg,
    input  line_status_t [       LINE_TAGS-1:0] i_line_status,
    // verilator lint_on UNUSEDSIGNAL
    // Beam stream
    input  logic                                i_valid,
    input  marker_t                             i_marker,
    input  iq_pair_t     [       NUM_BEAMS-1:0] i_iq,
    // Tap stream
    input  logic                                i_tap_valid,
    input  marker_t                             i_tap_marker,
    input  ring_sample_t [NUM_TAP_CHANNELS-1:0] i_tap_samples,
    // AXI4 write master
    output logic         [        AXI_ID_W-1:0] o_awid,
    output logic         [      AXI_ADDR_W-1:0] o_awaddr,
    output logic         [                 7:0] o_awlen,
    output logic         [                 2:0] o_awsize,
    output logic         [                 1:0] o_awburst,
    output logic                                o_awlock,
    output logic         [                 3:0] o_awcache,
    output logic         [                 2:0] o_awprot,
    output logic         [                 3:0] o_awqos,
    output logic                                o_awvalid,
    input  logic                                i_awready,
    output logic         [      AXI_DATA_W-1:0] o_wdata,
    output logic         [      AXI_STRB_W-1:0] o_wstrb,
    output logic                                o_wlast,
    output logic                                o_wvalid,
    input  logic                                i_wready,
    input  logic         [        AXI_ID_W-1:0] i_bid,
    // EXOKAY is never expected, so only the error bit counts
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [                 1:0] i_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                i_bvalid,
    output logic                                o_bready,
    // OVERFLOW and AXI drops
    output line_event_t                         o_event,
    // One per descriptor, final state written and acknowledged
    output desc_event_t                         o_desc_event,
    output logic                                o_release_valid,
    output line_tag_t                           o_release_tag
);

  // One line record per tag, so a record is always free for a new line
  localparam int RECORDS = LINE_TAGS;
  localparam int REC_W = $clog2(RECORDS);
  localparam int REC_PTR_W = REC_W + 1;
  localparam int RESP_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int RESP_PTR_W = $clog2(RESP_DEPTH) + 1;
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING) + 1;

  typedef logic [REC_W-1:0] rec_index_t;

  typedef struct packed {
    resp_kind_e  kind;
    rec_index_t  rec;
    drop_cause_e cause;
    line_flags_t flags;
  } resp_entry_t;

  typedef enum logic [2:0] {
    A_IDLE,
    A_BUILD,
    A_IPD,
    A_WAIT,
    A_DATA,
    A_ADVANCE
  } a_state_e;

  typedef enum logic [2:0] {
    F_IDLE,
    F_BUILD,
    F_FINAL,
    F_BUSY_BUILD,
    F_BUSY
  } f_state_e;

  // ==========================================================================
  // Ring settings
  // ==========================================================================
  // The settings are static while the block runs, so they are registered
  // here to keep the address adders off the input ports.
  logic [      31:0] ring_base;
  logic [      31:0] slot_stride;
  logic [      31:0] desc_base;
  logic [SLOT_W-1:0] slot_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base   <= '0;
      slot_stride <= '0;
      desc_base   <= '0;
      slot_count  <= '0;
    end else begin
      ring_base   <= {i_cfg.ring_base[31:BURST_BYTE_BITS], {BURST_BYTE_BITS{1'b0}}};
      slot_stride <= {i_cfg.slot_stride[31:BURST_BYTE_BITS], {BURST_BYTE_BITS{1'b0}}};
      desc_base   <= {i_cfg.desc_base[31:DESC_BYTE_BITS], {DESC_BYTE_BITS{1'b0}}};
      slot_count  <= i_cfg.slot_count;
    end
  end

  // A slot count of zero behaves as one
  function automatic desc_pos_t advance(desc_pos_t pos, logic [SLOT_W-1:0] count,
                                        logic [31:0] stride);
    desc_pos_t next;
    next.seq = pos.seq + 1'b1;
    if ({1'b0, pos.slot} + 1'b1 >= {1'b0, count}) begin
      next.slot   = '0;
      next.offset = '0;
    end else begin
      next.slot   = pos.slot + 1'b1;
      next.offset = pos.offset + stride;
    end
    return next;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] desc_address(logic [AXI_ADDR_W-1:0] base,
                                                         logic [SLOT_W-1:0] slot);
    return base + {{(AXI_ADDR_W - SLOT_W - DESC_BYTE_BITS) {1'b0}}, slot, {DESC_BYTE_BITS{1'b0}}};
  endfunction

  // ==========================================================================
  // Input stage and packer
  // ==========================================================================
  logic                             pk_open;
  line_tag_t                        pk_open_tag;
  logic                             pk_open_token;
  logic                             pk_open_busy;
  logic                             pk_update;
  logic        [  WORD_COUNT_W-1:0] pk_words;
  logic        [SAMPLE_COUNT_W-1:0] pk_samples;
  logic                             pk_ended;
  drop_cause_e                      pk_cause;
  logic                             pk_overflow;
  logic                             ram_wr_en;
  logic        [   FIFO_ADDR_W-1:0] ram_wr_addr;
  logic        [    AXI_DATA_W-1:0] ram_wr_data;
  logic        [    FIFO_PTR_W-1:0] ram_wr_ptr;
  logic                             ram_rd_en;
  logic        [   FIFO_ADDR_W-1:0] ram_rd_addr;
  logic        [    AXI_DATA_W-1:0] ram_rd_data;
  logic                             ram_pop;
  logic                             open_axi_error;

  mbf_dma_pack u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_stride   (slot_stride),
      .i_line_ctx      (i_line_ctx),
      .i_line_cfg      (i_line_cfg),
      .i_line_status   (i_line_status),
      .i_valid         (i_valid),
      .i_marker        (i_marker),
      .i_iq            (i_iq),
      .i_tap_valid     (i_tap_valid),
      .i_tap_marker    (i_tap_marker),
      .i_tap_samples   (i_tap_samples),
      .i_open_axi_error(open_axi_error),
      .o_open          (pk_open),
      .o_open_tag      (pk_open_tag),
      .o_open_token    (pk_open_token),
      .o_open_busy     (pk_open_busy),
      .o_update        (pk_update),
      .o_words         (pk_words),
      .o_samples       (pk_samples),
      .o_ended         (pk_ended),
      .o_cause         (pk_cause),
      .o_overflow      (pk_overflow),
      .o_ram_wr_en     (ram_wr_en),
      .o_ram_wr_addr   (ram_wr_addr),
      .o_ram_wr_data   (ram_wr_data),
      .o_ram_wr_ptr    (ram_wr_ptr),
      .i_ram_pop       (ram_pop)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  mbf_ram_tp #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Line records
  // ==========================================================================
  line_tag_t   [  RECORDS-1:0]                     rec_tag_r;
  logic        [  RECORDS-1:0]                     rec_token_r;
  logic        [  RECORDS-1:0]                     rec_busy_r;
  logic        [  RECORDS-1:0]                     rec_restart_r;
  logic        [  RECORDS-1:0]                     rec_ended_r;
  logic        [  RECORDS-1:0]                     rec_axi_error_r;
  logic        [  RECORDS-1:0]                     rec_ipd_acked_r;
  logic        [  RECORDS-1:0]                     rec_issue_done_r;
  logic        [  RECORDS-1:0]                     rec_event_r;
  logic        [  RECORDS-1:0][  WORD_COUNT_W-1:0] rec_words_r;
  logic        [  RECORDS-1:0][SAMPLE_COUNT_W-1:0] rec_samples_r;
  drop_cause_e [  RECORDS-1:0]                     rec_cause_r;
  logic        [  RECORDS-1:0][ OUTSTANDING_W-1:0] rec_outstanding_r;
  logic        [  RECORDS-1:0]                     rec_dropped;

  logic        [REC_PTR_W-1:0]                     head_r;
  logic        [REC_PTR_W-1:0]                     tail_r;
  logic        [REC_PTR_W-1:0]                     a_ptr_r;
  logic        [REC_PTR_W-1:0]                     f_ptr_r;
  rec_index_t                                      open_r;
  rec_index_t                                      head_index;
  rec_index_t                                      update_index;
  logic                                            enable_r;
  logic                                            restart_pending_r;

  assign head_index   = head_r[REC_W-1:0];
  assign update_index = pk_open ? head_index : open_r;

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      rec_dropped[r] = (rec_cause_r[r] != DROP_NONE) || rec_axi_error_r[r];
    end
  end

  assign open_axi_error = rec_axi_error_r[open_r];

  // Numbering restarts at the first line after the block is enabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= 1'b0;
      restart_pending_r <= 1'b0;
    end else begin
      enable_r <= i_cfg.enable;
      if (i_cfg.enable && !enable_r) begin
        restart_pending_r <= 1'b1;
      end else if (pk_open) begin
        restart_pending_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Address cursor: in-progress descriptor, then data bursts
  // ==========================================================================
  localparam int AHEAD_W = $clog2(2 * RECORDS) + 1;

  // With a short ring the address cursor can reach a descriptor entry whose
  // previous line still waits for its final descriptor. Its in-progress
  // descriptor is held until that final one has been issued, or the final
  // one would land on top of it.
  logic [AHEAD_W-1:0] ahead_r;
  logic               entry_free_r;
  logic [ SLOT_W-1:0] ring_slots;

  assign ring_slots = (slot_count == '0) ? SLOT_W'(1) : slot_count;

  a_state_e                      a_state_r;
  desc_pos_t                     a_pos_r;
  rec_index_t                    a_index;
  line_tag_t                     a_tag_r;
  logic       [WORD_COUNT_W-1:0] a_issued_r;
  logic                          a_second_r;
  logic       [  AXI_ADDR_W-1:0] a_slot_addr_r;
  logic       [  AXI_ADDR_W-1:0] a_desc_addr_r;
  logic       [  AXI_ADDR_W-1:0] a_data_addr_r;
  desc_t                         a_desc_r;
  desc_t                         a_desc;
  logic                          a_finish;

  assign a_index  = a_ptr_r[REC_W-1:0];
  assign a_finish = a_state_r == A_ADVANCE && !(rec_busy_r[a_index] && !a_second_r);

  // Burst decisions take two registers: a snapshot of the record, then the
  // request. A request is therefore held off for one cycle after each grant
  // and after the in-progress acknowledge, when it may be out of date.
  logic [WORD_COUNT_W-1:0] snap_words_r;
  logic                    snap_ended_r;
  logic                    snap_dropped_r;
  logic [WORD_COUNT_W-1:0] snap_avail;
  logic                    snap_full;
  logic                    snap_some;
  logic [  WORD_COUNT_W:0] a_issued_burst_r;
  logic [WORD_COUNT_W-1:0] req_words_r;
  logic [WORD_COUNT_W-1:0] req_avail_r;
  logic [ BURST_LEN_W-1:0] req_len_r;
  logic                    req_full_r;
  logic                    req_data_r;
  logic                    req_discard_r;
  logic                    req_finish_r;
  logic                    hold_r;
  logic                    a_req_ok;
  logic                    a_ipd_req;
  logic                    a_data_req;
  logic                    a_discard_req;

  // The compares use the word counts directly, and the difference is only data
  assign snap_avail    = snap_words_r - a_issued_r;
  assign snap_full     = {1'b0, snap_words_r} >= a_issued_burst_r;
  assign snap_some     = snap_words_r != a_issued_r;
  assign a_req_ok      = a_state_r == A_DATA && !hold_r;
  assign a_ipd_req     = a_state_r == A_IPD && entry_free_r;
  assign a_data_req    = a_req_ok && req_data_r;
  assign a_discard_req = a_req_ok && req_discard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_words_r   <= '0;
      snap_ended_r   <= 1'b0;
      snap_dropped_r <= 1'b0;
      req_words_r    <= '0;
      req_avail_r    <= '0;
      req_len_r      <= '0;
      req_full_r     <= 1'b0;
      req_data_r     <= 1'b0;
      req_discard_r  <= 1'b0;
      req_finish_r   <= 1'b0;
      entry_free_r   <= 1'b0;
    end else begin
      snap_words_r   <= rec_words_r[a_index];
      snap_ended_r   <= rec_ended_r[a_index];
      snap_dropped_r <= rec_dropped[a_index];
      req_words_r    <= snap_words_r;
      req_avail_r    <= snap_avail;
      req_len_r      <= snap_full ? BURST_LEN_W'(AXI_BURST_BEATS) : snap_avail[BURST_LEN_W-1:0];
      req_full_r     <= snap_full;
      req_data_r     <= !snap_dropped_r && (snap_full || (snap_ended_r && snap_some));
      req_discard_r  <= snap_dropped_r && snap_some;
      req_finish_r   <= snap_ended_r && !snap_some;
      entry_free_r   <= SLOT_W'(ahead_r) < ring_slots;
    end
  end

  always_ff @(posedge i_clk) begin
    a_data_addr_r <= a_slot_addr_r + {
      {(AXI_ADDR_W - WORD_COUNT_W - WORD_BYTE_BITS) {1'b0}}, a_issued_r, {WORD_BYTE_BITS{1'b0}}
    };
  end

  // In-progress descriptor
  always_comb begin
    a_desc                   = '0;
    a_desc.seq               = a_pos_r.seq;
    a_desc.timestamp         = i_line_ctx[a_tag_r].timestamp;
    a_desc.index             = i_line_ctx[a_tag_r].index;
    a_desc.state             = DESC_IN_PROGRESS;
    a_desc.cause             = DROP_NONE;
    a_desc.members_minus_one = i_line_cfg[a_tag_r].comp_members_minus_one;
    a_desc.beams_minus_one   = i_line_cfg[a_tag_r].beams_minus_one;
    a_desc.out_mode          = i_line_cfg[a_tag_r].out_mode;
  end

  // ==========================================================================
  // Final cursor: final and BUSY descriptors
  // ==========================================================================
  // Descriptors use a few fields of the line's context and settings
  // verilator lint_off UNUSEDSIGNAL
  line_ctx_t                     f_ctx;
  line_cfg_t                     f_cfg;
  // verilator lint_on UNUSEDSIGNAL
  f_state_e                      f_state_r;
  desc_pos_t                     f_pos_r;
  rec_index_t                    f_index;
  line_tag_t                     f_tag_r;
  logic                          f_ready;
  logic                          f_req;
  line_status_t                  f_status;
  drop_cause_e                   f_local_cause;
  drop_cause_e                   f_cause;
  desc_t                         f_final_desc;
  desc_t                         f_busy_desc;
  desc_t                         f_desc_r;
  logic         [AXI_ADDR_W-1:0] f_addr_r;
  drop_cause_e                   f_cause_r;
  line_flags_t                   f_flags_r;

  assign f_index = f_ptr_r[REC_W-1:0];
  assign f_req = f_state_r == F_FINAL || f_state_r == F_BUSY;
  assign f_ready = (f_ptr_r != a_ptr_r) && rec_issue_done_r[f_index] &&
      (rec_outstanding_r[f_index] == '0) && !rec_event_r[f_index];

  always_comb begin
    f_ctx    = i_line_ctx[f_tag_r];
    f_cfg    = i_line_cfg[f_tag_r];
    f_status = i_line_status[f_tag_r];

    // The context store may not yet hold this unit's own drop, so the local
    // cause stands in when it shows none.
    if (rec_cause_r[f_index] != DROP_NONE) begin
      f_local_cause = rec_cause_r[f_index];
    end else if (rec_axi_error_r[f_index]) begin
      f_local_cause = DROP_AXI;
    end else begin
      f_local_cause = DROP_NONE;
    end

    // A token that closes an abandoned compounding group carries its cause
    // in the status, not in the context
    if (rec_token_r[f_index]) begin
      f_cause = (f_ctx.cause != DROP_NONE) ? f_ctx.cause : f_status.cause;
    end else if (f_status.cause != DROP_NONE) begin
      f_cause = f_status.cause;
    end else begin
      f_cause = f_local_cause;
    end

    f_final_desc                 = '0;
    f_final_desc.seq             = f_pos_r.seq;
    f_final_desc.timestamp       = f_ctx.timestamp;
    f_final_desc.index           = f_ctx.index;
    f_final_desc.samples         = rec_samples_r[f_index];
    f_final_desc.overrange_count = f_status.overrange_count;
    f_final_desc.flags           = f_status.flags;
    f_final_desc.cause           = f_cause;
    if (rec_token_r[f_index]) begin
      f_final_desc.state = DESC_DROPPED;
    end else begin
      f_final_desc.state             = (f_cause == DROP_NONE) ? DESC_COMPLETE : DESC_DROPPED;
      f_final_desc.members_minus_one = f_cfg.comp_members_minus_one;
      f_final_desc.beams_minus_one   = f_cfg.beams_minus_one;
      f_final_desc.out_mode          = f_cfg.out_mode;
    end

    // The run count of rejected triggers takes the overrange count field
    f_busy_desc                 = '0;
    f_busy_desc.seq             = f_pos_r.seq;
    f_busy_desc.timestamp       = f_ctx.reject_timestamp;
    f_busy_desc.index           = f_ctx.reject_index;
    f_busy_desc.overrange_count = OVR_COUNT_W'(f_ctx.rejects);
    f_busy_desc.state           = DESC_DROPPED;
    f_busy_desc.cause           = DROP_BUSY;
  end

  // ==========================================================================
  // Issue arbitration, address channel and response queue
  // ==========================================================================
  logic                         aw_free;
  logic                         aw_ok;
  logic                         wq_ready;
  logic                         f_grant;
  logic                         a_grant_ipd;
  logic                         a_grant_data;
  logic                         a_grant_discard;
  logic                         aw_load;
  logic                         awvalid_r;
  logic        [AXI_ADDR_W-1:0] awaddr_r;
  logic        [           7:0] awlen_r;
  logic        [AXI_ADDR_W-1:0] aw_addr;
  logic        [           7:0] aw_len;
  logic                         wq_push;
  wcmd_t                        wq_cmd;

  resp_entry_t [RESP_DEPTH-1:0] resp_r;
  logic        [RESP_PTR_W-1:0] resp_wr_r;
  logic        [RESP_PTR_W-1:0] resp_rd_r;
  logic        [RESP_PTR_W-1:0] resp_count;
  resp_entry_t                  resp_push_entry;
  resp_entry_t                  b_entry;
  logic                         b_fire;
  logic                         b_error;
  logic                         bready_r;

  assign resp_count      = resp_wr_r - resp_rd_r;
  assign aw_free         = !awvalid_r || i_awready;
  assign aw_ok           = aw_free && (resp_count < RESP_PTR_W'(RESP_DEPTH)) && wq_ready;

  assign f_grant         = f_req && aw_ok;
  assign a_grant_ipd     = a_ipd_req && aw_ok && !f_req;
  assign a_grant_data    = a_data_req && aw_ok && !f_req;
  assign a_grant_discard = a_discard_req && wq_ready && !f_req;
  assign aw_load         = f_grant || a_grant_ipd || a_grant_data;
  assign wq_push         = aw_load || a_grant_discard;

  // Payloads are chosen by registered state alone, so a grant only enables
  // the writes.
  always_comb begin
    wq_cmd          = '0;
    resp_push_entry = '0;
    aw_addr         = a_data_addr_r;
    aw_len          = 8'(req_len_r - 1'b1);
    if (f_req) begin
      wq_cmd.kind           = WCMD_DESC;
      wq_cmd.payload        = f_desc_r;
      aw_addr               = f_addr_r;
      aw_len                = '0;
      resp_push_entry.kind  = (f_state_r == F_BUSY) ? RESP_BUSY : RESP_FINAL;
      resp_push_entry.rec   = f_index;
      resp_push_entry.cause = f_cause_r;
      resp_push_entry.flags = f_flags_r;
    end else if (a_state_r == A_IPD) begin
      wq_cmd.kind          = WCMD_DESC;
      wq_cmd.payload       = a_desc_r;
      aw_addr              = a_desc_addr_r;
      aw_len               = '0;
      resp_push_entry.kind = RESP_IPD;
      resp_push_entry.rec  = a_index;
    end else if (req_data_r) begin
      wq_cmd.kind          = WCMD_DATA;
      wq_cmd.payload       = AXI_DATA_W'(req_len_r);
      resp_push_entry.kind = RESP_DATA;
      resp_push_entry.rec  = a_index;
    end else begin
      wq_cmd.kind    = WCMD_DISCARD;
      wq_cmd.payload = AXI_DATA_W'(req_avail_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      awaddr_r  <= '0;
      awlen_r   <= '0;
    end else if (aw_free) begin
      awvalid_r <= aw_load;
      awaddr_r  <= aw_addr;
      awlen_r   <= aw_len;
    end
  end

  assign o_awid    = '0;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awsize  = AXI_SIZE_16B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awlock  = 1'b0;
  assign o_awcache = AXI_CACHE_NONBUF;
  assign o_awprot  = 3'b000;
  assign o_awqos   = 4'd0;
  assign o_awvalid = awvalid_r;

  // ==========================================================================
  // Cursor state
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_r + AHEAD_W'(a_state_r == A_ADVANCE) - AHEAD_W'(f_grant);
    end
  end

  // The addresses follow the position every cycle, and the position holds
  // while they are used
  always_ff @(posedge i_clk) begin
    a_desc_addr_r <= desc_address(desc_base, a_pos_r.slot);
    a_slot_addr_r <= ring_base + a_pos_r.offset;
    f_addr_r      <= desc_address(desc_base, f_pos_r.slot);
    if (a_state_r == A_BUILD) begin
      a_desc_r <= a_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_state_r        <= A_IDLE;
      a_pos_r          <= '0;
      a_tag_r          <= '0;
      a_issued_r       <= '0;
      a_issued_burst_r <= (WORD_COUNT_W + 1)'(AXI_BURST_BEATS);
      a_second_r       <= 1'b0;
      a_ptr_r          <= '0;
      hold_r           <= 1'b0;
    end else begin
      hold_r <= a_grant_data || a_grant_discard;
      case (a_state_r)
        A_IDLE: begin
          if (a_ptr_r != head_r) begin
            if (rec_restart_r[a_index]) begin
              a_pos_r <= '0;
            end
            a_tag_r    <= rec_tag_r[a_index];
            a_issued_r <= '0;
            a_issued_burst_r <= (WORD_COUNT_W + 1)'(AXI_BURST_BEATS);
            a_second_r <= 1'b0;
            a_state_r  <= rec_token_r[a_index] ? A_ADVANCE : A_BUILD;
          end
        end
        A_BUILD: begin
          a_state_r <= A_IPD;
        end
        A_IPD: begin
          if (a_grant_ipd) begin
            a_state_r <= A_WAIT;
          end
        end
        A_WAIT: begin
          if (rec_ipd_acked_r[a_index]) begin
            hold_r    <= 1'b1;
            a_state_r <= A_DATA;
          end
        end
        A_DATA: begin
          // A burst shorter than 16 or a discard takes every word buffered
          if (a_grant_data && req_full_r) begin
            a_issued_r       <= a_issued_burst_r[WORD_COUNT_W-1:0];
            a_issued_burst_r <= a_issued_burst_r + (WORD_COUNT_W + 1)'(AXI_BURST_BEATS);
          end else if (a_grant_data || a_grant_discard) begin
            a_issued_r       <= req_words_r;
            a_issued_burst_r <= {1'b0, req_words_r} + (WORD_COUNT_W + 1)'(AXI_BURST_BEATS);
          end else if (a_req_ok && req_finish_r) begin
            a_state_r <= A_ADVANCE;
          end
        end
        A_ADVANCE: begin
          a_pos_r    <= advance(a_pos_r, slot_count, slot_stride);
          a_second_r <= 1'b1;
          if (a_finish) begin
            a_ptr_r   <= a_ptr_r + 1'b1;
            a_state_r <= A_IDLE;
          end
        end
        default: a_state_r <= A_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (f_state_r)
      F_BUILD: begin
        f_desc_r  <= f_final_desc;
        f_cause_r <= f_cause;
        f_flags_r <= f_status.flags;
      end
      F_BUSY_BUILD: begin
        f_desc_r  <= f_busy_desc;
        f_cause_r <= DROP_BUSY;
        f_flags_r <= '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_state_r <= F_IDLE;
      f_pos_r   <= '0;
      f_tag_r   <= '0;
      f_ptr_r   <= '0;
    end else begin
      case (f_state_r)
        F_IDLE: begin
          if (f_ready) begin
            if (rec_restart_r[f_index]) begin
              f_pos_r <= '0;
            end
            f_tag_r   <= rec_tag_r[f_index];
            f_state_r <= F_BUILD;
          end
        end
        F_BUILD: begin
          f_state_r <= F_FINAL;
        end
        F_FINAL: begin
          if (f_grant) begin
            f_pos_r <= advance(f_pos_r, slot_count, slot_stride);
            if (rec_busy_r[f_index]) begin
              f_state_r <= F_BUSY_BUILD;
            end else begin
              f_ptr_r   <= f_ptr_r + 1'b1;
              f_state_r <= F_IDLE;
            end
          end
        end
        F_BUSY_BUILD: begin
          f_state_r <= F_BUSY;
        end
        F_BUSY: begin
          if (f_grant) begin
            f_pos_r   <= advance(f_pos_r, slot_count, slot_stride);
            f_ptr_r   <= f_ptr_r + 1'b1;
            f_state_r <= F_IDLE;
          end
        end
        default: f_state_r <= F_IDLE;
      endcase
    end
  end

  // Write responses come back in issue order on the single ID
  assign b_fire  = i_bvalid && bready_r;
  assign b_error = i_bresp[1];
  assign b_entry = resp_r[resp_rd_r[RESP_PTR_W-2:0]];

  always_ff @(posedge i_clk) begin
    if (resp_count < RESP_PTR_W'(RESP_DEPTH)) begin
      resp_r[resp_wr_r[RESP_PTR_W-2:0]] <= resp_push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_wr_r <= '0;
      resp_rd_r <= '0;
      bready_r  <= 1'b0;
    end else begin
      resp_wr_r <= resp_wr_r + RESP_PTR_W'(aw_load);
      resp_rd_r <= resp_rd_r + RESP_PTR_W'(b_fire);
      bready_r  <= 1'b1;
    end
  end

  assign o_bready = bready_r;

  // ==========================================================================
  // Write-data channel
  // ==========================================================================
  mbf_dma_wchan u_wchan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (wq_push),
      .i_cmd        (wq_cmd),
      .o_cmd_ready  (wq_ready),
      .o_ram_rd_en  (ram_rd_en),
      .o_ram_rd_addr(ram_rd_addr),
      .i_ram_rd_data(ram_rd_data),
      .i_ram_wr_ptr (ram_wr_ptr),
      .o_ram_pop    (ram_pop),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready)
  );

  // ==========================================================================
  // Record updates
  // ==========================================================================
  logic       [RECORDS-1:0] alloc_vec;
  logic       [RECORDS-1:0] update_vec;
  logic       [RECORDS-1:0] ipd_ack_vec;
  logic       [RECORDS-1:0] axi_error_vec;
  logic       [RECORDS-1:0] data_inc_vec;
  logic       [RECORDS-1:0] data_dec_vec;
  logic       [RECORDS-1:0] issue_done_vec;
  logic       [RECORDS-1:0] event_set_vec;
  logic       [RECORDS-1:0] event_clear_vec;
  logic                     event_fire;
  rec_index_t               event_index;
  logic                     release_fire;

  always_comb begin
    event_fire  = 1'b0;
    event_index = '0;
    for (int r = RECORDS - 1; r >= 0; r--) begin
      if (rec_event_r[r]) begin
        event_fire  = 1'b1;
        event_index = rec_index_t'(r);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      alloc_vec[r] = pk_open && head_index == rec_index_t'(r);
      update_vec[r] = pk_update && update_index == rec_index_t'(r);
      ipd_ack_vec[r] = b_fire && b_entry.kind == RESP_IPD && b_entry.rec == rec_index_t'(r);
      axi_error_vec[r]   = b_fire && b_error && b_entry.rec == rec_index_t'(r) &&
          (b_entry.kind == RESP_IPD || b_entry.kind == RESP_DATA);
      data_inc_vec[r] = a_grant_data && a_index == rec_index_t'(r);
      data_dec_vec[r] = b_fire && b_entry.kind == RESP_DATA && b_entry.rec == rec_index_t'(r);
      issue_done_vec[r] = a_finish && a_index == rec_index_t'(r);
      event_set_vec[r] = (update_vec[r] && pk_overflow) || (axi_error_vec[r] && !rec_dropped[r]);
      event_clear_vec[r] = event_fire && event_index == rec_index_t'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_tag_r     <= '0;
      rec_token_r   <= '0;
      rec_busy_r    <= '0;
      rec_words_r   <= '0;
      rec_samples_r <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (alloc_vec[r]) begin
          rec_tag_r[r]   <= pk_open_tag;
          rec_token_r[r] <= pk_open_token;
          rec_busy_r[r]  <= pk_open_busy;
        end
        if (update_vec[r]) begin
          rec_words_r[r]   <= pk_words;
          rec_samples_r[r] <= pk_samples;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_restart_r <= '0;
      rec_ended_r   <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        rec_cause_r[r] <= DROP_NONE;
      end
      rec_axi_error_r   <= '0;
      rec_ipd_acked_r   <= '0;
      rec_issue_done_r  <= '0;
      rec_event_r       <= '0;
      rec_outstanding_r <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (alloc_vec[r]) begin
          rec_restart_r[r]     <= restart_pending_r;
          rec_axi_error_r[r]   <= 1'b0;
          rec_ipd_acked_r[r]   <= 1'b0;
          rec_issue_done_r[r]  <= 1'b0;
          rec_outstanding_r[r] <= '0;
          rec_event_r[r]       <= pk_overflow;
        end else begin
          if (axi_error_vec[r]) begin
            rec_axi_error_r[r] <= 1'b1;
          end
          if (ipd_ack_vec[r]) begin
            rec_ipd_acked_r[r] <= 1'b1;
          end
          if (issue_done_vec[r]) begin
            rec_issue_done_r[r] <= 1'b1;
          end
          rec_outstanding_r[r] <= rec_outstanding_r[r] + OUTSTANDING_W'(data_inc_vec[r]) -
              OUTSTANDING_W'(data_dec_vec[r]);
          if (event_set_vec[r]) begin
            rec_event_r[r] <= 1'b1;
          end else if (event_clear_vec[r]) begin
            rec_event_r[r] <= 1'b0;
          end
        end
        if (update_vec[r]) begin
          rec_ended_r[r] <= pk_ended;
          rec_cause_r[r] <= pk_cause;
        end
      end
    end
  end

  // ==========================================================================
  // Record pointers, events and releases
  // ==========================================================================
  assign release_fire = b_fire && ((b_entry.kind == RESP_FINAL && !rec_busy_r[b_entry.rec]) ||
      b_entry.kind == RESP_BUSY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r          <= '0;
      tail_r          <= '0;
      open_r          <= '0;
      o_event         <= '0;
      o_desc_event    <= '0;
      o_release_valid <= 1'b0;
      o_release_tag   <= '0;
    end else begin
      if (pk_open) begin
        head_r <= head_r + 1'b1;
        open_r <= head_index;
      end
      if (release_fire) begin
        tail_r <= tail_r + 1'b1;
      end

      o_event       <= '0;
      o_event.valid <= event_fire;
      if (event_fire) begin
        o_event.tag   <= rec_tag_r[event_index];
        o_event.cause <= (rec_cause_r[event_index] == DROP_OVERFLOW) ? DROP_OVERFLOW : DROP_AXI;
      end

      o_desc_event       <= '0;
      o_desc_event.valid <= b_fire && (b_entry.kind == RESP_FINAL || b_entry.kind == RESP_BUSY);
      if (b_fire) begin
        o_desc_event.cause      <= b_entry.cause;
        o_desc_event.desc_error <= b_error;
        o_desc_event.flags      <= b_entry.flags;
      end

      o_release_valid <= release_fire;
      o_release_tag   <= rec_tag_r[b_entry.rec];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [OUTSTANDING_W:0] aw_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + (OUTSTANDING_W + 1)'(o_awvalid && i_awready) - (OUTSTANDING_W + 1)'(b_fire);
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_open_r <= (OUTSTANDING_W + 1)'(AXI_MAX_OUTSTANDING) &&
      resp_count <= RESP_PTR_W'(RESP_DEPTH));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid |-> resp_count != '0 && i_bid == '0);

  a_record_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pk_open |-> REC_PTR_W'(head_r - tail_r) < REC_PTR_W'(RECORDS));

  // Slot data goes out only between an acknowledged in-progress descriptor
  // and the final one, so a slot is never written under a complete descriptor.
  logic [RECORDS-1:0] ipd_error_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RECORDS; r++) begin
      if (!i_rst_n || alloc_vec[r]) begin
        ipd_error_r[r] <= 1'b0;
      end else if (ipd_ack_vec[r] && b_error) begin
        ipd_error_r[r] <= 1'b1;
      end
    end
  end

  a_data_after_ipd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_grant_data |-> rec_ipd_acked_r[a_index] && !ipd_error_r[a_index]);

  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_grant_ipd |-> SLOT_W'(ahead_r) < ring_slots);

  a_final_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_grant && f_state_r == F_FINAL |->
      rec_issue_done_r[f_index] && rec_outstanding_r[f_index] == '0);

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fire |-> b_entry.rec == tail_r[REC_W-1:0] && tail_r != f_ptr_r);

  a_token_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_grant && f_state_r == F_FINAL && rec_token_r[f_index] |-> f_cause != DROP_NONE);

  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_r <= AHEAD_W'(2 * RECORDS) && !(f_grant && ahead_r == '0 && a_state_r != A_ADVANCE));

  a_cursor_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      REC_PTR_W'(a_ptr_r - f_ptr_r) <= REC_PTR_W'(head_r - f_ptr_r) &&
      REC_PTR_W'(f_ptr_r - tail_r) <= REC_PTR_W'(head_r - tail_r));
`endif

endmodule

