// ============================================================================
// mbf_dma.sv : output DMA, frame ring and line descriptors
// ============================================================================

module mbf_dma
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int FIFO_DEPTH  = mbf_dma_pkg::DMA_FIFO_WORDS,
    parameter  int RECORDS     = mbf_dma_pkg::DMA_RECORDS,
    localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH),
    localparam int FIFO_PTR_W  = FIFO_ADDR_W + 1,
    localparam int REC_W       = $clog2(RECORDS),
    localparam int REC_PTR_W   = REC_W + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Only the ring settings and the enable are used here
    // verilator lint_off UNUSEDSIGNAL
    input  regs_cfg_t                           i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  line_ctx_t    [       LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [       LINE_TAGS-1:0] i_line_cfg,
    input  line_status_t [       LINE_TAGS-1:0] i_line_status,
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
    input  logic         [                 1:0] i_bresp,
    input  logic                                i_bvalid,
    output logic                                o_bready,
    // OVERFLOW and AXI drops
    output line_event_t                         o_event,
    // One per descriptor, final state written and acknowledged
    output desc_event_t                         o_desc_event,
    // First item after enable found descriptors owed, numbering continued
    output logic                                o_restart_skipped,
    output logic                                o_release_valid,
    output line_tag_t                           o_release_tag
);

  // ==========================================================================
  // Ring settings
  // ==========================================================================
  // The DMA writes with its own copy of the settings. The copy follows the
  // registers only while a restart is pending and nothing is owed, so the
  // lines of a run keep the ring their numbers were counted in, even when
  // the registers were rewritten while disabled.
  logic [      31:0] ring_base;
  logic [      31:0] slot_stride;
  logic [      31:0] desc_base;
  logic [SLOT_W-1:0] slot_count;
  logic              settings_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base   <= '0;
      slot_stride <= '0;
      desc_base   <= '0;
      slot_count  <= '0;
    end else if (settings_load) begin
      ring_base   <= {i_cfg.ring_base[31:BURST_BYTE_BITS], {BURST_BYTE_BITS{1'b0}}};
      slot_stride <= {i_cfg.slot_stride[31:BURST_BYTE_BITS], {BURST_BYTE_BITS{1'b0}}};
      desc_base   <= {i_cfg.desc_base[31:DESC_BYTE_BITS], {DESC_BYTE_BITS{1'b0}}};
      slot_count  <= i_cfg.slot_count;
    end
  end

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

  mbf_dma_pack #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_pack (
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
      .i_rst_n  (i_rst_n),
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
  rec_index_t                                      open_r;
  rec_index_t                                      head_index;
  rec_index_t                                      update_index;
  logic                                            enable_r;
  logic                                            enable_rise;
  logic                                            restart_pending_r;
  logic                                            restart_pending_nxt;
  logic                                            owed_none;
  logic                                            restart_now;
  logic                                            release_fire;
  logic        [REC_PTR_W-1:0]                     head_nxt;
  logic        [REC_PTR_W-1:0]                     tail_nxt;

  assign head_index   = head_r[REC_W-1:0];
  assign update_index = pk_open ? head_index : open_r;

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      rec_dropped[r] = (rec_cause_r[r] != DROP_NONE) || rec_axi_error_r[r];
    end
  end

  assign open_axi_error = rec_axi_error_r[open_r];

  // ==========================================================================
  // Numbering restart
  // ==========================================================================
  // A rise of the enable makes a restart pending, and the first item to open
  // a record decides it. Numbering returns to 0 only when every record is
  // free, otherwise the run goes on counting and the skip is reported. A
  // record is free once the response to its last descriptor is in.
  assign enable_rise = i_cfg.enable && !enable_r;
  assign owed_none   = head_r == tail_r;
  assign restart_now = restart_pending_r && owed_none;
  assign head_nxt    = head_r + REC_PTR_W'(pk_open);
  assign tail_nxt    = tail_r + REC_PTR_W'(release_fire);

  always_comb begin
    restart_pending_nxt = restart_pending_r;
    if (enable_rise) begin
      restart_pending_nxt = 1'b1;
    end else if (pk_open) begin
      restart_pending_nxt = 1'b0;
    end
  end

  // Formed from the next state, so the copy is current in the cycle in
  // which the first item opens its record and the packer reads the stride
  assign settings_load = restart_pending_nxt && (head_nxt == tail_nxt);

  // Reset leaves a restart pending, which starts the numbering at 0 and
  // takes the settings at the first item
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= 1'b0;
      restart_pending_r <= 1'b1;
      o_restart_skipped <= 1'b0;
    end else begin
      enable_r          <= i_cfg.enable;
      restart_pending_r <= restart_pending_nxt;
      o_restart_skipped <= pk_open && restart_pending_r && !owed_none;
    end
  end

  // ==========================================================================
  // Descriptor and burst issue
  // ==========================================================================
  logic        [REC_PTR_W-1:0] a_ptr;
  logic        [REC_PTR_W-1:0] f_ptr;
  rec_index_t                  a_index;
  logic                        a_grant_data;
  logic                        a_finish;
  logic                        resp_room;
  logic                        resp_push;
  resp_entry_t                 resp_push_entry;
  logic                        wq_ready;
  logic                        wq_push;
  wcmd_t                       wq_cmd;

  assign a_index = a_ptr[REC_W-1:0];

  mbf_dma_issue #(
      .RECORDS(RECORDS)
  ) u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_line_ctx       (i_line_ctx),
      .i_line_cfg       (i_line_cfg),
      .i_line_status    (i_line_status),
      .i_ring_base      (ring_base),
      .i_slot_stride    (slot_stride),
      .i_desc_base      (desc_base),
      .i_slot_count     (slot_count),
      .i_head           (head_r),
      .i_rec_tag        (rec_tag_r),
      .i_rec_token      (rec_token_r),
      .i_rec_busy       (rec_busy_r),
      .i_rec_restart    (rec_restart_r),
      .i_rec_ended      (rec_ended_r),
      .i_rec_dropped    (rec_dropped),
      .i_rec_axi_error  (rec_axi_error_r),
      .i_rec_ipd_acked  (rec_ipd_acked_r),
      .i_rec_issue_done (rec_issue_done_r),
      .i_rec_event      (rec_event_r),
      .i_rec_words      (rec_words_r),
      .i_rec_samples    (rec_samples_r),
      .i_rec_cause      (rec_cause_r),
      .i_rec_outstanding(rec_outstanding_r),
      .o_issue_ptr      (a_ptr),
      .o_final_ptr      (f_ptr),
      .o_data_grant     (a_grant_data),
      .o_issue_done     (a_finish),
      .i_resp_room      (resp_room),
      .o_resp_push      (resp_push),
      .o_resp_entry     (resp_push_entry),
      .i_wq_ready       (wq_ready),
      .o_wq_push        (wq_push),
      .o_wq_cmd         (wq_cmd),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready)
  );

  assign o_awid    = '0;
  assign o_awsize  = AXI_SIZE_16B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awlock  = 1'b0;
  assign o_awcache = AXI_CACHE_NONBUF;
  assign o_awprot  = 3'b000;
  assign o_awqos   = 4'd0;

  // ==========================================================================
  // Write-response queue
  // ==========================================================================
  logic       b_fire;
  logic       b_error;
  resp_kind_e b_kind;
  rec_index_t b_rec;

  mbf_dma_resp u_resp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (resp_push),
      .i_push_entry(resp_push_entry),
      .o_room      (resp_room),
      .i_bid       (i_bid),
      .i_bresp     (i_bresp),
      .i_bvalid    (i_bvalid),
      .o_bready    (o_bready),
      .o_fire      (b_fire),
      .o_error     (b_error),
      .o_kind      (b_kind),
      .o_rec       (b_rec),
      .o_desc_event(o_desc_event)
  );

  // ==========================================================================
  // Write-data channel
  // ==========================================================================
  mbf_dma_wchan #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_wchan (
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
      ipd_ack_vec[r] = b_fire && b_kind == RESP_IPD && b_rec == rec_index_t'(r);
      axi_error_vec[r]   = b_fire && b_error && b_rec == rec_index_t'(r) &&
          (b_kind == RESP_IPD || b_kind == RESP_DATA);
      data_inc_vec[r] = a_grant_data && a_index == rec_index_t'(r);
      data_dec_vec[r] = b_fire && b_kind == RESP_DATA && b_rec == rec_index_t'(r);
      issue_done_vec[r] = a_finish && a_index == rec_index_t'(r);
      event_set_vec[r] = (update_vec[r] && pk_overflow) || (axi_error_vec[r] && !rec_dropped[r]);
      event_clear_vec[r] = event_fire && event_index == rec_index_t'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_tag_r   <= '0;
      rec_token_r <= '0;
      rec_busy_r  <= '0;
      rec_words_r <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (alloc_vec[r]) begin
          rec_tag_r[r]   <= pk_open_tag;
          rec_token_r[r] <= pk_open_token;
          rec_busy_r[r]  <= pk_open_busy;
        end
        if (update_vec[r]) begin
          rec_words_r[r] <= pk_words;
        end
      end
    end
  end

  // Sample counts reach only the final descriptor, which is built after the
  // record has been written, so they take no reset.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RECORDS; r++) begin
      if (update_vec[r]) begin
        rec_samples_r[r] <= pk_samples;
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
          rec_restart_r[r]     <= restart_now;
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
  assign release_fire = b_fire && ((b_kind == RESP_FINAL && !rec_busy_r[b_rec]) ||
      b_kind == RESP_BUSY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r          <= '0;
      tail_r          <= '0;
      open_r          <= '0;
      o_event         <= '0;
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

      o_release_valid <= release_fire;
      o_release_tag   <= rec_tag_r[b_rec];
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

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_open_r <= (OUTSTANDING_W + 1)'(AXI_MAX_OUTSTANDING));

  a_record_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pk_open |-> (head_r - tail_r) < REC_PTR_W'(RECORDS));

  // Slot data goes out only between an acknowledged in-progress descriptor
  // and the final one, so a slot is never written under a complete descriptor.
  logic [RECORDS-1:0] ipd_error_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RECORDS; r++) begin
      if (!i_rst_n) begin
        ipd_error_r[r] <= 1'b0;
      end else if (alloc_vec[r]) begin
        ipd_error_r[r] <= 1'b0;
      end else if (ipd_ack_vec[r] && b_error) begin
        ipd_error_r[r] <= 1'b1;
      end
    end
  end

  a_data_after_ipd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_grant_data |-> rec_ipd_acked_r[a_index] && !ipd_error_r[a_index]);

  // Run of each record, flipped at every restart of the numbering
  logic                     run_r;
  logic       [RECORDS-1:0] rec_run_r;
  rec_index_t               final_index;

  assign final_index = f_ptr[REC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      rec_run_r <= '0;
    end else if (pk_open) begin
      run_r                 <= run_r ^ restart_now;
      rec_run_r[head_index] <= run_r ^ restart_now;
    end
  end

  // Numbering restarts only with no record held, no write outstanding and
  // both cursors caught up
  a_restart_nothing_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pk_open && restart_now |->
      head_r == tail_r && aw_open_r == '0 && a_ptr == head_r && f_ptr == head_r);

  // No in-progress or final descriptor of an earlier run once a new run
  // has started
  a_no_old_desc_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_issue.a_grant_ipd -> rec_run_r[a_index] == run_r) &&
      (u_issue.f_grant -> rec_run_r[final_index] == run_r));

  a_settings_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      {ring_base, slot_stride, desc_base, slot_count}
  ) |-> owed_none);

  c_dma_restart_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_restart_skipped);

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fire |-> b_rec == tail_r[REC_W-1:0] && tail_r != f_ptr);

  a_cursor_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (a_ptr - f_ptr) <= (head_r - f_ptr) &&
      (f_ptr - tail_r) <= (head_r - tail_r));

  // Cover points
  c_dma_overflow_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event.valid && o_event.cause == DROP_OVERFLOW);
  c_dma_axi_data_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_error && b_kind == RESP_DATA && !rec_dropped[b_rec]);
  c_dma_axi_ipd_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && b_error && b_kind == RESP_IPD);
  c_dma_busy_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && b_kind == RESP_BUSY);
  c_dma_token_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_fire && b_kind == RESP_FINAL && rec_token_r[b_rec]);
  c_dma_eight_outstanding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_open_r == (OUTSTANDING_W + 1)'(AXI_MAX_OUTSTANDING));
  c_dma_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      u_issue.f_grant && u_issue.f_pos_r.slot != '0
      && {1'b0, u_issue.f_pos_r.slot} + 1'b1 >= {1'b0, slot_count});
`endif

endmodule
