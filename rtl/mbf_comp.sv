// ============================================================================
// mbf_comp.sv : compounding accumulator across firings
// ============================================================================

module mbf_comp
  import mbf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Only the group place of the context and the weight of the settings
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_ctx_t    [LINE_TAGS-1:0] i_line_ctx,
    input  line_cfg_t    [LINE_TAGS-1:0] i_line_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_status_t [LINE_TAGS-1:0] i_line_status,
    input  logic                         i_valid,
    input  marker_t                      i_marker,
    input  iq_pair_t     [NUM_BEAMS-1:0] i_iq,
    output logic                         o_valid,
    output marker_t                      o_marker,
    output iq_pair_t     [NUM_BEAMS-1:0] o_iq,
    output line_event_t                  o_event,
    output logic                         o_release_valid,
    output line_tag_t                    o_release_tag
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int COMPS = 2;
  localparam int LANES = NUM_BEAMS * COMPS;
  localparam int SAMPLES = 4096;
  localparam int INDEX_W = $clog2(SAMPLES);
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = SAMPLES / BANKS;
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int MACRO_W = 64;
  localparam int BANK_W = LANES * COMP_ACC_W;
  localparam int MACROS = BANK_W / MACRO_W;
  localparam int NORM_SHIFT = COMP_WEIGHT_W - 1;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_CANDIDATES = 3;
  localparam int LATENCY = 4;

  localparam logic signed [COMP_ACC_W:0] ACC_MAX = (COMP_ACC_W + 1)'((1 << (COMP_ACC_W - 1)) - 1);
  localparam logic signed [COMP_ACC_W:0] ACC_MIN = -(COMP_ACC_W + 1)'(1 << (COMP_ACC_W - 1));
  localparam logic signed [COMP_ACC_W-NORM_SHIFT:0] OUT_MAX = (COMP_ACC_W - NORM_SHIFT + 1)'((1 << (IQ_W - 1)) - 1);
  localparam logic signed [COMP_ACC_W-NORM_SHIFT:0] OUT_MIN = -(COMP_ACC_W - NORM_SHIFT + 1)'(1 << (IQ_W - 1));

  typedef logic signed [COMP_ACC_W-1:0] acc_t;

  typedef enum logic [2:0] {
    ROLE_BYPASS,
    ROLE_FIRST,
    ROLE_MIDDLE,
    ROLE_LAST,
    ROLE_SWALLOW
  } role_e;

  typedef struct packed {
    logic                     beat;
    logic                     out;
    marker_t                  marker;
    logic                     read;
    logic                     write;
    logic                     first;
    logic                     last;
    logic                     zero;
    logic                     intact;
    logic                     group_begin;
    logic                     ended;
    logic [INDEX_W-1:0]       index;
    logic [COMP_WEIGHT_W-1:0] weight;
  } stage_t;

  // --------------------------------------------------------------------------
  // Group tracking
  // --------------------------------------------------------------------------
  // A group runs while its members arrive in order. Each swallowed member's
  // tag is held until the next member has been accumulated, so an abandoned
  // group still owns a tag on which its drop descriptor can be sent.
  logic                             group_open_r;
  logic         [ COMP_COUNT_W-1:0] group_expect_r;
  logic         [ COMP_COUNT_W-1:0] group_size_r;
  line_len_t                        group_length_r;
  logic         [      DECIM_W-1:0] group_decim_r;
  logic                             group_broken_r;
  logic                             held_valid_r;
  line_tag_t                        held_tag_r;
  role_e                            line_role_r;
  logic                             line_zero_r;
  logic         [      INDEX_W-1:0] index_r;

  logic         [COMP_WEIGHT_W-1:0] cfg_weight;
  group_place_t                     place;
  logic         [ COMP_COUNT_W-1:0] skip;
  logic                             token;
  logic                             held_dropped;
  logic                             own_dropped;
  logic                             start;
  logic                             member_match;
  logic                             closes;
  logic                             broken;

  logic                             abandon;
  logic                             close_drop;
  logic                             release_held;
  logic                             hold_this;
  role_e                            role;
  logic                             zero;
  logic                             group_begin;
  logic                             open_nxt;
  logic         [ COMP_COUNT_W-1:0] expect_nxt;
  logic                             broken_nxt;
  logic                             bumped;

  // Lines and tokens alike are placed by word 0 of their line-table entry
  assign cfg_weight = i_line_cfg[i_marker.tag].comp_weight;
  assign place = i_line_ctx[i_marker.tag].place;
  assign skip = i_line_ctx[i_marker.tag].group_skip;
  assign token = i_marker.token;
  assign held_dropped = held_valid_r && (i_line_status[held_tag_r].cause != DROP_NONE);
  assign own_dropped = i_line_status[i_marker.tag].cause != DROP_NONE;
  assign start = i_valid && i_marker.start;
  assign member_match = group_open_r && place.valid && (place.member == group_expect_r)
      && (place.members_minus_one == group_size_r) && (place.length == group_length_r)
      && (place.decim_minus_one == group_decim_r);
  assign closes = (COMP_COUNT_W + 1)'(place.member) + (COMP_COUNT_W + 1)'(skip)
      == (COMP_COUNT_W + 1)'(place.members_minus_one);

  always_comb begin
    abandon      = 1'b0;
    close_drop   = 1'b0;
    release_held = 1'b0;
    role         = line_role_r;
    zero         = line_zero_r;
    group_begin  = 1'b0;
    open_nxt     = group_open_r;
    expect_nxt   = group_expect_r;
    broken_nxt   = group_broken_r;
    bumped       = 1'b0;
    broken       = 1'b0;

    if (start) begin
      zero = 1'b0;
      if (!member_match) begin
        abandon  = group_open_r;
        open_nxt = 1'b0;
      end

      if (!place.valid) begin
        role = ROLE_BYPASS;
      end else begin
        // A token, a place taken by a BUSY run, a missing first member or a
        // member dropped upstream breaks the group
        broken = (member_match ? group_broken_r : (place.member != '0)) || token || (skip != '0);
        if (!member_match) begin
          group_begin = !token;
          bumped      = 1'b1;
        end
        if (closes) begin
          role         = token ? ROLE_BYPASS : ROLE_LAST;
          release_held = member_match && held_valid_r;
          close_drop   = broken || (member_match && held_dropped) || own_dropped;
          zero         = close_drop;
          open_nxt     = 1'b0;
        end else begin
          if (token) begin
            role = ROLE_SWALLOW;
          end else begin
            role = member_match ? ROLE_MIDDLE : ROLE_FIRST;
          end
          release_held = token && member_match && held_valid_r;
          open_nxt     = 1'b1;
          expect_nxt   = place.member + skip + 1'b1;
          broken_nxt   = broken;
        end
      end
      if (release_held && held_dropped) begin
        broken_nxt = 1'b1;
      end
    end
  end

  // Swallowed members become the held tag after their last sample
  assign hold_this = i_valid && i_marker.last
      && ((role == ROLE_FIRST) || (role == ROLE_MIDDLE) || (role == ROLE_SWALLOW));

  logic release_valid;
  logic hold_release;

  assign hold_release  = hold_this && held_valid_r && !abandon && !(start && release_held);
  assign release_valid = (start && release_held) || hold_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_open_r    <= 1'b0;
      group_expect_r  <= '0;
      group_size_r    <= '0;
      group_length_r  <= '0;
      group_decim_r   <= '0;
      group_broken_r  <= 1'b0;
      held_valid_r    <= 1'b0;
      held_tag_r      <= '0;
      line_role_r     <= ROLE_BYPASS;
      line_zero_r     <= 1'b0;
      index_r         <= '0;
      o_release_valid <= 1'b0;
      o_release_tag   <= '0;
    end else begin
      group_open_r   <= open_nxt;
      group_expect_r <= expect_nxt;
      group_broken_r <= broken_nxt || (hold_release && held_dropped);
      if (bumped) begin
        group_size_r   <= place.members_minus_one;
        group_length_r <= place.length;
        group_decim_r  <= place.decim_minus_one;
      end
      if (start) begin
        line_role_r <= role;
        line_zero_r <= zero;
      end
      if (i_valid && !i_marker.token) begin
        index_r <= (start ? '0 : index_r) + 1'b1;
      end

      if (hold_this) begin
        held_valid_r <= 1'b1;
        held_tag_r   <= i_marker.tag;
      end else if (abandon || (start && release_held)) begin
        held_valid_r <= 1'b0;
      end

      o_release_valid <= release_valid;
      o_release_tag   <= held_tag_r;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1, accumulator read
  // --------------------------------------------------------------------------
  stage_t                   stage_in;
  stage_t                   stage1_r;
  stage_t                   stage2_r;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                   stage3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  iq_pair_t [NUM_BEAMS-1:0] stage1_iq_r;
  iq_pair_t [NUM_BEAMS-1:0] stage2_iq_r;
  iq_pair_t [NUM_BEAMS-1:0] stage3_iq_r;

  always_comb begin
    stage_in = '0;
    stage_in.beat = i_valid && !i_marker.token;
    stage_in.out = i_valid && ((role == ROLE_BYPASS) || (role == ROLE_LAST));
    stage_in.marker = i_marker;
    stage_in.read = i_valid && !i_marker.token && ((role == ROLE_MIDDLE) || (role == ROLE_LAST));
    stage_in.write = i_valid && !i_marker.token && ((role == ROLE_FIRST) || (role == ROLE_MIDDLE));
    stage_in.first = role == ROLE_FIRST;
    stage_in.last = i_valid && !i_marker.token && (role == ROLE_LAST);
    stage_in.zero = zero;
    stage_in.intact = (role == ROLE_LAST) && !zero;
    stage_in.group_begin = group_begin;
    stage_in.index = start ? '0 : index_r;
    stage_in.weight = cfg_weight;
  end

  // Bank by sample parity, address by sample pair
  logic              stage1_bank;
  logic [ADDR_W-1:0] stage1_addr;
  logic              stage2_bank;
  logic [ADDR_W-1:0] stage2_addr;
  logic [BANK_W-1:0] write_data;

  assign stage1_bank = stage1_r.index[0];
  assign stage1_addr = stage1_r.index[INDEX_W-1:1];
  assign stage2_bank = stage2_r.index[0];
  assign stage2_addr = stage2_r.index[INDEX_W-1:1];

  // Pending write-back for the one case where a read and a write meet in one
  // bank: the last sample of a member followed at once by the next member's
  // first sample of the same parity. It drains on the next free cycle of its
  // bank, or is forwarded when its sample is read again. A write-back of a
  // group broken off by the reading item is not held, so it is lost to the
  // read and the ended group never writes late.
  logic              pending_valid_r;
  logic              pending_bank_r;
  logic [ADDR_W-1:0] pending_addr_r;
  logic [BANK_W-1:0] pending_data_r;

  logic              hit_stage2;
  logic              hit_pending;
  logic              ram_read;
  logic [ BANKS-1:0] read_bank;
  logic [ BANKS-1:0] write_bank;
  logic [ BANKS-1:0] collide;
  logic [ BANKS-1:0] drain;
  logic              superseded;
  logic              discard;
  logic              hold;

  assign hit_stage2  = stage1_r.read && stage2_r.write && (stage1_bank == stage2_bank)
      && (stage1_addr == stage2_addr);
  assign hit_pending = stage1_r.read && !hit_stage2 && pending_valid_r
      && (stage1_bank == pending_bank_r) && (stage1_addr == pending_addr_r);
  assign ram_read = stage1_r.read && !hit_stage2 && !hit_pending;
  assign superseded  = pending_valid_r && stage2_r.write && (stage2_bank == pending_bank_r)
      && (stage2_addr == pending_addr_r);
  assign discard = abandon || (start && close_drop && (role == ROLE_BYPASS));
  assign hold = (|collide) && !stage2_r.ended && !discard;

  always_comb begin
    for (int p = 0; p < BANKS; p++) begin
      read_bank[p] = ram_read && (stage1_bank == 1'(p));
      write_bank[p] = stage2_r.write && (stage2_bank == 1'(p));
      collide[p] = read_bank[p] && write_bank[p];
      drain[p]      = pending_valid_r && (pending_bank_r == 1'(p)) && !read_bank[p]
          && !write_bank[p] && !superseded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
    end else if (hold) begin
      pending_valid_r <= 1'b1;
    end else if (hit_pending || (|drain) || superseded || discard) begin
      pending_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold) begin
      pending_bank_r <= stage2_bank;
      pending_addr_r <= stage2_addr;
      pending_data_r <= write_data;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator macros, three 2048x64 per bank
  // --------------------------------------------------------------------------
  logic [BANKS-1:0]             ram_en;
  logic [BANKS-1:0]             ram_we;
  logic [BANKS-1:0][ADDR_W-1:0] ram_addr;
  logic [BANKS-1:0][BANK_W-1:0] ram_wdata;
  logic [BANKS-1:0][BANK_W-1:0] ram_rdata;

  always_comb begin
    for (int p = 0; p < BANKS; p++) begin
      ram_en[p]    = read_bank[p] || write_bank[p] || drain[p];
      ram_we[p]    = !read_bank[p] && (write_bank[p] || drain[p]);
      ram_addr[p]  = read_bank[p] ? stage1_addr : (write_bank[p] ? stage2_addr : pending_addr_r);
      ram_wdata[p] = write_bank[p] ? write_data : pending_data_r;
    end
  end

  for (genvar p = 0; p < BANKS; p++) begin : g_bank
    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      mbf_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(MACRO_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (ram_en[p]),
          .i_we   (ram_we[p]),
          .i_addr (ram_addr[p]),
          .i_wdata(ram_wdata[p][m*MACRO_W+:MACRO_W]),
          .i_wmask({MACRO_W{1'b1}}),
          .o_rdata(ram_rdata[p][m*MACRO_W+:MACRO_W])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2, weight, add and write back
  // --------------------------------------------------------------------------
  acc_t              weighted_r     [NUM_BEAMS][COMPS];
  logic              forward_r;
  logic [BANK_W-1:0] forward_data_r;
  logic [BANK_W-1:0] read_data;
  acc_t              accumulated    [NUM_BEAMS][COMPS];
  logic [ LANES-1:0] acc_clipped;

  always_ff @(posedge i_clk) begin
    forward_r      <= hit_stage2 || hit_pending;
    forward_data_r <= hit_stage2 ? write_data : pending_data_r;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      weighted_r[b][0] <= acc_t'($signed(
          stage1_iq_r[b].i
      )) * acc_t'($signed(
          {1'b0, stage1_r.weight}
      ));
      weighted_r[b][1] <= acc_t'($signed(
          stage1_iq_r[b].q
      )) * acc_t'($signed(
          {1'b0, stage1_r.weight}
      ));
    end
  end

  assign read_data = forward_r ? forward_data_r : ram_rdata[stage2_bank];

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        logic signed [COMP_ACC_W:0] sum;
        sum = stage2_r.first ? (COMP_ACC_W + 1)'(weighted_r[b][c]) :
            (COMP_ACC_W + 1)'($signed(read_data[(2*b+c)*COMP_ACC_W+:COMP_ACC_W])) +
            (COMP_ACC_W + 1)'(weighted_r[b][c]);
        acc_clipped[2*b+c] = 1'b0;
        if (sum > ACC_MAX) begin
          sum = ACC_MAX;
          acc_clipped[2*b+c] = 1'b1;
        end else if (sum < ACC_MIN) begin
          sum = ACC_MIN;
          acc_clipped[2*b+c] = 1'b1;
        end
        accumulated[b][c] = acc_t'(sum);
        write_data[(2*b+c)*COMP_ACC_W+:COMP_ACC_W] = accumulated[b][c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3, normalization
  // --------------------------------------------------------------------------
  acc_t                     total_r         [NUM_BEAMS][COMPS];
  iq_pair_t [NUM_BEAMS-1:0] normalized;
  logic     [    LANES-1:0] out_clipped;
  logic                     group_clipped_r;
  logic                     stage2_clipped;
  logic                     stage3_clipped;

  assign stage2_clipped = (stage2_r.write || stage2_r.last) && !stage2_r.first && !stage2_r.zero
      && (|acc_clipped);

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        total_r[b][c] <= accumulated[b][c];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int c = 0; c < COMPS; c++) begin
        logic signed [COMP_ACC_W-NORM_SHIFT:0] scaled;
        logic [IQ_W-1:0] value;
        scaled = (COMP_ACC_W - NORM_SHIFT + 1)'(((COMP_ACC_W + 1)'(total_r[b][c])
            + (COMP_ACC_W + 1)'(1 << (NORM_SHIFT - 1))) >>> NORM_SHIFT);
        out_clipped[2*b+c] = 1'b0;
        if (scaled > OUT_MAX) begin
          value = IQ_W'(OUT_MAX);
          out_clipped[2*b+c] = 1'b1;
        end else if (scaled < OUT_MIN) begin
          value = IQ_W'(OUT_MIN);
          out_clipped[2*b+c] = 1'b1;
        end else begin
          value = IQ_W'(scaled);
        end
        if (stage3_r.zero) begin
          value = '0;
          out_clipped[2*b+c] = 1'b0;
        end
        if (c == 0) begin
          normalized[b].i = value;
        end else begin
          normalized[b].q = value;
        end
      end
    end
  end

  assign stage3_clipped = stage3_r.last && (|out_clipped);

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------
  stage_t injected;

  // An abandoned group leaves its drop token in the free slot of the
  // swallowed beat that entered one cycle before the interrupting line.
  always_comb begin
    injected = stage1_r;
    if (abandon) begin
      injected.out    = 1'b1;
      injected.marker = '{start: 1'b1, last: 1'b1, token: 1'b1, tag: held_tag_r};
      injected.ended  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= '0;
      stage2_r <= '0;
      stage3_r <= '0;
    end else begin
      stage1_r <= stage_in;
      stage2_r <= injected;
      stage3_r <= stage2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_iq_r <= i_iq;
    stage2_iq_r <= abandon ? '0 : stage1_iq_r;
    stage3_iq_r <= stage2_iq_r;
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  line_event_t [     EVENT_CANDIDATES-1:0] candidate;
  line_event_t                             event_queue_r [                 EVENT_DEPTH];
  logic        [$clog2(EVENT_DEPTH+1)-1:0] event_count_r;
  line_event_t                             merged        [EVENT_DEPTH+EVENT_CANDIDATES];
  int unsigned                             merged_count;
  logic                                    group_flag;

  assign group_flag = stage3_r.last && stage3_r.marker.last && stage3_r.intact
      && (group_clipped_r || stage3_clipped);

  always_comb begin
    candidate = '0;
    candidate[0].valid = abandon;
    candidate[0].tag = held_tag_r;
    candidate[0].cause = DROP_COMPOUND;
    candidate[1].valid = start && close_drop;
    candidate[1].tag = i_marker.tag;
    candidate[1].cause = DROP_COMPOUND;
    candidate[2].valid = group_flag;
    candidate[2].tag = stage3_r.marker.tag;
    candidate[2].cause = DROP_NONE;
    candidate[2].flags.compound_saturated = 1'b1;

    for (int k = 0; k < EVENT_DEPTH + EVENT_CANDIDATES; k++) begin
      merged[k] = '0;
    end
    merged_count = 0;
    for (int k = 0; k < EVENT_DEPTH; k++) begin
      if (k < int'(event_count_r)) begin
        merged[merged_count] = event_queue_r[k];
        merged_count++;
      end
    end
    for (int k = 0; k < EVENT_CANDIDATES; k++) begin
      if (candidate[k].valid) begin
        merged[merged_count] = candidate[k];
        merged_count++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event         <= '0;
      event_count_r   <= '0;
      group_clipped_r <= 1'b0;
    end else begin
      o_event <= merged[0];
      for (int k = 0; k < EVENT_DEPTH; k++) begin
        event_queue_r[k] <= merged[k+1];
      end
      event_count_r <= (merged_count == 0) ? '0 : ($clog2(EVENT_DEPTH + 1))'(merged_count - 1);

      if (stage2_r.group_begin) begin
        group_clipped_r <= stage2_clipped;
      end else if (stage2_clipped || stage3_clipped) begin
        group_clipped_r <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= stage3_r.out;
    end
  end

  always_ff @(posedge i_clk) begin
    o_marker <= stage3_r.marker;
    o_iq     <= stage3_r.last ? normalized : stage3_iq_r;
  end

`ifndef SYNTHESIS
  // No bank sees a read and a write in one cycle
  a_bank_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_en[0] && ram_we[0] && read_bank[0]) && !(ram_en[1] && ram_we[1] && read_bank[1]));

  // Reads and write-backs meet only where a member follows its predecessor
  a_collide_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |collide |-> stage1_r.index == '0);

  // The pending write is consumed before another collision needs it
  a_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |collide |-> !pending_valid_r || hit_pending || superseded || (|drain));

  // The injected token lands in a slot without output
  a_inject_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abandon |-> !stage1_r.out && held_valid_r);

  // A compounded line fits the accumulator
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_in.beat && (stage_in.read || stage_in.write) && !start |-> index_r != '0);

  // Event queue never overflows
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merged_count <= EVENT_DEPTH + 1);

  // Releases only name a held tag
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> held_valid_r);

  // Fixed latency from input to output
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, LATENCY
  ) || $past(
      abandon, LATENCY - 1
  ));

  // Cover points
  c_comp_group_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && member_match && closes && !close_drop);
  c_comp_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event.valid && o_event.cause == DROP_COMPOUND);
`endif

endmodule
