// ============================================================================
// mbf_regs_csr.sv : control, status and event registers
// ============================================================================

module mbf_regs_csr
  import mbf_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Setup cycle, for the decode and write checks
    input  logic        [          11:0]      i_csr_offset,
    input  logic        [          15:0]      i_pwdata,
    input  logic        [           1:0]      i_pstrb,
    output logic                              o_mapped,
    output logic                              o_write_error,
    // Captured transfer, for writes and read data
    input  logic                              i_csr_write,
    input  logic        [          11:0]      i_held_offset,
    input  logic        [APB_DATA_W-1:0]      i_wdata,
    input  logic        [APB_DATA_W-1:0]      i_held_mask,
    output logic        [APB_DATA_W-1:0]      o_rdata,
    // Table banks
    input  bank_set_t                         i_bank_active,
    input  bank_set_t                         i_swap_pending,
    input  bank_set_t                         i_swap_frame,
    input  logic        [NUM_TABLES-1:0][1:0] i_in_use,
    input  bank_set_t                         i_settled_pending,
    input  logic                              i_swap_done,
    output logic                              o_swap_write,
    // Settings and interrupt
    output regs_cfg_t                         o_cfg,
    output logic                              o_irq,
    output logic                              o_walk_we,
    output line_index_t                       o_walk_wdata,
    // Block status
    input  logic        [           2:0]      i_options,
    input  logic        [ LINE_TAGS-1:0]      i_tag_busy,
    input  timestamp_t                        i_sample_count,
    input  desc_event_t                       i_desc_event,
    input  line_index_t                       i_walk_pos,
    input  logic                              i_early_trigger,
    input  logic                              i_trigger_lost,
    input  logic                              i_restart_skipped,
    input  logic        [           2:0]      i_queue_count,
    input  logic                              i_trigger_waiting
);

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_FEATURES = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_IRQ_PENDING = 12'h018;
  localparam logic [11:0] REG_SWAP = 12'h020;
  localparam logic [11:0] REG_BANKS = 12'h024;
  localparam logic [11:0] REG_FRAME_LEN = 12'h028;
  localparam logic [11:0] REG_WALK_POS = 12'h02C;
  localparam logic [11:0] REG_COND = 12'h030;
  localparam logic [11:0] REG_RING_BASE = 12'h040;
  localparam logic [11:0] REG_SLOT_STRIDE = 12'h044;
  localparam logic [11:0] REG_SLOT_COUNT = 12'h048;
  localparam logic [11:0] REG_DESC_BASE = 12'h04C;
  localparam logic [11:0] REG_LINE_COUNT = 12'h050;
  localparam logic [11:0] REG_DROP_COUNT = 12'h054;
  localparam logic [11:0] REG_SAMPLE_COUNT = 12'h058;
  localparam logic [11:0] REG_DEAD_LO = 12'h060;
  localparam logic [11:0] REG_DEAD_HI = 12'h064;
  localparam logic [11:0] REG_LANE_MAP = 12'h100;

  localparam logic [31:0] BLOCK_ID = 32'h4D42_4601;
  localparam int LANE_WORDS = 16;

  // Event bits, drop cause n sets bit n and a complete line sets bit 0
  localparam int EVENT_W = 19;
  localparam int EV_DESC_ERROR = 11;
  localparam int EV_EARLY_TRIGGER = 12;
  localparam int EV_TRIGGER_LOST = 13;
  localparam int EV_OVERRANGE = 14;
  localparam int EV_FILTER_SAT = 15;
  localparam int EV_COMPOUND_SAT = 16;
  localparam int EV_SWAP_DONE = 17;
  localparam int EV_RESTART_SKIPPED = 18;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic csr_mapped;

  always_comb begin
    case (i_csr_offset)
      REG_ID, REG_FEATURES, REG_CTRL, REG_STATUS, REG_EVENTS, REG_IRQ_ENABLE,
      REG_IRQ_PENDING, REG_SWAP, REG_BANKS, REG_FRAME_LEN, REG_WALK_POS, REG_COND,
      REG_RING_BASE, REG_SLOT_STRIDE, REG_SLOT_COUNT, REG_DESC_BASE, REG_LINE_COUNT,
      REG_DROP_COUNT, REG_SAMPLE_COUNT, REG_DEAD_LO, REG_DEAD_HI:
      csr_mapped = 1'b1;
      default:
      csr_mapped = (i_csr_offset >= REG_LANE_MAP)
          && (i_csr_offset < REG_LANE_MAP + 12'(4 * LANE_WORDS));
    endcase
  end

  assign o_mapped = csr_mapped;

  // --------------------------------------------------------------------------
  // Control and status state
  // --------------------------------------------------------------------------
  logic                                   enable_r;
  logic                                   hp_bypass_r;
  logic [             3:0]                hp_shift_r;
  logic [  LINE_INDEX_W:0]                frame_length_r;
  logic [            31:0]                ring_base_r;
  logic [            31:0]                slot_stride_r;
  logic [            15:0]                slot_count_r;
  logic [            31:0]                desc_base_r;
  logic [            31:0]                line_count_r;
  logic [            31:0]                drop_count_r;
  logic [NUM_CHANNELS-1:0]                dead_r;
  logic [            63:0]                dead_word;
  logic [NUM_CHANNELS-1:0][CHANNEL_W-1:0] lane_map_r;
  logic [     EVENT_W-1:0]                events_r;
  logic [     EVENT_W-1:0]                irq_enable_r;
  logic                                   count_line_r;
  logic                                   count_drop_r;
  logic                                   irq_r;

  // --------------------------------------------------------------------------
  // Register read values
  // --------------------------------------------------------------------------
  logic [            15:0]                byte_mask;
  logic [            31:0]                csr_rdata;
  logic [             4:0]                busy_tags;
  logic [             3:0]                held_lane_word;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      byte_mask[b*8+:8] = {8{i_pstrb[b]}};
    end
  end

  always_comb begin
    busy_tags = '0;
    for (int t = 0; t < LINE_TAGS; t++) begin
      busy_tags = busy_tags + 5'(i_tag_busy[t]);
    end
  end

  assign held_lane_word = i_held_offset[5:2];

  always_comb begin
    dead_word                   = '0;
    dead_word[NUM_CHANNELS-1:0] = dead_r;
  end

  always_comb begin
    csr_rdata = '0;
    case (i_held_offset)
      REG_ID: csr_rdata = BLOCK_ID;
      REG_FEATURES:
      csr_rdata = {5'h0, i_options, 4'h0, 4'(NUM_BEAMS), 8'(NUM_ELEMENTS), 8'(NUM_CHANNELS)};
      REG_CTRL: csr_rdata = {31'h0, enable_r};
      REG_STATUS: csr_rdata = {23'h0, busy_tags, 1'b0, i_queue_count};
      REG_EVENTS: csr_rdata = 32'(events_r);
      REG_IRQ_ENABLE: csr_rdata = 32'(irq_enable_r);
      REG_IRQ_PENDING: csr_rdata = 32'(events_r & irq_enable_r);
      REG_SWAP: csr_rdata = {24'h0, i_swap_frame & i_swap_pending, i_swap_pending};
      REG_BANKS: begin
        csr_rdata[3:0] = i_bank_active;
        for (int t = 0; t < NUM_TABLES; t++) begin
          csr_rdata[8+t]  = i_in_use[t][0];
          csr_rdata[12+t] = i_in_use[t][1];
        end
      end
      REG_FRAME_LEN: csr_rdata = 32'(frame_length_r);
      REG_WALK_POS: csr_rdata = 32'(i_walk_pos);
      REG_COND: csr_rdata = {23'h0, hp_bypass_r, 4'h0, hp_shift_r};
      REG_RING_BASE: csr_rdata = ring_base_r;
      REG_SLOT_STRIDE: csr_rdata = slot_stride_r;
      REG_SLOT_COUNT: csr_rdata = 32'(slot_count_r);
      REG_DESC_BASE: csr_rdata = desc_base_r;
      REG_LINE_COUNT: csr_rdata = line_count_r;
      REG_DROP_COUNT: csr_rdata = drop_count_r;
      REG_SAMPLE_COUNT: csr_rdata = i_sample_count;
      REG_DEAD_LO: csr_rdata = dead_word[31:0];
      REG_DEAD_HI: csr_rdata = dead_word[63:32];
      // Bytes of channels past the channel count read as zero
      default: begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (held_lane_word == 4'(c / 4)) begin
            csr_rdata[(c%4)*8+:CHANNEL_W] = lane_map_r[c];
          end
        end
      end
    endcase
  end

  assign o_rdata = csr_rdata;

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  logic      [          31:0] merged;
  logic      [LINE_INDEX_W:0] frame_merged;
  logic      [          15:0] slot_count_merged;
  logic                       csr_read_only;
  logic                       csr_static;
  logic                       csr_walk;
  logic                       csr_bad_value;
  bank_set_t                  swap_line;
  bank_set_t                  swap_frame;
  bank_set_t                  swap_request;

  assign merged = (csr_rdata & ~i_held_mask) | (i_wdata & i_held_mask);
  assign frame_merged = (frame_length_r & ~byte_mask[LINE_INDEX_W:0])
      | (i_pwdata[LINE_INDEX_W:0] & byte_mask[LINE_INDEX_W:0]);
  assign slot_count_merged = (slot_count_r & ~byte_mask[15:0]) | (i_pwdata[15:0] & byte_mask[15:0]);

  assign csr_read_only = (i_csr_offset == REG_ID) || (i_csr_offset == REG_FEATURES)
      || (i_csr_offset == REG_STATUS) || (i_csr_offset == REG_IRQ_PENDING)
      || (i_csr_offset == REG_BANKS) || (i_csr_offset == REG_SAMPLE_COUNT);

  // Settings that the running datapath depends on change only while disabled
  assign csr_static = (i_csr_offset == REG_FRAME_LEN) || (i_csr_offset == REG_WALK_POS)
      || (i_csr_offset == REG_RING_BASE) || (i_csr_offset == REG_SLOT_STRIDE)
      || (i_csr_offset == REG_SLOT_COUNT) || (i_csr_offset == REG_DESC_BASE)
      || (i_csr_offset == REG_DEAD_LO) || (i_csr_offset == REG_DEAD_HI)
      || (i_csr_offset >= REG_LANE_MAP);

  // FRAME_LEN and WALK_POS are also refused while a trigger waits. The flag
  // comes from a register of the sequencer and is judged in the setup cycle,
  // so a write whose setup cycle meets the decision of the last waiting
  // trigger is refused as well.
  assign csr_walk = (i_csr_offset == REG_FRAME_LEN) || (i_csr_offset == REG_WALK_POS);

  assign swap_line = i_pwdata[3:0] & {NUM_TABLES{i_pstrb[0]}};
  assign swap_frame = i_pwdata[7:4] & {NUM_TABLES{i_pstrb[0]}};
  assign swap_request = swap_line | swap_frame;

  always_comb begin
    csr_bad_value = 1'b0;
    if (i_csr_offset == REG_FRAME_LEN) begin
      csr_bad_value = (frame_merged == '0) || (frame_merged > (LINE_INDEX_W + 1)'(LINE_ENTRIES));
    end else if (i_csr_offset == REG_SLOT_COUNT) begin
      csr_bad_value = (slot_count_merged == '0);
    end else if (i_csr_offset == REG_SWAP) begin
      csr_bad_value = ((swap_request & i_settled_pending) != '0);
    end
  end

  assign o_write_error = csr_read_only || (csr_static && enable_r)
      || (csr_walk && i_trigger_waiting) || csr_bad_value;

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      hp_bypass_r    <= 1'b1;
      hp_shift_r     <= '0;
      frame_length_r <= (LINE_INDEX_W + 1)'(1);
      ring_base_r    <= '0;
      slot_stride_r  <= '0;
      slot_count_r   <= 16'd1;
      desc_base_r    <= '0;
      dead_r         <= '0;
      irq_enable_r   <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        lane_map_r[c] <= CHANNEL_W'(c);
      end
    end else if (i_csr_write) begin
      case (i_held_offset)
        REG_CTRL:        enable_r <= merged[0];
        REG_IRQ_ENABLE:  irq_enable_r <= merged[EVENT_W-1:0];
        REG_FRAME_LEN:   frame_length_r <= merged[LINE_INDEX_W:0];
        REG_COND: begin
          hp_shift_r  <= merged[3:0];
          hp_bypass_r <= merged[8];
        end
        REG_RING_BASE:   ring_base_r <= {merged[31:8], 8'h00};
        REG_SLOT_STRIDE: slot_stride_r <= {merged[31:8], 8'h00};
        REG_SLOT_COUNT:  slot_count_r <= merged[15:0];
        REG_DESC_BASE:   desc_base_r <= {merged[31:4], 4'h0};
        REG_DEAD_LO, REG_DEAD_HI: begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (i_held_offset[2] == 1'(c / 32)) begin
              dead_r[c] <= merged[c%32];
            end
          end
        end
        // Bytes of channels past the channel count are dropped
        default: begin
          if (i_held_offset >= REG_LANE_MAP) begin
            for (int c = 0; c < NUM_CHANNELS; c++) begin
              if (held_lane_word == 4'(c / 4)) begin
                lane_map_r[c] <= merged[(c%4)*8+:CHANNEL_W];
              end
            end
          end
        end
      endcase
    end
  end

  assign o_walk_we    = i_csr_write && (i_held_offset == REG_WALK_POS);
  assign o_walk_wdata = merged[LINE_INDEX_W-1:0];
  assign o_swap_write = i_csr_write && (i_held_offset == REG_SWAP);

  // --------------------------------------------------------------------------
  // Counters, a register write wins over a count
  // --------------------------------------------------------------------------
  logic [31:0] line_count_merged;
  logic [31:0] drop_count_merged;

  // Counter writes merge with the counter itself, which keeps the register
  // read mux off the carry chain
  assign line_count_merged = (line_count_r & ~i_held_mask) | (i_wdata & i_held_mask);
  assign drop_count_merged = (drop_count_r & ~i_held_mask) | (i_wdata & i_held_mask);

  // Descriptor events are registered before they count, to keep the cause
  // decode off the carry chain of the counters. An event in the cycle of a
  // counter write is dropped there, so that the write still wins over it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_line_r <= 1'b0;
      count_drop_r <= 1'b0;
      line_count_r <= '0;
      drop_count_r <= '0;
    end else begin
      count_line_r <= i_desc_event.valid && (i_desc_event.cause == DROP_NONE)
          && !(i_csr_write && (i_held_offset == REG_LINE_COUNT));
      count_drop_r <= i_desc_event.valid && (i_desc_event.cause != DROP_NONE)
          && !(i_csr_write && (i_held_offset == REG_DROP_COUNT));
      if (i_csr_write && (i_held_offset == REG_LINE_COUNT)) begin
        line_count_r <= line_count_merged;
      end else if (count_line_r) begin
        line_count_r <= line_count_r + 1'b1;
      end
      if (i_csr_write && (i_held_offset == REG_DROP_COUNT)) begin
        drop_count_r <= drop_count_merged;
      end else if (count_drop_r) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sticky events and interrupt, a set wins over a clear
  // --------------------------------------------------------------------------
  logic [EVENT_W-1:0] event_set;
  logic [EVENT_W-1:0] event_clear;

  always_comb begin
    event_set = '0;
    if (i_desc_event.valid) begin
      if (i_desc_event.cause <= DROP_COMPOUND) begin
        event_set[5'(i_desc_event.cause)] = 1'b1;
      end
      event_set[EV_DESC_ERROR]    = i_desc_event.desc_error;
      event_set[EV_OVERRANGE]     = i_desc_event.flags.overrange;
      event_set[EV_FILTER_SAT]    = i_desc_event.flags.filter_saturated;
      event_set[EV_COMPOUND_SAT]  = i_desc_event.flags.compound_saturated;
      event_set[EV_EARLY_TRIGGER] = i_desc_event.flags.early_trigger;
    end
    event_set[EV_EARLY_TRIGGER]   = event_set[EV_EARLY_TRIGGER] | i_early_trigger;
    event_set[EV_TRIGGER_LOST]    = i_trigger_lost;
    event_set[EV_RESTART_SKIPPED] = i_restart_skipped;
    event_set[EV_SWAP_DONE]       = i_swap_done;
  end

  assign event_clear = (i_csr_write && (i_held_offset == REG_EVENTS))
      ? (i_wdata[EVENT_W-1:0] & i_held_mask[EVENT_W-1:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      events_r <= (events_r & ~event_clear) | event_set;
      irq_r    <= (events_r & irq_enable_r) != '0;
    end
  end

  assign o_irq = irq_r;

  // --------------------------------------------------------------------------
  // Static settings
  // --------------------------------------------------------------------------
  always_comb begin
    o_cfg               = '0;
    o_cfg.enable        = enable_r;
    o_cfg.hp_bypass     = hp_bypass_r;
    o_cfg.hp_shift      = hp_shift_r;
    o_cfg.lane_map      = lane_map_r;
    o_cfg.dead_channels = dead_r;
    o_cfg.frame_length  = frame_length_r;
    o_cfg.ring_base     = ring_base_r;
    o_cfg.slot_stride   = slot_stride_r;
    o_cfg.slot_count    = slot_count_r;
    o_cfg.desc_base     = desc_base_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_walk_write_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_csr_write && ((i_held_offset == REG_WALK_POS) || (i_held_offset == REG_FRAME_LEN)))
        |-> !$past(
        i_trigger_waiting
    );
  endproperty
  a_walk_write_idle :
  assert property (p_walk_write_idle)
  else $error("mbf_regs: walk setting written while a trigger waited");

  property p_frame_length_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (frame_length_r != '0) && (frame_length_r <= (LINE_INDEX_W + 1)'(LINE_ENTRIES));
  endproperty
  a_frame_length_range :
  assert property (p_frame_length_range)
  else $error("mbf_regs: frame length out of range");

  c_regs_irq_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !o_irq ##1 o_irq);
`endif

endmodule
