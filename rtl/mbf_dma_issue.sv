// ============================================================================
// mbf_dma_issue.sv : output DMA descriptor and burst issue
// ============================================================================

module mbf_dma_issue
  import mbf_pkg::*;
  import mbf_dma_pkg::*;
#(
    parameter  int RECORDS   = mbf_dma_pkg::DMA_RECORDS,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int REC_PTR_W = REC_W + 1
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Descriptors use a few fields of the line's context and settings
    // verilator lint_off UNUSEDSIGNAL
    input  line_ctx_t    [ LINE_TAGS-1:0]                     i_line_ctx,
    input  line_cfg_t    [ LINE_TAGS-1:0]                     i_line_cfg,
    input  line_status_t [ LINE_TAGS-1:0]                     i_line_status,
    // verilator lint_on UNUSEDSIGNAL
    // Ring settings
    input  logic         [          31:0]                     i_ring_base,
    input  logic         [          31:0]                     i_slot_stride,
    input  logic         [          31:0]                     i_desc_base,
    input  logic         [    SLOT_W-1:0]                     i_slot_count,
    // Line records
    input  logic         [ REC_PTR_W-1:0]                     i_head,
    input  line_tag_t    [   RECORDS-1:0]                     i_rec_tag,
    input  logic         [   RECORDS-1:0]                     i_rec_token,
    input  logic         [   RECORDS-1:0]                     i_rec_busy,
    input  logic         [   RECORDS-1:0]                     i_rec_restart,
    input  logic         [   RECORDS-1:0]                     i_rec_ended,
    input  logic         [   RECORDS-1:0]                     i_rec_dropped,
    input  logic         [   RECORDS-1:0]                     i_rec_axi_error,
    input  logic         [   RECORDS-1:0]                     i_rec_ipd_acked,
    input  logic         [   RECORDS-1:0]                     i_rec_issue_done,
    input  logic         [   RECORDS-1:0]                     i_rec_event,
    input  logic         [   RECORDS-1:0][  WORD_COUNT_W-1:0] i_rec_words,
    input  logic         [   RECORDS-1:0][SAMPLE_COUNT_W-1:0] i_rec_samples,
    input  drop_cause_e  [   RECORDS-1:0]                     i_rec_cause,
    input  logic         [   RECORDS-1:0][ OUTSTANDING_W-1:0] i_rec_outstanding,
    // Cursor progress
    output logic         [ REC_PTR_W-1:0]                     o_issue_ptr,
    output logic         [ REC_PTR_W-1:0]                     o_final_ptr,
    output logic                                              o_data_grant,
    output logic                                              o_issue_done,
    // Response queue push, one entry per address
    input  logic                                              i_resp_room,
    output logic                                              o_resp_push,
    output resp_entry_t                                       o_resp_entry,
    // Write-channel commands
    input  logic                                              i_wq_ready,
    output logic                                              o_wq_push,
    output wcmd_t                                             o_wq_cmd,
    // AXI write address
    output logic         [AXI_ADDR_W-1:0]                     o_awaddr,
    output logic         [           7:0]                     o_awlen,
    output logic                                              o_awvalid,
    input  logic                                              i_awready
);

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

  assign ring_slots = (i_slot_count == '0) ? SLOT_W'(1) : i_slot_count;

  a_state_e                      a_state_r;
  desc_pos_t                     a_pos_r;
  logic       [   REC_PTR_W-1:0] a_ptr_r;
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
  assign a_finish = a_state_r == A_ADVANCE && !(i_rec_busy[a_index] && !a_second_r);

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

  // The snapshot learns of an error response two cycles late, so the error
  // bit itself stops the next burst of the line
  assign a_data_req    = a_req_ok && req_data_r && !i_rec_axi_error[a_index];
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
      snap_words_r   <= i_rec_words[a_index];
      snap_ended_r   <= i_rec_ended[a_index];
      snap_dropped_r <= i_rec_dropped[a_index];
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
  // verilator lint_off UNUSEDSIGNAL
  line_ctx_t                     f_ctx;
  line_cfg_t                     f_cfg;
  // verilator lint_on UNUSEDSIGNAL
  f_state_e                      f_state_r;
  desc_pos_t                     f_pos_r;
  logic         [ REC_PTR_W-1:0] f_ptr_r;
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
  assign f_ready = (f_ptr_r != a_ptr_r) && i_rec_issue_done[f_index] &&
      (i_rec_outstanding[f_index] == '0) && !i_rec_event[f_index];

  always_comb begin
    f_ctx    = i_line_ctx[f_tag_r];
    f_cfg    = i_line_cfg[f_tag_r];
    f_status = i_line_status[f_tag_r];

    // The context store may not yet hold this unit's own drop, so the local
    // cause stands in when it shows none.
    if (i_rec_cause[f_index] != DROP_NONE) begin
      f_local_cause = i_rec_cause[f_index];
    end else if (i_rec_axi_error[f_index]) begin
      f_local_cause = DROP_AXI;
    end else begin
      f_local_cause = DROP_NONE;
    end

    // A token that closes an abandoned compounding group carries its cause
    // in the status, not in the context
    if (i_rec_token[f_index]) begin
      f_cause = (f_ctx.cause != DROP_NONE) ? f_ctx.cause : f_status.cause;
    end else if (f_status.cause != DROP_NONE) begin
      f_cause = f_status.cause;
    end else begin
      f_cause = f_local_cause;
    end

    // A token or a drop in a compounding group's place drops the group
    if (f_ctx.place.valid && (f_cause != DROP_NONE)) begin
      f_cause = DROP_COMPOUND;
    end

    f_final_desc                 = '0;
    f_final_desc.seq             = f_pos_r.seq;
    f_final_desc.timestamp       = f_ctx.timestamp;
    f_final_desc.index           = f_ctx.index;
    f_final_desc.samples         = i_rec_samples[f_index];
    f_final_desc.overrange_count = f_status.overrange_count;
    f_final_desc.flags           = f_status.flags;
    f_final_desc.cause           = f_cause;
    // A token in a group's place counts the places the group reached
    if (i_rec_token[f_index]) begin
      f_final_desc.state = DESC_DROPPED;
      if (f_ctx.place.valid) begin
        f_final_desc.members_minus_one = f_ctx.place.member + f_ctx.group_skip;
      end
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
    f_busy_desc.overrange_count = f_ctx.rejects;
    f_busy_desc.state           = DESC_DROPPED;
    f_busy_desc.cause           = DROP_BUSY;
  end

  // ==========================================================================
  // Issue arbitration and address channel
  // ==========================================================================
  logic                  aw_free;
  logic                  aw_ok;
  logic                  f_grant;
  logic                  a_grant_ipd;
  logic                  a_grant_data;
  logic                  a_grant_discard;
  logic                  aw_load;
  logic                  awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [           7:0] awlen_r;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [           7:0] aw_len;

  assign aw_free         = !awvalid_r || i_awready;
  assign aw_ok           = aw_free && i_resp_room && i_wq_ready;

  assign f_grant         = f_req && aw_ok;
  assign a_grant_ipd     = a_ipd_req && aw_ok && !f_req;
  assign a_grant_data    = a_data_req && aw_ok && !f_req;
  assign a_grant_discard = a_discard_req && i_wq_ready && !f_req;
  assign aw_load         = f_grant || a_grant_ipd || a_grant_data;

  // Payloads are chosen by registered state alone, so a grant only enables
  // the writes.
  always_comb begin
    o_wq_cmd     = '0;
    o_resp_entry = '0;
    aw_addr      = a_data_addr_r;
    aw_len       = 8'(req_len_r - 1'b1);
    if (f_req) begin
      o_wq_cmd.kind      = WCMD_DESC;
      o_wq_cmd.payload   = f_desc_r;
      aw_addr            = f_addr_r;
      aw_len             = '0;
      o_resp_entry.kind  = (f_state_r == F_BUSY) ? RESP_BUSY : RESP_FINAL;
      o_resp_entry.rec   = f_index;
      o_resp_entry.cause = f_cause_r;
      o_resp_entry.flags = f_flags_r;
    end else if (a_state_r == A_IPD) begin
      o_wq_cmd.kind     = WCMD_DESC;
      o_wq_cmd.payload  = a_desc_r;
      aw_addr           = a_desc_addr_r;
      aw_len            = '0;
      o_resp_entry.kind = RESP_IPD;
      o_resp_entry.rec  = a_index;
    end else if (req_data_r) begin
      o_wq_cmd.kind     = WCMD_DATA;
      o_wq_cmd.payload  = AXI_DATA_W'(req_len_r);
      o_resp_entry.kind = RESP_DATA;
      o_resp_entry.rec  = a_index;
    end else begin
      o_wq_cmd.kind    = WCMD_DISCARD;
      o_wq_cmd.payload = AXI_DATA_W'(req_avail_r);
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

  assign o_awaddr     = awaddr_r;
  assign o_awlen      = awlen_r;
  assign o_awvalid    = awvalid_r;
  assign o_resp_push  = aw_load;
  assign o_wq_push    = aw_load || a_grant_discard;
  assign o_issue_ptr  = a_ptr_r;
  assign o_final_ptr  = f_ptr_r;
  assign o_data_grant = a_grant_data;
  assign o_issue_done = a_finish;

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
    a_desc_addr_r <= desc_address(i_desc_base, a_pos_r.slot);
    a_slot_addr_r <= i_ring_base + a_pos_r.offset;
    f_addr_r      <= desc_address(i_desc_base, f_pos_r.slot);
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
          if (a_ptr_r != i_head) begin
            if (i_rec_restart[a_index]) begin
              a_pos_r <= '0;
            end
            a_tag_r          <= i_rec_tag[a_index];
            a_issued_r       <= '0;
            a_issued_burst_r <= (WORD_COUNT_W + 1)'(AXI_BURST_BEATS);
            a_second_r       <= 1'b0;
            a_state_r        <= i_rec_token[a_index] ? A_ADVANCE : A_BUILD;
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
          if (i_rec_ipd_acked[a_index]) begin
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
          a_pos_r    <= advance(a_pos_r, i_slot_count, i_slot_stride);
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
            if (i_rec_restart[f_index]) begin
              f_pos_r <= '0;
            end
            f_tag_r   <= i_rec_tag[f_index];
            f_state_r <= F_BUILD;
          end
        end
        F_BUILD: begin
          f_state_r <= F_FINAL;
        end
        F_FINAL: begin
          if (f_grant) begin
            f_pos_r <= advance(f_pos_r, i_slot_count, i_slot_stride);
            if (i_rec_busy[f_index]) begin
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
            f_pos_r   <= advance(f_pos_r, i_slot_count, i_slot_stride);
            f_ptr_r   <= f_ptr_r + 1'b1;
            f_state_r <= F_IDLE;
          end
        end
        default: f_state_r <= F_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The AW valid is gated at the port from edge A and falls at edge A + 1
  // without a handshake. After a reset of one edge the disable condition no
  // longer covers edge A + 1, so the sampled reset register leaves it out.
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_grant_ipd |-> SLOT_W'(ahead_r) < ring_slots);

  a_final_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_grant && f_state_r == F_FINAL |->
      i_rec_issue_done[f_index] && i_rec_outstanding[f_index] == '0);

  a_token_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_grant && f_state_r == F_FINAL && i_rec_token[f_index] |-> f_cause != DROP_NONE);

  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_r <= AHEAD_W'(2 * RECORDS) && !(f_grant && ahead_r == '0 && a_state_r != A_ADVANCE));
`endif

endmodule
