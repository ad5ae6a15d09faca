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
  logic [          31:0] held_mask;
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
    for (int b = 0; b < 4; b++) begin
      held_mask[b*8+:8] = {8{strb_r[b]}};
    end
  end

  assign mapped = (in_csr && csr_mapped) || in_line || geo_scale_hit || geo_element_hit
      || in_apod || (in_filter && coef_mapped);

  // --------------------------------------------------------------------------
  // Write checks
  // --------------------------------------------------------------------------
  logic csr_write_error;
  logic table_locked;
  logic line_locked;
  logic geo_locked;
  logic write_error;
  logic error;

  assign write_error = in_csr ? csr_write_error : (in_table && table_locked);

  assign error = !mapped || (i_pwrite && write_error);

  // --------------------------------------------------------------------------
  // Transfer control
  // --------------------------------------------------------------------------
  logic                    open_cycle;
  logic                    line_req;
  logic                    geo_req;
  logic                    ram_gnt;
  logic   [APB_DATA_W-1:0] ram_rdata;
  logic                    live_r;
  logic                    pready_r;
  logic                    pslverr_r;
  logic                    read_wait_r;
  logic                    local_read_r;
  logic                    commit_r;
  logic   [APB_DATA_W-1:0] prdata_r;
  logic                    csr_write;
  logic   [APB_DATA_W-1:0] coef_rdata;
  logic   [APB_DATA_W-1:0] csr_rdata;
  logic   [APB_DATA_W-1:0] local_rdata;
  scale_t [           1:0] scale_r;
  logic                    pready_nxt;
  logic                    pslverr_nxt;
  logic                    read_wait_nxt;
  logic   [APB_DATA_W-1:0] prdata_nxt;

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
  // Control, status and events
  // --------------------------------------------------------------------------
  logic                            swap_write;
  logic                            swap_done;
  bank_set_t                       settled_pending;
  logic      [NUM_TABLES-1:0][1:0] in_use;

  mbf_regs_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_offset     (csr_offset),
      .i_pwdata         (i_pwdata[15:0]),
      .i_pstrb          (i_pstrb[1:0]),
      .o_mapped         (csr_mapped),
      .o_write_error    (csr_write_error),
      .i_csr_write      (csr_write),
      .i_held_offset    (held_offset),
      .i_wdata          (wdata_r),
      .i_held_mask      (held_mask),
      .o_rdata          (csr_rdata),
      .i_bank_active    (o_bank_active),
      .i_swap_pending   (o_swap_pending),
      .i_swap_frame     (o_swap_frame),
      .i_in_use         (in_use),
      .i_settled_pending(settled_pending),
      .i_swap_done      (swap_done),
      .o_swap_write     (swap_write),
      .o_cfg            (o_cfg),
      .o_irq            (o_irq),
      .o_walk_we        (o_walk_we),
      .o_walk_wdata     (o_walk_wdata),
      .i_options        (i_options),
      .i_tag_busy       (i_tag_busy),
      .i_sample_count   (i_sample_count),
      .i_desc_event     (i_desc_event),
      .i_walk_pos       (i_walk_pos),
      .i_early_trigger  (i_early_trigger),
      .i_trigger_lost   (i_trigger_lost),
      .i_restart_skipped(i_restart_skipped),
      .i_queue_count    (i_queue_count),
      .i_trigger_waiting(i_trigger_waiting)
  );

  // --------------------------------------------------------------------------
  // Table banks
  // --------------------------------------------------------------------------
  mbf_regs_bank u_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (o_cfg.enable),
      .i_swap_write     (swap_write),
      .i_swap_wdata     (wdata_r[7:0]),
      .i_swap_strb      (strb_r[0]),
      .i_table_id       (table_id),
      .i_table_bank     (table_bank),
      .i_line_bank      (i_paddr[15]),
      .i_geo_bank       (i_paddr[12]),
      .o_table_locked   (table_locked),
      .o_line_locked    (line_locked),
      .o_geo_locked     (geo_locked),
      .o_settled_pending(settled_pending),
      .i_tag_busy       (i_tag_busy),
      .i_line_ctx       (i_line_ctx),
      .i_swap_apply     (i_swap_apply),
      .o_bank_active    (o_bank_active),
      .o_swap_pending   (o_swap_pending),
      .o_swap_frame     (o_swap_frame),
      .o_in_use         (in_use),
      .o_swap_done      (swap_done)
  );

  // Protection attributes are accepted and not checked
  logic unused_bits;
  assign unused_bits = ^{i_pprot, i_paddr[1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The disable condition reads the reset register after the edge, which
  // after a reset of one edge leaves the cycle that starts at edge A checked.
  // The register file still holds the transfer in that cycle while the master
  // has already ended it. The transfer checks therefore also need the sampled
  // reset register high.
  property p_pready_only_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_pready |-> access;
  endproperty
  a_pready_only_in_access :
  assert property (p_pready_only_in_access)
  else $error("mbf_regs: PREADY outside an access phase");

  property p_read_wait_in_access;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && read_wait_r |-> (access && !i_pwrite && in_ram);
  endproperty
  a_read_wait_in_access :
  assert property (p_read_wait_in_access)
  else $error("mbf_regs: memory read data with no read waiting");

  property p_commit_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && commit_r |-> (access && i_pwrite && o_pready && !o_pslverr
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

  property p_no_write_active;
    @(posedge i_clk) disable iff (!i_rst_n)
    (access && i_pwrite && in_table && mapped && o_pready && !o_pslverr)
        |-> (table_bank != o_bank_active[table_id]);
  endproperty
  a_no_write_active :
  assert property (p_no_write_active)
  else $error("mbf_regs: write reached the active bank");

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
`endif

endmodule
