// ============================================================================
// mbf_regs_ram.sv : line and geometry table memories
// ============================================================================

module mbf_regs_ram
  import mbf_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Register-bus access, data one cycle after the grant
    input  logic                               i_apb_line_req,
    input  logic                               i_apb_geo_req,
    input  logic                               i_apb_we,
    input  logic        [          13:0]       i_apb_word_addr,
    input  logic        [APB_DATA_W-1:0]       i_apb_wdata,
    input  logic        [           3:0]       i_apb_strb,
    output logic                               o_apb_gnt,
    output logic        [APB_DATA_W-1:0]       o_apb_rdata,
    // Delay engine line-table port, data two cycles after the grant
    input  logic                               i_lt_req,
    input  logic                               i_lt_bank,
    input  line_index_t                        i_lt_index,
    input  logic        [           3:0]       i_lt_word,
    output logic                               o_lt_gnt,
    output logic                               o_lt_rvalid,
    output logic        [          63:0]       o_lt_rdata,
    // Delay engine geometry port
    input  logic                               i_geo_req,
    input  logic                               i_geo_bank,
    input  logic        [ ELEMENT_W-1:0]       i_geo_element,
    output logic                               o_geo_gnt,
    output logic                               o_geo_rvalid,
    output element_t                           o_geo_rdata,
    // Sequencer word 0 port, both banks, data two cycles after the grant
    input  logic                               i_seq_lt_req,
    input  line_index_t                        i_seq_lt_index,
    output logic                               o_seq_lt_gnt,
    output logic                               o_seq_yield,
    output logic        [           1:0][63:0] o_seq_lt_rdata,
    output logic                               o_seq_lt_written,
    output line_index_t                        o_seq_lt_written_index,
    output logic        [           1:0][63:0] o_seq_entry0
);

  localparam int LT_DEPTH = LINE_ENTRIES * LINE_WORDS64;
  localparam int LT_ADDR_W = $clog2(LT_DEPTH);
  localparam int POS_DEPTH = 512;
  localparam int NORMAL_DEPTH = 1024;
  localparam int DEAD_BIT = 63;
  localparam int Z_LSB = 32;
  localparam logic [2:0] SEQ_YIELD_WAIT = 3'd4;

  localparam logic [1:0] GEO_X = 2'd0;
  localparam logic [1:0] GEO_Z = 2'd1;
  localparam logic [1:0] GEO_NORMAL = 2'd2;
  localparam logic [1:0] GEO_DEAD = 2'd3;

  // --------------------------------------------------------------------------
  // Address fields
  // --------------------------------------------------------------------------
  logic                        apb_line_bank;
  logic                        apb_geo_bank;
  line_index_t                 apb_index;
  logic        [          3:0] apb_word;
  logic                        apb_half;
  logic        [          7:0] apb_slot;
  logic        [ELEMENT_W-1:0] apb_element;
  logic        [          1:0] apb_field;
  logic        [         31:0] strobe_mask;

  assign apb_line_bank = i_apb_word_addr[13];
  assign apb_geo_bank  = i_apb_word_addr[10];
  assign apb_index     = i_apb_word_addr[12:5];
  assign apb_word      = i_apb_word_addr[4:1];
  assign apb_half      = i_apb_word_addr[0];
  assign apb_slot      = i_apb_word_addr[9:2];
  assign apb_element   = apb_slot - 8'd1;
  assign apb_field     = i_apb_word_addr[1:0];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[b*8+:8] = {8{i_apb_strb[b]}};
    end
  end

  // --------------------------------------------------------------------------
  // Line table: delay engine first, sequencer next, register bus last
  // --------------------------------------------------------------------------
  logic [ 1:0]                lt_en;
  logic [ 1:0]                lt_we;
  logic [ 1:0][LT_ADDR_W-1:0] lt_addr;
  logic [ 1:0][         63:0] lt_rdata;
  logic                       lt_apb_gnt;
  logic [63:0]                lt_wdata;
  logic [63:0]                lt_wmask;
  logic                       lt_bank_r;
  logic                       lt_read_r;
  logic                       word0_write;

  // A write to word 0 of an entry that the sequencer holds makes it read
  // again. Such writes wait while the delay engine reads the line table, so
  // that the new read is not refused.
  assign word0_write = i_apb_we && (apb_word == '0);

  // Setup reads are never refused, so setup time does not depend on the
  // trigger rate. The register bus stays off the table while the sequencer
  // asks, granted or not, which keeps the sequencer's held words valid.
  assign o_lt_gnt = i_lt_req;
  assign o_seq_lt_gnt = i_seq_lt_req && !i_lt_req;
  assign lt_apb_gnt = i_apb_line_req && !i_seq_lt_req
      && !(o_lt_gnt && (i_lt_bank == apb_line_bank)) && !(word0_write && i_lt_req);
  // A register access to the line table that has waited four cycles makes
  // the sequencer pause its reads, so that a trigger storm cannot hold the
  // register bus past its wait-state bound.
  logic [2:0] apb_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_wait_r <= '0;
    end else if (i_apb_line_req && !lt_apb_gnt) begin
      apb_wait_r <= (apb_wait_r == SEQ_YIELD_WAIT) ? apb_wait_r : apb_wait_r + 1'b1;
    end else begin
      apb_wait_r <= '0;
    end
  end

  assign o_seq_yield = (apb_wait_r == SEQ_YIELD_WAIT);

  assign lt_wdata = {i_apb_wdata, i_apb_wdata};
  assign lt_wmask = apb_half ? {strobe_mask, 32'h0} : {32'h0, strobe_mask};

  for (genvar b = 0; b < 2; b++) begin : g_line_bank
    logic delay_hit;
    logic apb_hit;

    assign delay_hit = o_lt_gnt && (i_lt_bank == 1'(b));
    assign apb_hit   = lt_apb_gnt && (apb_line_bank == 1'(b));
    assign lt_en[b]  = o_seq_lt_gnt || delay_hit || apb_hit;
    assign lt_we[b]  = apb_hit && i_apb_we;

    always_comb begin
      if (delay_hit) begin
        lt_addr[b] = {i_lt_index, i_lt_word};
      end else if (o_seq_lt_gnt) begin
        lt_addr[b] = {i_seq_lt_index, 4'h0};
      end else begin
        lt_addr[b] = {apb_index, apb_word};
      end
    end

    mbf_ram_sp #(
        .DEPTH(LT_DEPTH),
        .WIDTH(64)
    ) u_line (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (lt_en[b]),
        .i_we   (lt_we[b]),
        .i_addr (lt_addr[b]),
        .i_wdata(lt_wdata),
        .i_wmask(lt_wmask),
        .o_rdata(lt_rdata[b])
    );

    // Word 0 of entry 0 is mirrored so that the restart check needs no read.
    // The mirror has no reset, because it must hold what the memory holds
    // across a reset of the block.
    always_ff @(posedge i_clk) begin
      if (lt_we[b] && (apb_index == '0) && (apb_word == '0)) begin
        o_seq_entry0[b] <= (o_seq_entry0[b] & ~lt_wmask) | (lt_wdata & lt_wmask);
      end
    end
  end

  // The delay engine gets its words from a register, because the macro
  // output arrives too late in the cycle to cross into its datapath.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lt_read_r   <= 1'b0;
      o_lt_rvalid <= 1'b0;
    end else begin
      lt_read_r   <= o_lt_gnt;
      o_lt_rvalid <= lt_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_lt_gnt) begin
      lt_bank_r <= i_lt_bank;
    end
    if (lt_read_r) begin
      o_lt_rdata <= lt_rdata[lt_bank_r];
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer word 0, registered
  // --------------------------------------------------------------------------
  // A write granted in the cycle in which the sequencer's read data leaves the
  // macro lands after the read, so it is merged into the registered word.
  // Every word 0 write is reported one cycle later with its index, and the
  // sequencer drops any older copy of that entry it holds.
  logic              seq_read_r;
  line_index_t       seq_index_r;
  logic        [1:0] seq_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_read_r             <= 1'b0;
      o_seq_lt_written       <= 1'b0;
      o_seq_lt_written_index <= '0;
    end else begin
      seq_read_r             <= o_seq_lt_gnt;
      o_seq_lt_written       <= lt_apb_gnt && word0_write;
      o_seq_lt_written_index <= apb_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_seq_lt_gnt) begin
      seq_index_r <= i_seq_lt_index;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_seq_word
    assign seq_hit[b] = lt_we[b] && (apb_index == seq_index_r) && (apb_word == '0);

    always_ff @(posedge i_clk) begin
      if (seq_read_r) begin
        o_seq_lt_rdata[b] <= seq_hit[b] ? ((lt_rdata[b] & ~lt_wmask) | (lt_wdata & lt_wmask))
            : lt_rdata[b];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Geometry: both banks share one position and one normal memory
  // --------------------------------------------------------------------------
  logic                            geo_apb_gnt;
  logic                            geo_en;
  logic                            pos_we;
  logic                            normal_we;
  logic [   $clog2(POS_DEPTH)-1:0] pos_addr;
  logic [$clog2(NORMAL_DEPTH)-1:0] normal_addr;
  logic [                    63:0] pos_wdata;
  logic [                    63:0] pos_wmask;
  logic [                    63:0] pos_rdata;
  logic [                    31:0] normal_rdata;
  logic                            geo_bank;
  logic [           ELEMENT_W-1:0] geo_element;

  assign o_geo_gnt   = i_geo_req;
  assign geo_apb_gnt = i_apb_geo_req && !i_geo_req;
  assign geo_en      = o_geo_gnt || geo_apb_gnt;
  assign geo_bank    = i_geo_req ? i_geo_bank : apb_geo_bank;
  assign geo_element = i_geo_req ? i_geo_element : apb_element;
  assign pos_addr    = {geo_bank, geo_element};
  assign normal_addr = {1'b0, geo_bank, geo_element};
  assign pos_we      = geo_apb_gnt && i_apb_we && (apb_field != GEO_NORMAL);
  assign normal_we   = geo_apb_gnt && i_apb_we && (apb_field == GEO_NORMAL);

  always_comb begin
    pos_wdata = '0;
    pos_wmask = '0;
    case (apb_field)
      GEO_X: begin
        pos_wdata[COORD_W-1:0] = i_apb_wdata[COORD_W-1:0];
        pos_wmask[COORD_W-1:0] = strobe_mask[COORD_W-1:0];
      end
      GEO_Z: begin
        pos_wdata[Z_LSB+:COORD_W] = i_apb_wdata[COORD_W-1:0];
        pos_wmask[Z_LSB+:COORD_W] = strobe_mask[COORD_W-1:0];
      end
      GEO_DEAD: begin
        pos_wdata[DEAD_BIT] = i_apb_wdata[0];
        pos_wmask[DEAD_BIT] = i_apb_strb[0];
      end
      default: begin
        pos_wdata = '0;
        pos_wmask = '0;
      end
    endcase
  end

  mbf_ram_sp #(
      .DEPTH(POS_DEPTH),
      .WIDTH(64)
  ) u_position (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (geo_en && !normal_we),
      .i_we   (pos_we),
      .i_addr (pos_addr),
      .i_wdata(pos_wdata),
      .i_wmask(pos_wmask),
      .o_rdata(pos_rdata)
  );

  mbf_ram_sp #(
      .DEPTH(NORMAL_DEPTH),
      .WIDTH(32)
  ) u_normal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (geo_en && !pos_we),
      .i_we   (normal_we),
      .i_addr (normal_addr),
      .i_wdata(i_apb_wdata),
      .i_wmask(strobe_mask),
      .o_rdata(normal_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_geo_rvalid <= 1'b0;
    end else begin
      o_geo_rvalid <= o_geo_gnt;
    end
  end

  assign o_geo_rdata.position.x = pos_rdata[COORD_W-1:0];
  assign o_geo_rdata.position.z = pos_rdata[Z_LSB+:COORD_W];
  assign o_geo_rdata.normal_sin = normal_rdata[NORMAL_W-1:0];
  assign o_geo_rdata.normal_cos = normal_rdata[2*NORMAL_W-1:NORMAL_W];
  assign o_geo_rdata.dead       = pos_rdata[DEAD_BIT];

  // --------------------------------------------------------------------------
  // Register-bus read data
  // --------------------------------------------------------------------------
  logic       apb_geo_r;
  logic       apb_half_r;
  logic       apb_bank_r;
  logic [1:0] apb_field_r;

  assign o_apb_gnt = lt_apb_gnt || geo_apb_gnt;

  always_ff @(posedge i_clk) begin
    if (o_apb_gnt) begin
      apb_geo_r   <= geo_apb_gnt;
      apb_half_r  <= apb_half;
      apb_bank_r  <= apb_line_bank;
      apb_field_r <= apb_field;
    end
  end

  always_comb begin
    if (!apb_geo_r) begin
      o_apb_rdata = apb_half_r ? lt_rdata[apb_bank_r][63:32] : lt_rdata[apb_bank_r][31:0];
    end else begin
      case (apb_field_r)
        GEO_X:      o_apb_rdata = 32'(signed'(pos_rdata[COORD_W-1:0]));
        GEO_Z:      o_apb_rdata = 32'(signed'(pos_rdata[Z_LSB+:COORD_W]));
        GEO_NORMAL: o_apb_rdata = normal_rdata;
        default:    o_apb_rdata = {31'h0, pos_rdata[DEAD_BIT]};
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_apb_req_excl;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_apb_line_req && i_apb_geo_req);
  endproperty
  a_apb_req_excl :
  assert property (p_apb_req_excl)
  else $error("mbf_regs_ram: register bus asked for both memories");

  property p_apb_lt_excl;
    @(posedge i_clk) disable iff (!i_rst_n) !(lt_apb_gnt && geo_apb_gnt);
  endproperty
  a_apb_lt_excl :
  assert property (p_apb_lt_excl)
  else $error("mbf_regs_ram: register bus granted twice");

  property p_geo_element_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_geo_req |-> (i_geo_element < ELEMENT_W'(NUM_ELEMENTS));
  endproperty
  a_geo_element_range :
  assert property (p_geo_element_range)
  else $error("mbf_regs_ram: geometry element %0d out of range", i_geo_element);

  property p_lt_rvalid_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_lt_rvalid |-> $past(
        o_lt_gnt, 2
    );
  endproperty
  a_lt_rvalid_latency :
  assert property (p_lt_rvalid_latency)
  else $error("mbf_regs_ram: line-table data without a grant two cycles before");

  property p_seq_read_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_seq_lt_req |-> !(lt_we[0] || lt_we[1]);
  endproperty
  a_seq_read_first :
  assert property (p_seq_read_first)
  else $error("mbf_regs_ram: line-table write in a sequencer request cycle");

  // Hardware readers are never held up by the register bus
  property p_line_precedence;
    @(posedge i_clk) disable iff (!i_rst_n) i_lt_req |-> o_lt_gnt;
  endproperty
  a_line_precedence :
  assert property (p_line_precedence)
  else $error("mbf_regs_ram: delay engine line-table read refused");

  property p_geo_precedence;
    @(posedge i_clk) disable iff (!i_rst_n) i_geo_req |-> o_geo_gnt;
  endproperty
  a_geo_precedence :
  assert property (p_geo_precedence)
  else $error("mbf_regs_ram: delay engine geometry read refused");

  property p_walk_write_held;
    @(posedge i_clk) disable iff (!i_rst_n) (lt_apb_gnt && word0_write) |-> !i_lt_req;
  endproperty
  a_walk_write_held :
  assert property (p_walk_write_held)
  else $error("mbf_regs_ram: word 0 write landed during a delay engine read");

  property p_write_single;
    @(posedge i_clk) disable iff (!i_rst_n) !(lt_we[0] && lt_we[1]);
  endproperty
  a_write_single :
  assert property (p_write_single)
  else $error("mbf_regs_ram: both line banks written in one cycle");
`endif

endmodule
