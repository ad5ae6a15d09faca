// ============================================================================
// mbf_regs.sv : APB4 register file, table banks and status
// ============================================================================

module mbf_regs
  import mbf_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // APB4 slave
    input  logic                                            i_psel,
    input  logic                                            i_penable,
    input  logic                                            i_pwrite,
    input  logic         [APB_ADDR_W-1:0]                   i_paddr,
    input  logic         [APB_DATA_W-1:0]                   i_pwdata,
    input  logic         [           3:0]                   i_pstrb,
    input  logic         [           2:0]                   i_pprot,
    output logic         [APB_DATA_W-1:0]                   o_prdata,
    output logic                                            o_pready,
    output logic                                            o_pslverr,
    output logic                                            o_irq,
    // Static settings
    output regs_cfg_t                                       o_cfg,
    // Delay engine line-table port
    input  logic                                            i_lt_req,
    input  logic                                            i_lt_bank,
    input  line_index_t                                     i_lt_index,
    input  logic         [           3:0]                   i_lt_word,
    output logic                                            o_lt_gnt,
    output logic                                            o_lt_rvalid,
    output logic         [          63:0]                   o_lt_rdata,
    // Delay engine geometry port
    input  logic                                            i_geo_req,
    input  logic                                            i_geo_bank,
    input  logic         [ ELEMENT_W-1:0]                   i_geo_element,
    output logic                                            o_geo_gnt,
    output logic                                            o_geo_rvalid,
    output element_t                                        o_geo_rdata,
    output scale_t       [           1:0]                   o_geo_scale,
    // Flop tables
    output apod_weight_t [           1:0][APOD_ENTRIES-1:0] o_apod_table,
    output filter_bank_t [           1:0]                   o_filter_bank,
    // Descriptor outcomes from the DMA
    input  desc_event_t                                     i_desc_event,
    // Line contexts, for the banks in use
    input  logic         [ LINE_TAGS-1:0]                   i_tag_busy,
    input  line_ctx_t    [ LINE_TAGS-1:0]                   i_line_ctx,
    input  timestamp_t                                      i_sample_count,
    // Sequencer
    input  logic                                            i_seq_lt_req,
    input  line_index_t                                     i_seq_lt_index,
    output logic                                            o_seq_lt_gnt,
    output logic                                            o_seq_yield,
    output logic         [           1:0][            63:0] o_seq_lt_rdata,
    output logic                                            o_seq_lt_written,
    output line_index_t                                     o_seq_lt_written_index,
    output logic         [           1:0][            63:0] o_seq_entry0,
    output bank_set_t                                       o_bank_active,
    output bank_set_t                                       o_swap_pending,
    output bank_set_t                                       o_swap_frame,
    input  bank_set_t                                       i_swap_apply,
    output logic                                            o_walk_we,
    output line_index_t                                     o_walk_wdata,
    input  line_index_t                                     i_walk_pos,
    input  logic                                            i_early_trigger,
    input  logic                                            i_trigger_lost,
    input  logic                                            i_restart_skipped,
    input  logic         [           2:0]                   i_queue_count,
    input  logic         [           2:0]                   i_options,
    input  logic                                            i_trigger_waiting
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
  logic                  setup;
  logic                  access;
  logic                  in_csr;
  logic                  in_line;
  logic                  in_geo;
  logic                  in_apod;
  logic                  in_filter;
  logic [          11:0] csr_offset;
  logic [           7:0] geo_slot;
  logic                  geo_scale_hit;
  logic                  geo_element_hit;
  logic                  in_ram;
  logic                  in_table;
  logic [           1:0] table_id;
  logic                  table_bank;
  logic                  coef_mapped;
  logic                  csr_mapped;
  logic                  mapped;

  // Transfer captured in the setup cycle, for read data and writes
  logic [APB_ADDR_W-1:2] addr_r;
  logic [APB_DATA_W-1:0] wdata_r;
  logic [           3:0] strb_r;
  logic [          11:0] held_offset;
  logic                  held_csr;
  logic                  held_scale;
  logic                  held_apod;
  logic                  held_filter;

  assign setup           = i_psel && !i_penable;
  assign access          = i_psel && i_penable;
  assign in_csr          = (i_paddr[17:12] == 6'h00);
  assign in_line         = (i_paddr[17:16] == 2'b01);
  assign in_geo          = (i_paddr[17:13] == 5'b10000);
  assign in_apod         = (i_paddr[17:10] == 8'h88);
  assign in_filter       = (i_paddr[17:12] == 6'h24);
  assign csr_offset      = {i_paddr[11:2], 2'b00};
  assign held_offset     = {addr_r[11:2], 2'b00};
  assign held_csr        = (addr_r[17:12] == 6'h00);
  assign held_scale      = (addr_r[17:13] == 5'b10000) && (addr_r[11:2] == 10'd0);
  assign held_apod       = (addr_r[17:10] == 8'h88);
  assign held_filter     = (addr_r[17:12] == 6'h24);

  assign geo_slot        = i_paddr[11:4];
  assign geo_scale_hit   = in_geo && (geo_slot == 8'd0) && (i_paddr[3:2] == 2'd0);
  assign geo_element_hit = in_geo && (geo_slot != 8'd0) && (geo_slot <= 8'(NUM_ELEMENTS));
  assign in_ram          = in_line || geo_element_hit;
  assign in_table        = in_line || in_geo || in_apod || in_filter;

  always_comb begin
    table_id   = 2'(TABLE_LINE);
    table_bank = i_paddr[15];
    if (in_geo) begin
      table_id   = 2'(TABLE_GEOM);
      table_bank = i_paddr[12];
    end else if (in_apod) begin
      table_id   = 2'(TABLE_APOD);
      table_bank = i_paddr[9];
    end else if (in_filter) begin
      table_id   = 2'(TABLE_FILT);
      table_bank = i_paddr[11];
    end
  end

  always_comb begin
    case (csr_offset)
      REG_ID, REG_FEATURES, REG_CTRL, REG_STATUS, REG_EVENTS, REG_IRQ_ENABLE,
      REG_IRQ_PENDING, REG_SWAP, REG_BANKS, REG_FRAME_LEN, REG_WALK_POS, REG_COND,
      REG_RING_BASE, REG_SLOT_STRIDE, REG_SLOT_COUNT, REG_DESC_BASE, REG_LINE_COUNT,
      REG_DROP_COUNT, REG_SAMPLE_COUNT, REG_DEAD_LO, REG_DEAD_HI:
      csr_mapped = 1'b1;
      default:
      csr_mapped = (csr_offset >= REG_LANE_MAP)
          && (csr_offset < REG_LANE_MAP + 12'(4 * LANE_WORDS));
    endcase
  end

  assign mapped = (in_csr && csr_mapped) || in_line || geo_scale_hit || geo_element_hit
      || in_apod || (in_filter && coef_mapped);

  // --------------------------------------------------------------------------
  // Control and status state
  // --------------------------------------------------------------------------
  logic                                        enable_r;
  logic                                        hp_bypass_r;
  logic      [             3:0]                hp_shift_r;
  logic      [  LINE_INDEX_W:0]                frame_length_r;
  logic      [            31:0]                ring_base_r;
  logic      [            31:0]                slot_stride_r;
  logic      [            15:0]                slot_count_r;
  logic      [            31:0]                desc_base_r;
  logic      [            31:0]                line_count_r;
  logic      [            31:0]                drop_count_r;
  logic      [NUM_CHANNELS-1:0]                dead_r;
  logic      [            63:0]                dead_word;
  logic      [NUM_CHANNELS-1:0][CHANNEL_W-1:0] lane_map_r;
  logic      [     EVENT_W-1:0]                events_r;
  logic      [     EVENT_W-1:0]                irq_enable_r;
  bank_set_t                                   active_r;
  bank_set_t                                   pending_r;
  bank_set_t                                   frame_r;
  logic      [  NUM_TABLES-1:0][          1:0] in_use_r;
  scale_t    [             1:0]                scale_r;
  logic      [  APB_DATA_W-1:0]                prdata_r;
  logic                                        pready_r;
  logic                                        pslverr_r;
  logic                                        read_wait_r;
  logic                                        local_read_r;
  logic                                        count_line_r;
  logic                                        count_drop_r;
  logic                                        irq_r;

  // --------------------------------------------------------------------------
  // Register read values
  // --------------------------------------------------------------------------
  logic      [            15:0]                byte_mask;
  logic      [            31:0]                held_mask;
  logic      [            31:0]                csr_rdata;
  logic      [             4:0]                busy_tags;
  logic      [             3:0]                held_lane_word;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      byte_mask[b*8+:8] = {8{i_pstrb[b]}};
    end
    for (int b = 0; b < 4; b++) begin
      held_mask[b*8+:8] = {8{strb_r[b]}};
    end
  end

  always_comb begin
    busy_tags = '0;
    for (int t = 0; t < LINE_TAGS; t++) begin
      busy_tags = busy_tags + 5'(i_tag_busy[t]);
    end
  end

  assign held_lane_word = held_offset[5:2];

  always_comb begin
    dead_word                   = '0;
    dead_word[NUM_CHANNELS-1:0] = dead_r;
  end

  always_comb begin
    csr_rdata = '0;
    case (held_offset)
      REG_ID: csr_rdata = BLOCK_ID;
      REG_FEATURES:
      csr_rdata = {5'h0, i_options, 4'h0, 4'(NUM_BEAMS), 8'(NUM_ELEMENTS), 8'(NUM_CHANNELS)};
      REG_CTRL: csr_rdata = {31'h0, enable_r};
      REG_STATUS: csr_rdata = {23'h0, busy_tags, 1'b0, i_queue_count};
      REG_EVENTS: csr_rdata = 32'(events_r);
      REG_IRQ_ENABLE: csr_rdata = 32'(irq_enable_r);
      REG_IRQ_PENDING: csr_rdata = 32'(events_r & irq_enable_r);
      REG_SWAP: csr_rdata = {24'h0, frame_r & pending_r, pending_r};
      REG_BANKS: begin
        csr_rdata[3:0] = active_r;
        for (int t = 0; t < NUM_TABLES; t++) begin
          csr_rdata[8+t]  = in_use_r[t][0];
          csr_rdata[12+t] = in_use_r[t][1];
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
  bank_set_t                  held_swap_line;
  bank_set_t                  held_swap_frame;
  bank_set_t                  held_swap_request;
  bank_set_t                  settled_active;
  bank_set_t                  settled_pending;
  logic                       table_locked;
  logic                       line_locked;
  logic                       geo_locked;
  logic                       write_error;
  logic                       error;

  assign merged = (csr_rdata & ~held_mask) | (wdata_r & held_mask);
  assign frame_merged = (frame_length_r & ~byte_mask[LINE_INDEX_W:0])
      | (i_pwdata[LINE_INDEX_W:0] & byte_mask[LINE_INDEX_W:0]);
  assign slot_count_merged = (slot_count_r & ~byte_mask[15:0]) | (i_pwdata[15:0] & byte_mask[15:0]);

  assign csr_read_only = (csr_offset == REG_ID) || (csr_offset == REG_FEATURES)
      || (csr_offset == REG_STATUS) || (csr_offset == REG_IRQ_PENDING)
      || (csr_offset == REG_BANKS) || (csr_offset == REG_SAMPLE_COUNT);

  // Settings that the running datapath depends on change only while disabled
  assign csr_static = (csr_offset == REG_FRAME_LEN) || (csr_offset == REG_WALK_POS)
      || (csr_offset == REG_RING_BASE) || (csr_offset == REG_SLOT_STRIDE)
      || (csr_offset == REG_SLOT_COUNT) || (csr_offset == REG_DESC_BASE)
      || (csr_offset == REG_DEAD_LO) || (csr_offset == REG_DEAD_HI)
      || (csr_offset >= REG_LANE_MAP);

  // FRAME_LEN and WALK_POS are also refused while a trigger waits. The flag
  // comes from a register of the sequencer and is judged in the setup cycle,
  // so a write whose setup cycle meets the decision of the last waiting
  // trigger is refused as well.
  assign csr_walk = (csr_offset == REG_FRAME_LEN) || (csr_offset == REG_WALK_POS);

  assign swap_line = i_pwdata[3:0] & {NUM_TABLES{i_pstrb[0]}};
  assign swap_frame = i_pwdata[7:4] & {NUM_TABLES{i_pstrb[0]}};
  assign swap_request = swap_line | swap_frame;

  assign held_swap_line = wdata_r[3:0] & {NUM_TABLES{strb_r[0]}};
  assign held_swap_frame = wdata_r[7:4] & {NUM_TABLES{strb_r[0]}};
  assign held_swap_request = held_swap_line | held_swap_frame;

  always_comb begin
    csr_bad_value = 1'b0;
    if (csr_offset == REG_FRAME_LEN) begin
      csr_bad_value = (frame_merged == '0) || (frame_merged > (LINE_INDEX_W + 1)'(LINE_ENTRIES));
    end else if (csr_offset == REG_SLOT_COUNT) begin
      csr_bad_value = (slot_count_merged == '0);
    end else if (csr_offset == REG_SWAP) begin
      csr_bad_value = ((swap_request & settled_pending) != '0);
    end
  end

  // Writes are judged one cycle ahead of the access phase. A swap left
  // pending when the block was disabled takes effect at this edge, so the
  // checks see the banks as they will be then.
  assign settled_active = enable_r ? active_r : (active_r ^ pending_r);
  assign settled_pending = enable_r ? pending_r : '0;

  // A shadow bank with a swap pending is locked as well, so that it cannot
  // change between the swap request and the line that first captures it.
  assign table_locked = (table_bank == settled_active[table_id]) || settled_pending[table_id]
      || in_use_r[table_id][table_bank];

  // Memory writes take the port from these narrow checks, which stay off the
  // value checks of PWDATA and PSTRB. For a memory address every other check
  // passes, so they agree with the full check (a_ram_req_checked).
  assign line_locked = (i_paddr[15] == settled_active[TABLE_LINE])
      || settled_pending[TABLE_LINE] || in_use_r[TABLE_LINE][i_paddr[15]];
  assign geo_locked = (i_paddr[12] == settled_active[TABLE_GEOM])
      || settled_pending[TABLE_GEOM] || in_use_r[TABLE_GEOM][i_paddr[12]];

  assign write_error = in_csr
      ? (csr_read_only || (csr_static && enable_r) || (csr_walk && i_trigger_waiting)
         || csr_bad_value)
      : (in_table && table_locked);

  assign error = !mapped || (i_pwrite && write_error);

  // --------------------------------------------------------------------------
  // Transfer control
  // --------------------------------------------------------------------------
  logic                  open_cycle;
  logic                  line_req;
  logic                  geo_req;
  logic                  ram_gnt;
  logic [APB_DATA_W-1:0] ram_rdata;
  logic                  live_r;
  logic                  commit_r;
  logic                  csr_write;
  logic [APB_DATA_W-1:0] coef_rdata;
  logic [APB_DATA_W-1:0] local_rdata;
  logic                  pready_nxt;
  logic                  pslverr_nxt;
  logic                  read_wait_nxt;
  logic [APB_DATA_W-1:0] prdata_nxt;

  always_comb begin
    if (held_csr) begin
      local_rdata = csr_rdata;
    end else if (held_scale) begin
      local_rdata = scale_r[addr_r[12]];
    end else begin
      local_rdata = coef_rdata;
    end
  end

  // The response is decided one cycle ahead, so that PREADY, PSLVERR and
  // PRDATA leave the block straight from flops. Errors and writes are decided
  // in the setup cycle, reads in the access phase.
  assign open_cycle = setup || (access && !pready_r);

  // Memory writes may take the port in the setup cycle. The memories are not
  // reset, so no request is made from the first reset edge until the cycle
  // after reset ends. Each memory gets its own request, because a shared one
  // would put the geometry decode in front of the line-table grant.
  assign line_req = live_r && open_cycle && in_line
      && (i_pwrite ? !line_locked : (access && !read_wait_r));
  assign geo_req = live_r && open_cycle && geo_element_hit
      && (i_pwrite ? !geo_locked : (access && !read_wait_r));

  always_comb begin
    pready_nxt    = 1'b0;
    pslverr_nxt   = 1'b0;
    read_wait_nxt = 1'b0;
    if (open_cycle) begin
      if (error) begin
        pready_nxt  = 1'b1;
        pslverr_nxt = 1'b1;
      end else if (i_pwrite) begin
        pready_nxt = !in_ram || ram_gnt;
      end else if (read_wait_r || local_read_r) begin
        pready_nxt = 1'b1;
      end else begin
        read_wait_nxt = access && ram_gnt;
      end
    end
  end

  // Read data is selected by flops alone. The write checks depend on PWDATA
  // and would otherwise sit in front of the 32-bit read mux.
  always_comb begin
    if (read_wait_r) begin
      prdata_nxt = ram_rdata;
    end else if (local_read_r) begin
      prdata_nxt = local_rdata;
    end else begin
      prdata_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= 1'b0;
      pready_r     <= 1'b0;
      pslverr_r    <= 1'b0;
      read_wait_r  <= 1'b0;
      local_read_r <= 1'b0;
      commit_r     <= 1'b0;
      prdata_r     <= '0;
    end else begin
      live_r       <= 1'b1;
      pready_r     <= pready_nxt;
      pslverr_r    <= pslverr_nxt;
      read_wait_r  <= read_wait_nxt;
      local_read_r <= setup && !i_pwrite && !in_ram && !error;
      commit_r     <= setup && i_pwrite && !in_ram && !error;
      prdata_r     <= prdata_nxt;
    end
  end

  // Transfer capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r  <= '0;
      wdata_r <= '0;
      strb_r  <= '0;
    end else if (setup) begin
      addr_r  <= i_paddr[APB_ADDR_W-1:2];
      wdata_r <= i_pwdata;
      strb_r  <= i_pstrb;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // Register and flop-table writes are accepted in the setup cycle and land
  // in the first access cycle, from the captured transfer
  assign csr_write = commit_r && held_csr;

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
    end else if (csr_write) begin
      case (held_offset)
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
            if (held_offset[2] == 1'(c / 32)) begin
              dead_r[c] <= merged[c%32];
            end
          end
        end
        // Bytes of channels past the channel count are dropped
        default: begin
          if (held_offset >= REG_LANE_MAP) begin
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

  assign o_walk_we    = csr_write && (held_offset == REG_WALK_POS);
  assign o_walk_wdata = merged[LINE_INDEX_W-1:0];

  // --------------------------------------------------------------------------
  // Counters, a register write wins over a count
  // --------------------------------------------------------------------------
  logic [31:0] line_count_merged;
  logic [31:0] drop_count_merged;

  // Counter writes merge with the counter itself, which keeps the register
  // read mux off the carry chain
  assign line_count_merged = (line_count_r & ~held_mask) | (wdata_r & held_mask);
  assign drop_count_merged = (drop_count_r & ~held_mask) | (wdata_r & held_mask);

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
          && !(csr_write && (held_offset == REG_LINE_COUNT));
      count_drop_r <= i_desc_event.valid && (i_desc_event.cause != DROP_NONE)
          && !(csr_write && (held_offset == REG_DROP_COUNT));
      if (csr_write && (held_offset == REG_LINE_COUNT)) begin
        line_count_r <= line_count_merged;
      end else if (count_line_r) begin
        line_count_r <= line_count_r + 1'b1;
      end
      if (csr_write && (held_offset == REG_DROP_COUNT)) begin
        drop_count_r <= drop_count_merged;
      end else if (count_drop_r) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table banks
  // --------------------------------------------------------------------------
  logic      swap_write;
  bank_set_t swap_apply;
  bank_set_t swap_now;

  assign swap_write = csr_write && (held_offset == REG_SWAP);
  assign swap_apply = pending_r & (i_swap_apply | {NUM_TABLES{!enable_r}});
  assign swap_now   = (swap_write && !enable_r) ? held_swap_request : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pending_r <= '0;
      frame_r   <= '0;
    end else begin
      active_r  <= active_r ^ swap_apply ^ swap_now;
      pending_r <= (pending_r & ~swap_apply) | ((swap_write && enable_r) ? held_swap_request : '0);
      if (swap_write && enable_r) begin
        frame_r <= (frame_r & ~held_swap_request) | held_swap_frame;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        for (int k = 0; k < 2; k++) begin
          in_use_r[t][k] <= 1'b0;
          for (int g = 0; g < LINE_TAGS; g++) begin
            if (i_tag_busy[g] && (i_line_ctx[g].banks[t] == 1'(k))) begin
              in_use_r[t][k] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign o_bank_active  = active_r;
  assign o_swap_pending = pending_r;
  assign o_swap_frame   = frame_r;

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
    event_set[EV_SWAP_DONE]       = (swap_apply | swap_now) != '0;
  end

  assign event_clear = (csr_write && (held_offset == REG_EVENTS))
      ? (wdata_r[EVENT_W-1:0] & held_mask[EVENT_W-1:0]) : '0;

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
  // Geometry scale
  // --------------------------------------------------------------------------
  // No reset, because the scale is table data, which a reset of the block
  // keeps.
  always_ff @(posedge i_clk) begin
    if (commit_r && held_scale) begin
      scale_r[addr_r[12]] <= (scale_r[addr_r[12]] & ~held_mask) | (wdata_r & held_mask);
    end
  end

  assign o_geo_scale = scale_r;

  // --------------------------------------------------------------------------
  // Table storage
  // --------------------------------------------------------------------------
  mbf_regs_ram u_ram (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_apb_line_req        (line_req),
      .i_apb_geo_req         (geo_req),
      .i_apb_we              (i_pwrite),
      .i_apb_word_addr       (i_paddr[15:2]),
      .i_apb_wdata           (i_pwdata),
      .i_apb_strb            (i_pstrb),
      .o_apb_gnt             (ram_gnt),
      .o_apb_rdata           (ram_rdata),
      .i_lt_req              (i_lt_req),
      .i_lt_bank             (i_lt_bank),
      .i_lt_index            (i_lt_index),
      .i_lt_word             (i_lt_word),
      .o_lt_gnt              (o_lt_gnt),
      .o_lt_rvalid           (o_lt_rvalid),
      .o_lt_rdata            (o_lt_rdata),
      .i_geo_req             (i_geo_req),
      .i_geo_bank            (i_geo_bank),
      .i_geo_element         (i_geo_element),
      .o_geo_gnt             (o_geo_gnt),
      .o_geo_rvalid          (o_geo_rvalid),
      .o_geo_rdata           (o_geo_rdata),
      .i_seq_lt_req          (i_seq_lt_req),
      .i_seq_lt_index        (i_seq_lt_index),
      .o_seq_lt_gnt          (o_seq_lt_gnt),
      .o_seq_yield           (o_seq_yield),
      .o_seq_lt_rdata        (o_seq_lt_rdata),
      .o_seq_lt_written      (o_seq_lt_written),
      .o_seq_lt_written_index(o_seq_lt_written_index),
      .o_seq_entry0          (o_seq_entry0)
  );

  mbf_regs_coef u_coef (
      .i_clk        (i_clk),
      .i_map_addr   (i_paddr[10:2]),
      .i_we         (commit_r && (held_apod || held_filter)),
      .i_apod       (held_apod),
      .i_word_addr  (addr_r[11:2]),
      .i_wdata      (wdata_r),
      .i_strb       (strb_r),
      .o_mapped     (coef_mapped),
      .o_rdata      (coef_rdata),
      .o_apod_table (o_apod_table),
      .o_filter_bank(o_filter_bank)
  );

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

  // Protection attributes are accepted and not checked
  logic unused_bits;
  assign unused_bits = ^{i_pprot, i_paddr[1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_pready_only_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access;
  endproperty
  a_pready_only_in_access :
  assert property (p_pready_only_in_access)
  else $error("mbf_regs: PREADY outside an access phase");

  property p_read_wait_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) read_wait_r |-> (access && !i_pwrite && in_ram);
  endproperty
  a_read_wait_in_access :
  assert property (p_read_wait_in_access)
  else $error("mbf_regs: memory read data with no read waiting");

  property p_commit_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) commit_r |-> (access && i_pwrite && o_pready && !o_pslverr
        && (i_paddr[APB_ADDR_W-1:2] == addr_r) && (i_pwdata == wdata_r) && (i_pstrb == strb_r));
  endproperty
  a_commit_in_access :
  assert property (p_commit_in_access)
  else $error("mbf_regs: register write landed outside its access phase");

  property p_ram_req_checked;
    @(posedge i_clk) disable iff (!i_rst_n)
    !(line_req && geo_req) && ((line_req || geo_req)
        == (live_r && open_cycle && in_ram && !error && (i_pwrite || (access && !read_wait_r))));
  endproperty
  a_ram_req_checked :
  assert property (p_ram_req_checked)
  else $error("mbf_regs: memory request disagrees with the transfer checks");

  property p_swap_apply_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & ~pending_r) == '0;
  endproperty
  a_swap_apply_pending :
  assert property (p_swap_apply_pending)
  else $error("mbf_regs: swap applied with none pending");

  property p_no_write_active;
    @(posedge i_clk) disable iff (!i_rst_n)
    (access && i_pwrite && in_table && mapped && o_pready && !o_pslverr)
        |-> (table_bank != active_r[table_id]);
  endproperty
  a_no_write_active :
  assert property (p_no_write_active)
  else $error("mbf_regs: write reached the active bank");

  property p_walk_write_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    (csr_write && ((held_offset == REG_WALK_POS) || (held_offset == REG_FRAME_LEN)))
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

  // Wait states of an access phase stay within the bounds of the interface
  // specification. The memory bounds rest on the hardware readers: 16
  // line-table words and 64 geometry records per line setup, and at most four
  // cycles of sequencer reads before the sequencer pauses for the access.
  localparam int WAIT_W = 7;
  localparam int LINE_READ_WAITS = 22;
  localparam int LINE_WRITE_WAITS = 20;
  localparam int GEO_READ_WAITS = 66;
  localparam int GEO_WRITE_WAITS = 64;

  logic [WAIT_W-1:0] wait_count_r;
  logic [WAIT_W-1:0] wait_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else if (!access || o_pready) begin
      wait_count_r <= '0;
    end else if (wait_count_r != '1) begin
      wait_count_r <= wait_count_r + 1'b1;
    end
  end

  always_comb begin
    if (in_line) begin
      wait_limit = WAIT_W'(i_pwrite ? LINE_WRITE_WAITS : LINE_READ_WAITS);
    end else if (geo_element_hit) begin
      wait_limit = WAIT_W'(i_pwrite ? GEO_WRITE_WAITS : GEO_READ_WAITS);
    end else begin
      wait_limit = WAIT_W'(!i_pwrite);
    end
  end

  property p_wait_bound;
    @(posedge i_clk) disable iff (!i_rst_n) access |-> (wait_count_r <= wait_limit);
  endproperty
  a_wait_bound :
  assert property (p_wait_bound)
  else
    $error(
        "mbf_regs: %0d wait states at %h, at most %0d allowed", wait_count_r, i_paddr, wait_limit
    );

  // Cover points
  c_regs_line_read_worst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      access && o_pready && in_line && !i_pwrite
      && (wait_count_r == WAIT_W'(LINE_READ_WAITS)));
  c_regs_geo_read_worst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      access && o_pready && geo_element_hit && !i_pwrite
      && (wait_count_r == WAIT_W'(GEO_READ_WAITS)));
  c_regs_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_pready && o_pslverr);
  c_regs_swap_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & pending_r & ~frame_r) != '0);
  c_regs_swap_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_swap_apply & pending_r & frame_r) != '0);
  c_regs_irq_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !o_irq ##1 o_irq);
`endif

endmodule
