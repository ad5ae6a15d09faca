// ============================================================================
// mbf_dma_formal.sv : proof harness of the DMA descriptor order
// ============================================================================

module mbf_dma_formal
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int FIFO_DEPTH = 32,
    parameter  int RECORDS    = 4,
    parameter  int MAX_BEATS  = 128,
    parameter  int GROUP      = 0,
    localparam int REC_W      = $clog2(RECORDS),
    localparam int REC_PTR_W  = REC_W + 1
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input regs_cfg_t                           i_cfg,
    input line_ctx_t    [       LINE_TAGS-1:0] i_line_ctx,
    input line_cfg_t    [       LINE_TAGS-1:0] i_line_cfg,
    input line_status_t [       LINE_TAGS-1:0] i_line_status,
    input logic                                i_valid,
    input marker_t                             i_marker,
    input iq_pair_t     [       NUM_BEAMS-1:0] i_iq,
    input logic                                i_tap_valid,
    input marker_t                             i_tap_marker,
    input ring_sample_t [NUM_TAP_CHANNELS-1:0] i_tap_samples,
    input logic                                i_awready,
    input logic                                i_wready,
    input logic         [        AXI_ID_W-1:0] i_bid,
    input logic         [                 1:0] i_bresp,
    input logic                                i_bvalid
);

  logic        [  AXI_ID_W-1:0] awid;
  logic        [AXI_ADDR_W-1:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         awlock;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic        [           3:0] awqos;
  logic                         awvalid;
  logic        [AXI_DATA_W-1:0] wdata;
  logic        [AXI_STRB_W-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         bready;
  line_event_t                  line_event;
  desc_event_t                  desc_event;
  logic                         release_valid;
  line_tag_t                    release_tag;

  mbf_dma #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .RECORDS   (RECORDS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_line_ctx     (i_line_ctx),
      .i_line_cfg     (i_line_cfg),
      .i_line_status  (i_line_status),
      .i_valid        (i_valid),
      .i_marker       (i_marker),
      .i_iq           (i_iq),
      .i_tap_valid    (i_tap_valid),
      .i_tap_marker   (i_tap_marker),
      .i_tap_samples  (i_tap_samples),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awlock       (awlock),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awqos        (awqos),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .i_bvalid       (i_bvalid),
      .o_bready       (bready),
      .o_event        (line_event),
      .o_desc_event   (desc_event),
      .o_release_valid(release_valid),
      .o_release_tag  (release_tag)
  );

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  logic past_valid_r = 1'b0;
  logic check;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  assign check = past_valid_r && i_rst_n;

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Transactions inside the DMA
  // --------------------------------------------------------------------------
  // The grants load the address register, so they are the issue order
  logic       beat;
  marker_t    beat_marker;
  logic       ipd_grant;
  logic       data_grant;
  logic       final_grant;
  logic       busy_grant;
  rec_index_t issue_rec;
  rec_index_t final_rec;
  desc_t      ipd_desc;
  desc_t      final_desc;

  assign beat        = i_valid || i_tap_valid;
  assign beat_marker = i_tap_valid ? i_tap_marker : i_marker;
  assign ipd_grant   = u_dut.u_issue.a_grant_ipd;
  assign data_grant  = u_dut.u_issue.a_grant_data;
  assign final_grant = u_dut.u_issue.f_grant && (u_dut.u_issue.o_resp_entry.kind == RESP_FINAL);
  assign busy_grant  = u_dut.u_issue.f_grant && (u_dut.u_issue.o_resp_entry.kind == RESP_BUSY);
  assign issue_rec   = u_dut.u_issue.a_index;
  assign final_rec   = u_dut.u_issue.f_index;
  assign ipd_desc    = u_dut.u_issue.a_desc_r;
  assign final_desc  = u_dut.u_issue.f_desc_r;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic                            line_open;
  logic      [          7:0]       line_beats;
  line_tag_t                       line_tag;
  logic      [REC_PTR_W-1:0]       in_flight;
  logic      [    REC_W-1:0]       model_final_rec;
  logic                            busy_next;
  logic      [  RECORDS-1:0]       started;
  logic      [  RECORDS-1:0]       ended;
  logic      [  RECORDS-1:0]       token;
  logic      [  RECORDS-1:0]       busy;
  logic      [  RECORDS-1:0]       ipd_sent;
  logic      [  RECORDS-1:0]       ipd_acked;
  logic      [  RECORDS-1:0]       ipd_ok;
  logic      [  RECORDS-1:0]       error;
  logic      [  RECORDS-1:0][ 3:0] data_open;
  logic      [  RECORDS-1:0][31:0] seq;
  logic      [          4:0]       loaded;
  logic      [          4:0]       aw_open;
  logic      [          4:0]       w_ahead;

  mbf_dma_shadow #(
      .RECORDS(RECORDS)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat       (beat),
      .i_marker     (beat_marker),
      .i_busy       (i_line_ctx[beat_marker.tag].rejects != '0),
      .i_ipd_grant  (ipd_grant),
      .i_data_grant (data_grant),
      .i_final_grant(final_grant),
      .i_busy_grant (busy_grant),
      .i_issue_rec  (issue_rec),
      .i_final_rec  (final_rec),
      .i_aw_fire    (awvalid && i_awready),
      .i_wlast_fire (wvalid && i_wready && wlast),
      .i_b_fire     (i_bvalid && bready),
      .i_b_error    (i_bresp[1]),
      .i_release    (release_valid),
      .o_line_open  (line_open),
      .o_line_beats (line_beats),
      .o_line_tag   (line_tag),
      .o_in_flight  (in_flight),
      .o_final_rec  (model_final_rec),
      .o_busy_next  (busy_next),
      .o_started    (started),
      .o_ended      (ended),
      .o_token      (token),
      .o_busy       (busy),
      .o_ipd_sent   (ipd_sent),
      .o_ipd_acked  (ipd_acked),
      .o_ipd_ok     (ipd_ok),
      .o_error      (error),
      .o_data_open  (data_open),
      .o_seq        (seq),
      .o_loaded     (loaded),
      .o_aw_open    (aw_open),
      .o_w_ahead    (w_ahead)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // The ring settings are static and the block stays enabled. Lines come as
  // the back end sends them: one stream at a time, a token as one beat, a
  // start only between lines, one tag per line, at most MAX_BEATS beats and
  // at most RECORDS lines holding a tag. The slave answers a write only
  // after its address and last data beat, on ID 0.
  regs_cfg_t cfg_r;
  logic      start_ok;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  assign start_ok = in_flight < REC_PTR_W'(RECORDS);

  always_comb begin
    if (past_valid_r) begin
      assume (i_cfg == cfg_r);
    end
    assume (i_cfg.enable);
    assume (!(i_valid && i_tap_valid));
    if (beat) begin
      assume (!beat_marker.token || (beat_marker.start && beat_marker.last));
      assume (beat_marker.start == !line_open);
      assume (!beat_marker.start || start_ok);
      assume (beat_marker.start || (beat_marker.tag == line_tag));
      assume ((line_beats < 8'(MAX_BEATS - 1)) || beat_marker.last);
    end
    assume (i_bid == '0);
    assume (!i_bvalid || ((aw_open != '0) && (w_ahead != '0)));
  end

  // --------------------------------------------------------------------------
  // One final descriptor per line, in sequence order
  // --------------------------------------------------------------------------
  logic [REC_W-1:0] final_index;
  logic [REC_W-1:0] issue_index;

  assign final_index = final_rec[REC_W-1:0];
  assign issue_index = issue_rec[REC_W-1:0];

  if ((GROUP == 0) || (GROUP == 1)) begin : g_order
    always_comb begin
      if (check) begin
        a_final_line : assert (!final_grant || (final_index == model_final_rec));
        a_final_once : assert (!final_grant || (started[final_index] && !busy_next));
        a_final_state :
        assert (!final_grant || (final_desc.state == DESC_COMPLETE)
                || (final_desc.state == DESC_DROPPED));
        a_final_after_data :
        assert (!final_grant || (ended[final_index] && (data_open[final_index] == '0)));
        a_busy_line :
        assert (!busy_grant || ((final_index == model_final_rec) && busy_next
                && busy[final_index]));
        a_busy_state : assert (!busy_grant || (final_desc.state == DESC_DROPPED));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data only between an acknowledged in-progress descriptor and an error
  // --------------------------------------------------------------------------
  if ((GROUP == 0) || (GROUP == 3)) begin : g_data
    always_comb begin
      if (check) begin
        a_ipd_once :
        assert (!ipd_grant || (started[issue_index] && !token[issue_index]
                && !ipd_sent[issue_index]));
        a_ipd_state : assert (!ipd_grant || (ipd_desc.state == DESC_IN_PROGRESS));
        a_data_acked : assert (!data_grant || (started[issue_index] && ipd_ok[issue_index]));
        a_data_no_error : assert (!data_grant || !error[issue_index]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Induction helpers: the DMA's records, cursors and response queue agree
  // with the model
  // --------------------------------------------------------------------------
  localparam int A_IDLE = 0;
  localparam int A_BUILD = 1;
  localparam int A_IPD = 2;
  localparam int A_WAIT = 3;
  localparam int A_DATA = 4;
  localparam int A_ADVANCE = 5;
  localparam int F_IDLE = 0;
  localparam int F_FINAL = 2;
  localparam int F_BUSY_BUILD = 3;
  localparam int F_BUSY = 4;

  logic [REC_PTR_W-1:0] head;
  logic [REC_PTR_W-1:0] tail;
  logic [REC_PTR_W-1:0] a_ptr;
  logic [REC_PTR_W-1:0] f_ptr;
  logic [REC_PTR_W-1:0] live_count;
  logic                 in_start;
  logic                 acc_start;
  logic [          2:0] a_state;
  logic [          2:0] f_state;
  logic [  RECORDS-1:0] live;
  logic [  RECORDS-1:0] model_live;
  logic [  RECORDS-1:0] reached;

  assign head       = u_dut.head_r;
  assign tail       = u_dut.tail_r;
  assign a_ptr      = u_dut.u_issue.a_ptr_r;
  assign f_ptr      = u_dut.u_issue.f_ptr_r;
  assign live_count = head - tail;
  assign in_start   = u_dut.u_pack.in_valid_r && u_dut.u_pack.in_marker_r.start;
  assign acc_start  = u_dut.u_pack.acc_valid_r && u_dut.u_pack.acc_marker_r.start;
  assign a_state    = 3'(u_dut.u_issue.a_state_r);
  assign f_state    = 3'(u_dut.u_issue.f_state_r);

  // Distance from record b to record a, modulo the record count
  function automatic logic [REC_PTR_W-1:0] distance(logic [REC_W-1:0] a, logic [REC_W-1:0] b);
    logic [REC_W-1:0] d;
    d = a - b;
    return {1'b0, d};
  endfunction

  // Set by the first line the DMA opens after reset
  logic opened_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= 1'b0;
    end else if (u_dut.pk_open) begin
      opened_r <= 1'b1;
    end
  end

  // Records the DMA holds, records the model has started and not finished,
  // and records the address cursor has reached
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      live[r] = {1'b0, REC_W'(REC_W'(r) - tail[REC_W-1:0])} < live_count;
      model_live[r] = {1'b0, REC_W'(REC_W'(r) - u_shadow.final_ptr_r[REC_W-1:0])}
          < REC_PTR_W'(u_shadow.start_ptr_r - u_shadow.final_ptr_r);
      reached[r] = ({1'b0, REC_W'(REC_W'(r) - tail[REC_W-1:0])} < REC_PTR_W'(a_ptr - tail))
          || ((REC_W'(r) == issue_index) && (a_state >= 3'(A_WAIT)));
    end
  end

  if (GROUP != 4) begin : g_helpers
    always_comb begin
      if (check) begin
        h_a_state : assert (a_state <= 3'(A_ADVANCE));
        h_f_state : assert (f_state <= 3'(F_BUSY));
        h_start_ptr :
        assert (u_shadow.start_ptr_r == head + REC_PTR_W'(in_start) + REC_PTR_W'(acc_start));
        h_final_ptr : assert (u_shadow.final_ptr_r == f_ptr);
        h_released : assert ((u_shadow.released_r + REC_PTR_W'(release_valid)) == tail);
        h_in_flight : assert (in_flight <= REC_PTR_W'(RECORDS));
        h_cursor_f : assert (REC_PTR_W'(f_ptr - tail) <= REC_PTR_W'(a_ptr - tail));
        h_cursor_a : assert (REC_PTR_W'(a_ptr - tail) <= live_count);
        h_live : assert (live_count <= REC_PTR_W'(RECORDS));
        h_a_live : assert ((a_state == 3'(A_IDLE)) || (a_ptr != head));
        h_f_live : assert ((f_state == 3'(F_IDLE)) || (f_ptr != a_ptr));
        h_resp_count : assert (loaded == 5'(u_dut.u_resp.resp_count));
        h_resp_bound : assert (loaded <= 5'(AXI_MAX_OUTSTANDING));
        h_aw_open : assert ((aw_open + 5'(u_dut.u_issue.awvalid_r)) == loaded);
        h_aw_bound : assert (aw_open <= 5'(AXI_MAX_OUTSTANDING));
        h_busy_next :
        assert (busy_next == ((f_state == 3'(F_BUSY_BUILD)) || (f_state == 3'(F_BUSY))));
        h_a_token :
        assert ((a_state == 3'(A_IDLE)) || (a_state == 3'(A_ADVANCE)) || !u_dut.rec_token_r[issue_index]);
        h_a_data : assert ((a_state != 3'(A_DATA)) || u_dut.rec_ipd_acked_r[issue_index]);
        h_a_fresh :
        assert (((a_state != 3'(A_BUILD)) && (a_state != 3'(A_IPD))) || (!ipd_sent[issue_index]
                && !u_dut.rec_ipd_acked_r[issue_index]));
        h_open_acc :
        assert (!u_dut.u_pack.acc_valid_r || acc_start || !u_dut.rec_ended_r[u_dut.open_r]);
        h_open_in :
        assert (!u_dut.u_pack.in_valid_r || in_start || acc_start
                || !u_dut.rec_ended_r[u_dut.open_r]);
        h_open_port :
        assert (!line_open || in_start || acc_start || !opened_r
                || !u_dut.rec_ended_r[u_dut.open_r]);
        h_snap_ended :
        assert (!u_dut.u_issue.snap_ended_r || (a_state < 3'(A_IPD)) || (a_state > 3'(A_DATA))
                || u_dut.rec_ended_r[issue_index]);
        h_req_finish :
        assert (!u_dut.u_issue.req_finish_r || (a_state < 3'(A_WAIT)) || (a_state > 3'(A_DATA))
                || u_dut.rec_ended_r[issue_index]);
        h_a_desc : assert ((a_state != 3'(A_IPD)) || (ipd_desc.state == DESC_IN_PROGRESS));
        h_f_ready :
        assert ((f_state == 3'(F_IDLE)) || (u_dut.rec_issue_done_r[final_index]
                && (u_dut.rec_outstanding_r[final_index] == '0)));
        h_f_busy : assert ((f_state < 3'(F_BUSY_BUILD)) || u_dut.rec_busy_r[final_index]);
        h_f_desc :
        assert ((f_state != 3'(F_FINAL)) || (final_desc.state == DESC_COMPLETE)
                || (final_desc.state == DESC_DROPPED));
        h_f_busy_desc : assert ((f_state != 3'(F_BUSY)) || (final_desc.state == DESC_DROPPED));
        h_in_record :
        assert (!in_start || ((token[REC_W'(head+REC_PTR_W'(acc_start))] == u_dut.u_pack.in_marker_r.token)
                && (busy[REC_W'(head+REC_PTR_W'(acc_start))] == u_dut.u_pack.in_busy_r)));
        h_open_record : assert (!opened_r || (u_dut.open_r == rec_index_t'(REC_W'(head - 1'b1))));
        h_first_open :
        assert (opened_r || ((head == '0) && (tail == '0) && (a_ptr == '0) && (f_ptr == '0)
                && (!u_dut.u_pack.acc_valid_r || acc_start)
                && (!u_dut.u_pack.in_valid_r || in_start || acc_start)
                && (!line_open || in_start || acc_start)));
        h_acc_last :
        assert (!u_dut.u_pack.acc_valid_r || !u_dut.u_pack.acc_marker_r.last
                || ended[acc_start ? REC_W'(head) : REC_W'(head - 1'b1)]);
        h_in_last :
        assert (!u_dut.u_pack.in_valid_r || !u_dut.u_pack.in_marker_r.last
                || ended[in_start ? REC_W'(head + REC_PTR_W'(acc_start))
                         : REC_W'(head + REC_PTR_W'(acc_start) - 1'b1)]);
        h_acc_record :
        assert (!acc_start || ((token[REC_W'(head)] == u_dut.u_pack.acc_marker_r.token)
                && (busy[REC_W'(head)] == u_dut.u_pack.acc_busy_r)));
      end
    end

    for (genvar r = 0; r < RECORDS; r++) begin : g_record
      always_comb begin
        if (check) begin
          h_started : assert (started[r] == model_live[r]);
          h_ipd_ok : assert (!ipd_ok[r] || ipd_acked[r]);
          h_ipd_error : assert (!ipd_acked[r] || ipd_ok[r] || error[r]);
          h_acked_sent : assert (!ipd_acked[r] || ipd_sent[r]);
          h_sent : assert (!ipd_sent[r] || !model_live[r] || reached[r]);
          h_token_ended : assert (!started[r] || !token[r] || ended[r]);
          if (live[r]) begin
            h_token : assert (u_dut.rec_token_r[r] == token[r]);
            h_busy : assert (u_dut.rec_busy_r[r] == busy[r]);
            h_error : assert (u_dut.rec_axi_error_r[r] == error[r]);
            h_acked : assert (u_dut.rec_ipd_acked_r[r] == ipd_acked[r]);
            h_open : assert (4'(u_dut.rec_outstanding_r[r]) == data_open[r]);
            h_ended : assert (!u_dut.rec_ended_r[r] || ended[r]);
            h_done : assert (!u_dut.rec_issue_done_r[r] || ended[r]);
          end else begin
            h_free_open : assert (data_open[r] == '0);
          end
        end
      end
    end

    // Responses still due: line data and in-progress descriptors of lines
    // between the two cursors, and one releasing final or BUSY descriptor
    // for each record from the oldest up to the final cursor, in order
    logic        [  AXI_MAX_OUTSTANDING:0][REC_PTR_W-1:0] releases_before;
    resp_entry_t [AXI_MAX_OUTSTANDING-1:0]                entry;
    logic        [AXI_MAX_OUTSTANDING-1:0]                releasing;

    assign releases_before[0] = '0;

    for (genvar e = 0; e < AXI_MAX_OUTSTANDING; e++) begin : g_txn
      logic [      1:0] kind;
      logic [REC_W-1:0] rec;

      assign entry[e] = u_dut.u_resp.resp_r[3'(u_dut.u_resp.resp_rd_r+4'(e))];
      assign kind = u_shadow.txn_kind_r[4'(u_shadow.txn_rd_r+5'(e))];
      assign rec = u_shadow.txn_rec_r[4'(u_shadow.txn_rd_r+5'(e))];
      assign releasing[e] = (5'(e) < loaded) && ((entry[e].kind == RESP_BUSY)
          || ((entry[e].kind == RESP_FINAL) && !u_dut.rec_busy_r[entry[e].rec]));
      assign releases_before[e+1] = releases_before[e] + REC_PTR_W'(releasing[e]);

      always_comb begin
        if (check && (5'(e) < loaded)) begin
          h_txn_rec : assert (entry[e].rec == rec_index_t'(rec));
          h_txn_kind :
          assert ((entry[e].kind == RESP_IPD) ? (kind == 2'd0) : (entry[e].kind == RESP_DATA)
                  ? (kind == 2'd1) : (kind == 2'd2));
          h_txn_busy_final :
          assert ((entry[e].kind != RESP_FINAL) || releasing[e]
                  || (releases_before[AXI_MAX_OUTSTANDING] != releases_before[e])
                  || ((final_index == REC_W'(entry[e].rec)) && (f_state >= 3'(F_BUSY_BUILD))));
          h_txn_release :
          assert ((entry[e].kind == RESP_IPD) || (entry[e].kind == RESP_DATA)
                  || (entry[e].rec == rec_index_t'(REC_W'(tail + releases_before[e]))));
          h_txn_final :
          assert ((entry[e].kind == RESP_IPD) || (entry[e].kind == RESP_DATA) || (distance(
              REC_W'(entry[e].rec), f_ptr[REC_W-1:0]
          ) == '0) || (distance(
              REC_W'(entry[e].rec), tail[REC_W-1:0]
          ) < REC_PTR_W'(f_ptr - tail)));
          h_txn_window :
          assert (((entry[e].kind != RESP_IPD) && (entry[e].kind != RESP_DATA)) || (distance(
              REC_W'(entry[e].rec), f_ptr[REC_W-1:0]
          ) <= REC_PTR_W'(a_ptr - f_ptr)));
          h_txn_reached :
          assert (((entry[e].kind != RESP_IPD) && (entry[e].kind != RESP_DATA))
                  || reached[REC_W'(entry[e].rec)]);
          h_txn_live :
          assert (((entry[e].kind != RESP_IPD) && (entry[e].kind != RESP_DATA))
                  || live[REC_W'(entry[e].rec)]);
          h_txn_ipd :
          assert ((entry[e].kind != RESP_IPD) || (ipd_sent[REC_W'(entry[e].rec)]
                  && !ipd_acked[REC_W'(entry[e].rec)]));
        end
      end
    end

    // Responses due per record
    logic [RECORDS-1:0][3:0] data_due;
    logic [RECORDS-1:0][3:0] ipd_due;
    logic [RECORDS-1:0][3:0] final_due;
    logic [RECORDS-1:0][3:0] busy_due;

    always_comb begin
      for (int r = 0; r < RECORDS; r++) begin
        data_due[r]  = '0;
        ipd_due[r]   = '0;
        final_due[r] = '0;
        busy_due[r]  = '0;
        for (int e = 0; e < AXI_MAX_OUTSTANDING; e++) begin
          if ((5'(e) < loaded) && (entry[e].rec == rec_index_t'(r))) begin
            data_due[r]  = data_due[r] + 4'(entry[e].kind == RESP_DATA);
            ipd_due[r]   = ipd_due[r] + 4'(entry[e].kind == RESP_IPD);
            final_due[r] = final_due[r] + 4'(entry[e].kind == RESP_FINAL);
            busy_due[r]  = busy_due[r] + 4'(entry[e].kind == RESP_BUSY);
          end
        end
      end
    end

    for (genvar r = 0; r < RECORDS; r++) begin : g_due
      always_comb begin
        if (check) begin
          h_data_due : assert (data_open[r] == data_due[r]);
          h_ipd_due : assert (ipd_due[r] <= 4'd1);
          h_final_due : assert (final_due[r] <= 4'd1);
          h_busy_due : assert (busy_due[r] <= 4'd1);
          h_ipd_wait :
          assert ((ipd_due[r] == '0) || ((issue_index == REC_W'(r)) && (a_state == 3'(A_WAIT))));
          h_final_pair :
          assert ((final_due[r] == '0) || !u_dut.rec_busy_r[r] || (busy_due[r] == 4'd1)
                  || ((final_index == REC_W'(r)) && (f_state >= 3'(F_BUSY_BUILD))));
          h_data_first :
          assert ((data_due[r] == '0) || ((final_due[r] == '0) && (busy_due[r] == '0)
                  && ((final_index != REC_W'(r)) || (f_state == 3'(F_IDLE)))));
          h_final_stage :
          assert ((final_index != REC_W'(r)) || (f_state == 3'(F_IDLE))
                  || ((busy_due[r] == '0) && ((f_state >= 3'(F_BUSY_BUILD)) || (final_due[r] == '0))));
          h_ipd_pending :
          assert (!model_live[r] || !ipd_sent[r] || ipd_acked[r] || (ipd_due[r] == 4'd1));
        end
      end
    end

    always_comb begin
      if (check) begin
        h_a_wait :
        assert ((a_state != 3'(A_WAIT)) || u_dut.rec_ipd_acked_r[issue_index]
                || (ipd_due[issue_index] == 4'd1));
        h_release_count : assert (releases_before[AXI_MAX_OUTSTANDING] == REC_PTR_W'(f_ptr - tail));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence numbers of the descriptors
  // --------------------------------------------------------------------------
  if ((GROUP == 0) || (GROUP == 2)) begin : g_seq
    logic [REC_PTR_W-1:0] window;
    logic [    REC_W-1:0] last_rec;
    logic [         31:0] a_expected;
    logic [         31:0] f_expected;
    logic [         31:0] a_seq;
    logic [         31:0] f_seq;

    // Sequence number of the line at a cursor that has not yet taken it
    assign window = u_shadow.start_ptr_r - u_shadow.final_ptr_r;
    assign last_rec = REC_W'(u_shadow.start_ptr_r - 1'b1);
    assign a_expected = (REC_PTR_W'(a_ptr - u_shadow.final_ptr_r) < window) ? seq[issue_index]
        : u_shadow.next_seq_r;
    assign f_expected = (window != '0) ? seq[final_index] : u_shadow.next_seq_r;
    assign a_seq = u_dut.u_issue.a_pos_r.seq;
    assign f_seq = u_dut.u_issue.f_pos_r.seq;

    always_comb begin
      if (check) begin
        h_next_seq :
        assert ((window == '0) || (u_shadow.next_seq_r == seq[last_rec] + 32'd1
                + 32'(busy[last_rec])));
        h_restart_pending : assert (!u_dut.restart_pending_r || !opened_r);
        h_first_seq :
        assert (opened_r || ((a_seq == '0) && (f_seq == '0) && ((window == '0)
                ? (u_shadow.next_seq_r == '0) : (seq[0] == '0))));
        h_a_idle : assert ((a_state != 3'(A_IDLE)) || (a_seq == a_expected));
        h_a_line :
        assert ((a_state == 3'(A_IDLE)) || (a_state == 3'(A_ADVANCE))
                || (a_seq == seq[issue_index]));
        h_a_advance :
        assert ((a_state != 3'(A_ADVANCE)) || (a_seq == seq[issue_index]
                + 32'(u_dut.u_issue.a_second_r)));
        h_a_first :
        assert ((a_state == 3'(A_IDLE)) || (a_state == 3'(A_ADVANCE)) || !u_dut.u_issue.a_second_r);
        h_a_second :
        assert ((a_state != 3'(A_ADVANCE)) || !u_dut.u_issue.a_second_r || busy[issue_index]);
        h_a_desc_seq : assert ((a_state != 3'(A_IPD)) || (ipd_desc.seq == seq[issue_index]));
        h_f_idle : assert ((f_state != 3'(F_IDLE)) || (f_seq == f_expected));
        h_f_line :
        assert ((f_state == 3'(F_IDLE)) || (f_state >= 3'(F_BUSY_BUILD))
                || (f_seq == seq[final_index]));
        h_f_busy_seq : assert ((f_state < 3'(F_BUSY_BUILD)) || (f_seq == seq[final_index] + 32'd1));
        h_f_desc_seq : assert ((f_state != 3'(F_FINAL)) || (final_desc.seq == seq[final_index]));
        h_f_busy_desc_seq :
        assert ((f_state != 3'(F_BUSY)) || (final_desc.seq == seq[final_index] + 32'd1));
      end
    end

    for (genvar r = 0; r < RECORDS; r++) begin : g_chain
      always_comb begin
        if (check) begin
          h_chain :
          assert ((distance(
              REC_W'(r), u_shadow.final_ptr_r[REC_W-1:0]
          ) + 1'b1 >= window) || (seq[(r+1)%RECORDS] == seq[r] + 32'd1 + 32'(busy[r])));
          h_restart : assert (!live[r] || !u_dut.rec_restart_r[r] || (seq[r] == '0));
        end
      end
    end

    always_comb begin
      if (check) begin
        a_final_seq : assert (!final_grant || (final_desc.seq == seq[final_index]));
        a_busy_seq : assert (!busy_grant || (final_desc.seq == seq[final_index] + 32'd1));
        a_ipd_seq : assert (!ipd_grant || (ipd_desc.seq == seq[issue_index]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // At most eight writes outstanding
  // --------------------------------------------------------------------------
  if ((GROUP == 0) || (GROUP == 4)) begin : g_outstanding
    always_comb begin
      if (check) begin
        a_outstanding : assert (aw_open <= 5'(AXI_MAX_OUTSTANDING));
        a_loaded : assert (loaded <= 5'(AXI_MAX_OUTSTANDING));
        h_resp_count : assert (loaded == 5'(u_dut.u_resp.resp_count));
        h_aw_register : assert ((aw_open + 5'(u_dut.u_issue.awvalid_r)) == loaded);
      end
    end
  end

endmodule
