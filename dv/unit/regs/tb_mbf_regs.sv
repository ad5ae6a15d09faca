// ============================================================================
// tb_mbf_regs.sv : register file and table unit test
// ============================================================================

`timescale 1ns / 1ps

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_mbf_regs;
  import mbf_pkg::*;

  localparam int CYCLE_LIMIT = 400000;
  localparam int RANDOM_OPS = 2500;

  // --------------------------------------------------------------------------
  // Register map as the interface document gives it
  // --------------------------------------------------------------------------
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_RW_IDLE,
    ACC_W1C,
    ACC_SPECIAL
  } access_e;

  typedef struct {
    string           name;
    logic [17:0]     addr;
    logic [31:0]     reset;
    logic [31:0]     bits;
    access_e access;
  } reg_desc_t;

  reg_desc_t reg_table[$];

  function automatic void add_reg(string name, logic [17:0] addr, logic [31:0] reset,
                                  logic [31:0] bits, access_e access);
    reg_desc_t r;
    r.name   = name;
    r.addr   = addr;
    r.reset  = reset;
    r.bits   = bits;
    r.access = access;
    reg_table.push_back(r);
  endfunction

  // Channels past the channel count of the build read as zero
  function automatic logic [31:0] lane_reset(int word);
    logic [31:0] value = '0;
    for (int j = 0; j < 4; j++) begin
      if (4 * word + j < NUM_CHANNELS) value[j*8+:8] = 8'(4 * word + j);
    end
    return value;
  endfunction

  function automatic logic [31:0] lane_bits(int word);
    logic [31:0] value = '0;
    for (int j = 0; j < 4; j++) begin
      if (4 * word + j < NUM_CHANNELS) value[j*8+:8] = 8'((1 << CHANNEL_W) - 1);
    end
    return value;
  endfunction

  function automatic logic [31:0] dead_bits(int word);
    logic [31:0] value = '0;
    for (int b = 0; b < 32; b++) begin
      if (32 * word + b < NUM_CHANNELS) value[b] = 1'b1;
    end
    return value;
  endfunction

  initial begin
    add_reg("ID", 18'h00000, 32'h4D42_4601, 32'hFFFF_FFFF, ACC_RO);
    add_reg("FEATURES", 18'h00004, {24'h0704_C0, 8'(NUM_CHANNELS)}, 32'h070F_FFFF, ACC_RO);
    add_reg("CTRL", 18'h00008, 32'h0, 32'h1, ACC_RW);
    add_reg("STATUS", 18'h0000C, 32'h0, 32'h0000_01F7, ACC_RO);
    add_reg("EVENTS", 18'h00010, 32'h0, 32'h0007_FFFF, ACC_W1C);
    add_reg("IRQ_ENABLE", 18'h00014, 32'h0, 32'h0007_FFFF, ACC_RW);
    add_reg("IRQ_PENDING", 18'h00018, 32'h0, 32'h0007_FFFF, ACC_RO);
    add_reg("SWAP", 18'h00020, 32'h0, 32'h0000_00FF, ACC_SPECIAL);
    add_reg("BANKS", 18'h00024, 32'h0, 32'h0000_FF0F, ACC_RO);
    add_reg("FRAME_LEN", 18'h00028, 32'h1, 32'h0000_01FF, ACC_SPECIAL);
    add_reg("WALK_POS", 18'h0002C, 32'h0, 32'h0000_00FF, ACC_SPECIAL);
    add_reg("COND", 18'h00030, 32'h100, 32'h0000_010F, ACC_RW);
    add_reg("RING_BASE", 18'h00040, 32'h0, 32'hFFFF_FF00, ACC_RW_IDLE);
    add_reg("SLOT_STRIDE", 18'h00044, 32'h0, 32'hFFFF_FF00, ACC_RW_IDLE);
    add_reg("SLOT_COUNT", 18'h00048, 32'h1, 32'h0000_FFFF, ACC_SPECIAL);
    add_reg("DESC_BASE", 18'h0004C, 32'h0, 32'hFFFF_FFF0, ACC_RW_IDLE);
    add_reg("LINE_COUNT", 18'h00050, 32'h0, 32'hFFFF_FFFF, ACC_RW);
    add_reg("DROP_COUNT", 18'h00054, 32'h0, 32'hFFFF_FFFF, ACC_RW);
    add_reg("SAMPLE_COUNT", 18'h00058, 32'h0, 32'hFFFF_FFFF, ACC_SPECIAL);
    add_reg("DEAD_LO", 18'h00060, 32'h0, dead_bits(0), ACC_RW_IDLE);
    add_reg("DEAD_HI", 18'h00064, 32'h0, dead_bits(1), ACC_RW_IDLE);
    for (int w = 0; w < 16; w++) begin
      add_reg($sformatf("LANE_MAP%0d", w), 18'h00100 + 18'(4 * w), lane_reset(w), lane_bits(w),
              ACC_RW_IDLE);
    end
  end

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                            clk = 1'b0;
  logic                                            rst_n;
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic         [APB_ADDR_W-1:0]                   paddr;
  logic         [          31:0]                   pwdata;
  logic         [           3:0]                   pstrb;
  logic         [          31:0]                   prdata;
  logic                                            pready;
  logic                                            pslverr;
  logic                                            irq;
  regs_cfg_t                                       cfg;
  logic                                            lt_req;
  logic                                            lt_bank;
  line_index_t                                     lt_index;
  logic         [           3:0]                   lt_word;
  logic                                            lt_gnt;
  logic                                            lt_rvalid;
  logic         [          63:0]                   lt_rdata;
  logic                                            geo_req;
  logic                                            geo_bank;
  logic         [ ELEMENT_W-1:0]                   geo_element;
  logic                                            geo_gnt;
  logic                                            geo_rvalid;
  element_t                                        geo_rdata;
  scale_t       [           1:0]                   geo_scale;
  apod_weight_t [           1:0][APOD_ENTRIES-1:0] apod_table;
  filter_bank_t [           1:0]                   filter_bank;
  desc_event_t                                     desc_event;
  logic         [ LINE_TAGS-1:0]                   tag_busy;
  line_ctx_t    [ LINE_TAGS-1:0]                   line_ctx;
  timestamp_t                                      sample_count;
  logic                                            seq_lt_req;
  logic                                            seq_lt_gnt;
  logic                                            seq_yield;
  logic                                            seq_req_port;
  line_index_t                                     seq_lt_index;
  logic         [           1:0][            63:0] seq_lt_rdata;
  logic                                            seq_lt_written;
  line_index_t                                     seq_lt_written_index;
  logic         [           1:0][            63:0] seq_entry0;
  bank_set_t                                       bank_active;
  bank_set_t                                       swap_pending;
  bank_set_t                                       swap_frame;
  bank_set_t                                       swap_apply;
  logic                                            walk_we;
  line_index_t                                     walk_wdata;
  line_index_t                                     walk_pos;
  logic                                            early_trigger;
  logic                                            trigger_lost;
  logic         [           2:0]                   queue_count;
  logic         [           2:0]                   options;
  logic                                            trigger_waiting;

  always #5 clk = ~clk;

  mbf_regs dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'b000),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .i_lt_req        (lt_req),
      .i_lt_bank       (lt_bank),
      .i_lt_index      (lt_index),
      .i_lt_word       (lt_word),
      .o_lt_gnt        (lt_gnt),
      .o_lt_rvalid     (lt_rvalid),
      .o_lt_rdata      (lt_rdata),
      .i_geo_req       (geo_req),
      .i_geo_bank      (geo_bank),
      .i_geo_element   (geo_element),
      .o_geo_gnt       (geo_gnt),
      .o_geo_rvalid    (geo_rvalid),
      .o_geo_rdata     (geo_rdata),
      .o_geo_scale     (geo_scale),
      .o_apod_table    (apod_table),
      .o_filter_bank   (filter_bank),
      .i_desc_event    (desc_event),
      .i_tag_busy      (tag_busy),
      .i_line_ctx      (line_ctx),
      .i_sample_count  (sample_count),
      .i_seq_lt_req    (seq_req_port),
      .i_seq_lt_index  (seq_lt_index),
      .o_seq_lt_gnt    (seq_lt_gnt),
      .o_seq_yield     (seq_yield),
      .o_seq_lt_rdata  (seq_lt_rdata),
      .o_seq_lt_written      (seq_lt_written),
      .o_seq_lt_written_index(seq_lt_written_index),
      .o_seq_entry0          (seq_entry0),
      .o_bank_active   (bank_active),
      .o_swap_pending  (swap_pending),
      .o_swap_frame    (swap_frame),
      .i_swap_apply    (swap_apply),
      .o_walk_we       (walk_we),
      .o_walk_wdata    (walk_wdata),
      .i_walk_pos      (walk_pos),
      .i_early_trigger (early_trigger),
      .i_trigger_lost  (trigger_lost),
      .i_restart_skipped(1'b0),
      .i_queue_count   (queue_count),
      .i_options       (options),
      .i_trigger_waiting(trigger_waiting)
  );

  // --------------------------------------------------------------------------
  // Watchdog and failure count
  // --------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL tb_mbf_regs watchdog");
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %0t %s", $time, message);
  endfunction

  // --------------------------------------------------------------------------
  // Table model
  // --------------------------------------------------------------------------
  logic      [63:0] lt_model      [2]            [LINE_ENTRIES] [LINE_WORDS64];
  logic      [63:0] lt_known      [2]            [LINE_ENTRIES] [LINE_WORDS64];
  logic      [63:0] entry0_model  [2];
  logic      [63:0] entry0_known  [2];
  logic      [23:0] geo_x         [2]            [NUM_ELEMENTS];
  logic      [23:0] geo_z         [2]            [NUM_ELEMENTS];
  logic      [31:0] geo_normal    [2]            [NUM_ELEMENTS];
  logic             geo_dead      [2]            [NUM_ELEMENTS];
  logic      [ 3:0] geo_known     [2]            [NUM_ELEMENTS];
  logic      [31:0] scale_model   [2];
  logic      [31:0] scale_known   [2];
  logic      [31:0] flop_model    [logic [17:0]];
  logic      [31:0] flop_known    [logic [17:0]];
  bank_set_t        model_active;
  bank_set_t        model_pending;
  bank_set_t        model_frame;
  logic             model_enable;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[b*8+:8] = {8{strb[b]}};
    return m;
  endfunction

  function automatic logic [31:0] sext(logic [31:0] value, int width);
    logic [31:0] r;
    r = value & ((32'h1 << width) - 1);
    if (r[width-1]) r = r | ~((32'h1 << width) - 1);
    return r;
  endfunction

  // Table of the flop-table field widths, signed widths negative
  function automatic int field_width(logic [17:0] addr);
    logic [10:0] off;
    if (addr[17:10] == 8'h88) return 12;
    off = addr[10:0];
    if (off < 11'h080) return -18;
    if (off < 11'h180) return 16;
    if (off == 11'h180) return 5;
    if ((off >= 11'h200) && (off < 11'h400)) begin
      case (off[3:2])
        2'd0: return 16;
        2'd1: return 24;
        2'd2: return -24;
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  // Region, table and bank of a table address; table -1 for registers
  function automatic void classify(input logic [17:0] addr, output int table_id, output int bank,
                                   output bit mapped, output bit is_ram);
    table_id = -1;
    bank     = 0;
    mapped   = 1'b0;
    is_ram   = 1'b0;
    if (addr[17:12] == 0) begin
      mapped = 1'b0;
      foreach (reg_table[i]) if (reg_table[i].addr == {addr[17:2], 2'b00}) mapped = 1'b1;
    end else if (addr[17:16] == 2'b01) begin
      table_id = 0;
      bank     = addr[15];
      mapped   = 1'b1;
      is_ram   = 1'b1;
    end else if (addr[17:13] == 5'b10000) begin
      int slot;
      table_id = 1;
      bank     = addr[12];
      slot     = addr[11:4];
      if (slot == 0) mapped = (addr[3:2] == 0);
      else if (slot <= NUM_ELEMENTS) begin
        mapped = 1'b1;
        is_ram = 1'b1;
      end
    end else if (addr[17:10] == 8'h88) begin
      table_id = 2;
      bank     = addr[9];
      mapped   = 1'b1;
    end else if (addr[17:12] == 6'h24) begin
      table_id = 3;
      bank     = addr[11];
      mapped   = (field_width(addr) != 0);
    end
  endfunction

  // In-use state driven into the DUT
  logic [NUM_TABLES-1:0][1:0] model_in_use;

  function automatic bit table_write_allowed(int table_id, int bank);
    return (bank != model_active[table_id]) && !model_pending[table_id]
        && !model_in_use[table_id][bank];
  endfunction

  // Expected read value of a table address
  function automatic logic [31:0] table_read(logic [17:0] addr, output logic [31:0] known);
    int table_id, bank;
    bit mapped, is_ram;
    classify(addr, table_id, bank, mapped, is_ram);
    known = 32'hFFFF_FFFF;
    if (table_id == 0) begin
      int index = addr[14:7];
      int word = addr[6:3];
      if (addr[2]) begin
        known = lt_known[bank][index][word][63:32];
        return lt_model[bank][index][word][63:32];
      end
      known = lt_known[bank][index][word][31:0];
      return lt_model[bank][index][word][31:0];
    end else if (table_id == 1) begin
      int slot = addr[11:4];
      if (slot == 0) begin
        known = scale_known[bank];
        return scale_model[bank];
      end
      case (addr[3:2])
        2'd0: begin
          known = geo_known[bank][slot-1][0] ? '1 : '0;
          return sext(32'(geo_x[bank][slot-1]), 24);
        end
        2'd1: begin
          known = geo_known[bank][slot-1][1] ? '1 : '0;
          return sext(32'(geo_z[bank][slot-1]), 24);
        end
        2'd2: begin
          known = geo_known[bank][slot-1][2] ? '1 : '0;
          return geo_normal[bank][slot-1];
        end
        default: begin
          known = geo_known[bank][slot-1][3] ? '1 : '0;
          return 32'(geo_dead[bank][slot-1]);
        end
      endcase
    end else begin
      int width = field_width(addr);
      logic [17:0] key = {addr[17:2], 2'b00};
      if (!flop_model.exists(key)) begin
        known = '0;
        return '0;
      end
      if (width < 0) begin
        known = flop_known[key] & ((32'h1 << -width) - 1);
        return sext(flop_model[key], -width);
      end
      known = flop_known[key] & ((32'h1 << width) - 1);
      return flop_model[key] & ((32'h1 << width) - 1);
    end
  endfunction

  // Model update of a completed table write
  function automatic void table_write(logic [17:0] addr, logic [31:0] data, logic [3:0] strb);
    int table_id, bank;
    bit mapped, is_ram;
    logic [31:0] m;
    m = strobe_mask(strb);
    classify(addr, table_id, bank, mapped, is_ram);
    if (table_id == 0) begin
      int index = addr[14:7];
      int word = addr[6:3];
      logic [63:0] m64 = addr[2] ? {m, 32'h0} : {32'h0, m};
      logic [63:0] d64 = {data, data};
      lt_model[bank][index][word] = (lt_model[bank][index][word] & ~m64) | (d64 & m64);
      lt_known[bank][index][word] = lt_known[bank][index][word] | m64;
      if ((index == 0) && (word == 0)) begin
        entry0_model[bank] = (entry0_model[bank] & ~m64) | (d64 & m64);
        entry0_known[bank] = entry0_known[bank] | m64;
      end
    end else if (table_id == 1) begin
      int slot = addr[11:4];
      if (slot == 0) begin
        scale_model[bank] = (scale_model[bank] & ~m) | (data & m);
        scale_known[bank] = scale_known[bank] | m;
      end else begin
        int e = slot - 1;
        case (addr[3:2])
          2'd0: begin
            geo_x[bank][e] = (geo_x[bank][e] & ~m[23:0]) | (data[23:0] & m[23:0]);
            if (m[23:0] == 24'hFFFFFF) geo_known[bank][e][0] = 1'b1;
          end
          2'd1: begin
            geo_z[bank][e] = (geo_z[bank][e] & ~m[23:0]) | (data[23:0] & m[23:0]);
            if (m[23:0] == 24'hFFFFFF) geo_known[bank][e][1] = 1'b1;
          end
          2'd2: begin
            geo_normal[bank][e] = (geo_normal[bank][e] & ~m) | (data & m);
            if (m == 32'hFFFFFFFF) geo_known[bank][e][2] = 1'b1;
          end
          default: begin
            if (strb[0]) begin
              geo_dead[bank][e]     = data[0];
              geo_known[bank][e][3] = 1'b1;
            end
          end
        endcase
      end
    end else begin
      logic [17:0] key = {addr[17:2], 2'b00};
      logic [31:0] old = flop_model.exists(key) ? flop_model[key] : 32'h0;
      logic [31:0] old_known = flop_known.exists(key) ? flop_known[key] : 32'h0;
      flop_model[key] = (old & ~m) | (data & m);
      flop_known[key] = old_known | m;
    end
  endfunction

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  int wait_histogram[5];
  int last_waits;

  task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits;
    // Drive at the falling edge and sample just after it, away from the DUT edge
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #1;
      if (pready) break;
      @(negedge clk);
      waits++;
      if (waits > 200) begin
        fail($sformatf("APB transfer at %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    wait_histogram[(waits>4)?4 : waits]++;
    last_waits = waits;
    // Wait states as documented
    begin
      int table_id, bank;
      bit mapped, is_ram;
      classify(addr, table_id, bank, mapped, is_ram);
      if (err && (waits != 0)) fail($sformatf("error at %h after %0d wait states", addr, waits));
      if (!err && !is_ram && (waits != (write ? 0 : 1))) begin
        fail($sformatf("%s of %h took %0d wait states", write ? "write" : "read", addr, waits));
      end
      if (!err && is_ram && !write && (waits < 2)) begin
        fail($sformatf("memory read of %h took %0d wait states", addr, waits));
      end
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(logic [17:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("write %h: PSLVERR %b, expected %b", addr, err, expect_err));
    end
  endtask

  task automatic reg_read(logic [17:0] addr, output logic [31:0] data, input bit expect_err = 0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err !== expect_err) begin
      fail($sformatf("read %h: PSLVERR %b, expected %b", addr, err, expect_err));
    end
  endtask

  task automatic reg_check(logic [17:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if (((data ^ expected) & mask) !== 32'h0) begin
      fail($sformatf("read %h = %h, expected %h (mask %h)", addr, data, expected, mask));
    end
  endtask

  // Table write with the bank rules and the model
  task automatic table_access(bit write, logic [17:0] addr, logic [31:0] data, logic [3:0] strb);
    int table_id, bank;
    bit mapped, is_ram;
    logic [31:0] rdata, expected, known;
    logic err;
    bit   expect_err;
    classify(addr, table_id, bank, mapped, is_ram);
    expect_err = !mapped || (write && !table_write_allowed(table_id, bank));
    expected   = table_read(addr, known);
    apb(write, addr, data, strb, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf(
           "table %s %h: PSLVERR %b, expected %b (active %b pending %b)",
           write ? "write" : "read",
           addr,
           err,
           expect_err,
           model_active,
           model_pending
           ));
    end
    if (!expect_err && write) table_write(addr, data, strb);
    if (!expect_err && !write && (((rdata ^ expected) & known) !== 0)) begin
      fail($sformatf("table read %h = %h, expected %h", addr, rdata, expected));
    end
    if (expect_err && !write && (rdata !== 0)) fail("error read returned data");
  endtask

  // --------------------------------------------------------------------------
  // Delay engine and sequencer port models
  // --------------------------------------------------------------------------
  bit                 traffic_on = 1'b0;
  bit                 hold_sequencer = 1'b0;
  bit                 seq_refetch = 1'b0;
  int                 lt_checks = 0;
  int                 geo_checks = 0;
  int                 seq_checks = 0;
  int                 lt_stalls = 0;
  logic        [63:0] lt_expected;
  logic        [63:0] lt_expected_known;
  element_t           geo_expected;
  logic        [ 3:0] geo_expected_known;
  logic        [63:0] seq_expected          [2];
  logic        [63:0] seq_expected_known    [2];
  bit                 lt_pending = 1'b0;
  bit                 lt_granted = 1'b0;
  bit                 entry0_open = 1'b0;
  logic        [63:0] lt_granted_data;
  logic        [63:0] lt_granted_known;
  bit                 geo_pending = 1'b0;
  bit                 seq_pending = 1'b0;
  line_index_t        seq_expected_index;
  bit                 seq_arriving = 1'b0;
  line_index_t        seq_arriving_index;
  logic        [63:0] seq_arriving_word     [2];
  logic        [63:0] seq_arriving_known    [2];

  // Setup traffic as the delay engine and the sequencer make it: 16
  // line-table words in a row, then 64 geometry records in a row, and a
  // sequencer read at most once in three cycles. A kick starts a stretch at
  // a chosen cycle of the next transfer, with the sequencer reading in its
  // first cycle and every third cycle after.
  localparam int HW_GAP = 0;
  localparam int HW_LINE = 1;
  localparam int HW_GEO_GAP = 2;
  localparam int HW_GEO = 3;

  bit     setup_traffic = 1'b0;
  bit     seq_index_fixed = 1'b0;
  bit     kick_line = 1'b0;
  bit     kick_geo = 1'b0;
  int     kick_delay = 0;
  logic   kick_bank = 1'b0;
  bit     kick_armed = 1'b0;
  time    kick_time = 0;
  int     kick_wait = -1;
  int     hw_state = HW_GAP;

  int     hw_count = 0;
  int     hw_seq_cycles = 0;
  int     seq_wait = 0;
  longint seq_dense_until = 0;
  int     line_stretches = 0;
  int     geo_stretches = 0;
  int     stretch_errors = 0;

  // A trigger storm: the sequencer asks in every cycle but its pause cycles.
  // The kick offset starts a stretch in the first cycle of the pause.
  localparam int STORM_KICK = 5;
  bit seq_storm = 1'b0;

  assign seq_req_port = seq_storm ? !seq_yield : seq_lt_req;

  task automatic hw_stretch_step();
    bit seq_next;
    bit start;
    bit kick_pending;

    kick_pending = kick_line || kick_geo;

    // Kick: armed once the ports are idle, the stretch starts kick_delay
    // cycles after the next transfer's setup cycle begins
    start = 1'b0;
    if (kick_pending && (kick_wait < 0) && (hw_state == HW_GAP) && (seq_wait == 0)) begin
      kick_armed = 1'b1;
      kick_time  = $time;
      if (kick_delay == 0) start = 1'b1;
      else kick_wait = kick_delay - 1;
    end else if (kick_wait > 0) begin
      kick_wait--;
    end else if (kick_wait == 0) begin
      start     = 1'b1;
      kick_wait = -1;
    end

    // Sequencer
    if (seq_wait > 0) begin
      seq_wait--;
      seq_next = 1'b0;
    end else if (start) begin
      seq_next = 1'b1;
      seq_dense_until = cycle + 40;
    end else if (kick_pending) begin
      seq_next = 1'b0;
    end else begin
      seq_next = (cycle < seq_dense_until) || ($urandom_range(0, 99) < 25);
    end
    if (seq_next) seq_wait = 2;
    seq_lt_req <= seq_next;
    if (!seq_index_fixed) seq_lt_index <= line_index_t'($urandom_range(0, 7));

    // Delay engine
    case (hw_state)
      HW_LINE: begin
        hw_count++;
        if (seq_lt_req) hw_seq_cycles++;
        if (lt_gnt) begin
          lt_word <= lt_word + 1'b1;
          if (lt_word == 4'hF) begin
            line_stretches++;
            if (hw_count != 16) begin
              stretch_errors++;
              fail($sformatf(
                   "line-table stretch took %0d cycles with %0d sequencer reads",
                   hw_count,
                   hw_seq_cycles
                   ));
            end
            lt_req <= 1'b0;
            hw_state = HW_GEO_GAP;
            hw_count = 0;
          end
        end
      end
      HW_GEO_GAP: begin
        hw_count++;
        if (hw_count == 4) begin
          geo_req     <= 1'b1;
          geo_bank    <= 1'($urandom);
          geo_element <= '0;
          hw_state = HW_GEO;
          hw_count = 0;
        end
      end
      HW_GEO: begin
        hw_count++;
        if (!geo_gnt) begin
          stretch_errors++;
          fail("geometry read refused during a stretch");
        end
        geo_element <= ELEMENT_W'(hw_count % 16);
        if (hw_count == 64) begin
          geo_stretches++;
          geo_req <= 1'b0;
          hw_state = HW_GAP;
          hw_count = (kick_pending || start) ? 0 : -$urandom_range(20, 60);
        end
      end
      default: begin
        if (hw_count < 0) hw_count++;
        if (start && kick_geo) begin
          kick_geo = 1'b0;
          geo_req     <= 1'b1;
          geo_bank    <= kick_bank;
          geo_element <= '0;
          hw_state = HW_GEO;
          hw_count = 0;
        end else if (start || (!kick_pending && (hw_count >= 0))) begin
          kick_line = 1'b0;
          lt_req   <= 1'b1;
          lt_bank  <= start ? kick_bank : 1'($urandom);
          lt_index <= line_index_t'($urandom_range(0, 7));
          lt_word  <= '0;
          hw_state = HW_LINE;
          hw_count = 0;
          hw_seq_cycles = 0;
        end
      end
    endcase
  endtask

  // The kick is handed over as a flag that the test clears, because a thread
  // reaching an event after it fired would miss it. A kick taken later than
  // the edge that armed it would shift the transfer against the stretch.
  task automatic wait_kick();
    wait (kick_armed);
    kick_armed = 1'b0;
    if ($time != kick_time) fail("stretch kick taken after its cycle");
  endtask

  always @(posedge clk) begin
    if (rst_n && setup_traffic) begin
      hw_stretch_step();
    end else if (!rst_n || !traffic_on) begin
      hw_state = HW_GAP;
      hw_count = 0;
      seq_wait = 0;
      lt_req     <= 1'b0;
      geo_req    <= 1'b0;
      seq_lt_req <= seq_refetch ? (!seq_lt_req && ($urandom_range(0, 3) != 0)) : hold_sequencer;
    end else begin
      if (!lt_req || lt_gnt) begin
        lt_req   <= ($urandom_range(0, 99) < 40);
        lt_bank  <= 1'($urandom);
        lt_index <= line_index_t'($urandom_range(0, 7));
        lt_word  <= 4'($urandom);
      end
      geo_req      <= ($urandom_range(0, 99) < 30);
      geo_bank     <= 1'($urandom);
      geo_element  <= ELEMENT_W'($urandom_range(0, 15));
      seq_lt_req   <= ($urandom_range(0, 99) < 10);
      seq_lt_index <= line_index_t'($urandom_range(0, 7));
    end
  end

  // A memory write may land in any cycle of its transfer, and the model takes
  // it when the transfer ends, so a read of that word meanwhile is not judged
  function automatic bit line_write_open(logic bank, line_index_t index, logic [3:0] word);
    return psel && pwrite && (paddr[17:16] == 2'b01) && (paddr[15] == bank)
        && (paddr[14:7] == index) && (paddr[6:3] == word);
  endfunction

  function automatic bit geo_write_open(logic bank, logic [ELEMENT_W-1:0] element);
    return psel && pwrite && (paddr[17:13] == 5'b10000) && (paddr[12] == bank)
        && (paddr[11:4] == 8'(element) + 8'd1);
  endfunction

  // Responses only in the access phase, data only with a good read
  always @(negedge clk) begin
    if (!(psel && penable) && (pready || pslverr)) fail("response outside an access phase");
    if (!(pready && !pslverr && !pwrite) && (prdata !== '0)) fail("PRDATA outside a read response");
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (lt_pending) begin
        if (!lt_rvalid) fail("line-table read without rvalid");
        else if (((lt_rdata ^ lt_expected) & lt_expected_known) !== 0) begin
          fail($sformatf("delay line read %h, expected %h", lt_rdata, lt_expected));
        end
        lt_checks++;
      end
      if (geo_pending) begin
        if (!geo_rvalid) fail("geometry read without rvalid");
        if (geo_expected_known[0] && (geo_rdata.position.x !== geo_expected.position.x))
          fail("geometry x mismatch");
        if (geo_expected_known[1] && (geo_rdata.position.z !== geo_expected.position.z))
          fail("geometry z mismatch");
        if (geo_expected_known[2] && ({geo_rdata.normal_cos, geo_rdata.normal_sin}
                                      !== {geo_expected.normal_cos, geo_expected.normal_sin}))
          fail("geometry normal mismatch");
        if (geo_expected_known[3] && (geo_rdata.dead !== geo_expected.dead))
          fail("geometry dead mismatch");
        geo_checks++;
      end
      // Sequencer word 0 is registered, two cycles after its grant
      if (seq_arriving) begin
        for (int b = 0; b < 2; b++) begin
          if (((seq_lt_rdata[b] ^ seq_arriving_word[b]) & seq_arriving_known[b]) !== 0) begin
            fail($sformatf(
                 "sequencer word 0 bank %0d = %h, expected %h",
                 b,
                 seq_lt_rdata[b],
                 seq_arriving_word[b]
                 ));
          end
        end
        seq_checks++;
      end
      seq_arriving = seq_pending;
      if (seq_pending) begin
        seq_arriving_index = seq_expected_index;
        for (int b = 0; b < 2; b++) begin
          // A write landing in the macro's data cycle is merged into the word
          if (line_write_open(1'(b), seq_expected_index, '0)) seq_expected_known[b] = '0;
          seq_arriving_word[b]  = seq_expected[b];
          seq_arriving_known[b] = seq_expected_known[b];
        end
      end
      entry0_open = line_write_open(1'b0, '0, '0) || line_write_open(1'b1, '0, '0);
      for (int b = 0; b < 2; b++) begin
        if (!entry0_open && (((seq_entry0[b] ^ entry0_model[b]) & entry0_known[b]) !== 0)) begin
          fail($sformatf("entry-0 mirror bank %0d = %h, expected %h", b, seq_entry0[b],
                         entry0_model[b]));
        end
      end
      if (lt_req && !lt_gnt) fail("delay engine refused");
      if (seq_lt_gnt !== (seq_req_port && !lt_req)) fail("sequencer grant differs");
      if (lt_req && !lt_gnt) lt_stalls++;
      if (geo_req && !geo_gnt) fail("geometry request not granted");
      if (!lt_pending && lt_rvalid) fail("line-table rvalid without a grant");
      // Delay engine data arrives two cycles after its grant
      lt_pending = lt_granted;
      lt_expected = lt_granted_data;
      lt_expected_known = lt_granted_known;
      lt_granted = lt_req && lt_gnt;
      geo_pending = geo_req && geo_gnt;
      seq_pending = seq_req_port && seq_lt_gnt;
      if (lt_granted) begin
        lt_granted_data  = lt_model[lt_bank][lt_index][lt_word];
        lt_granted_known = lt_known[lt_bank][lt_index][lt_word];
        if (line_write_open(lt_bank, lt_index, lt_word)) lt_granted_known = '0;
      end
      if (geo_pending) begin
        geo_expected.position.x = geo_x[geo_bank][geo_element];
        geo_expected.position.z = geo_z[geo_bank][geo_element];
        {geo_expected.normal_cos, geo_expected.normal_sin} = geo_normal[geo_bank][geo_element];
        geo_expected.dead = geo_dead[geo_bank][geo_element];
        geo_expected_known = geo_known[geo_bank][geo_element];
        if (geo_write_open(geo_bank, geo_element)) geo_expected_known = '0;
      end
      if (seq_pending) begin
        seq_expected_index = seq_lt_index;
        for (int b = 0; b < 2; b++) begin
          seq_expected[b]       = lt_model[b][seq_lt_index][0];
          seq_expected_known[b] = lt_known[b][seq_lt_index][0];
          if (line_write_open(1'(b), seq_lt_index, '0)) seq_expected_known[b] = '0;
        end
      end
    end else begin
      lt_pending   = 1'b0;
      lt_granted   = 1'b0;
      geo_pending  = 1'b0;
      seq_pending  = 1'b0;
      seq_arriving = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer word 0 with writes landing in its read-data cycle
  // --------------------------------------------------------------------------
  // A table write lands in the first cycle of its transfer without a
  // sequencer request. The registered word 0 of the requested entry must show
  // every write landed before the macro's data cycle and the one landing in
  // it. Every word 0 write is flagged one cycle after it lands, with its index.
  logic        [1:0][63:0] word0_model;
  logic        [1:0][63:0] word0_known;
  logic        [1:0][63:0] word0_expected;
  logic        [1:0][63:0] word0_expected_known;
  bit                      write_landed = 1'b0;
  bit                      seq_read_r = 1'b0;
  bit                      seq_data_r = 1'b0;
  bit                      seq_data_hit_r = 1'b0;
  bit                      word0_landed_r = 1'b0;
  line_index_t             word0_index_r;
  int                      merged_checks = 0;
  int                      written_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && seq_refetch) begin
      bit          land;
      bit          word0;
      bit          hit;
      logic        bank;
      logic [63:0] mask;
      logic [63:0] merged[2];
      logic [63:0] known [2];
      land  = psel && pwrite && (paddr[17:16] == 2'b01) && !write_landed && !seq_lt_req;
      word0 = land && (paddr[6:3] == 4'h0);
      hit   = word0 && (paddr[14:7] == seq_lt_index);
      bank  = paddr[15];
      mask  = paddr[2] ? {strobe_mask(pstrb), 32'h0} : {32'h0, strobe_mask(pstrb)};
      for (int b = 0; b < 2; b++) begin
        merged[b] = word0_model[b];
        known[b]  = word0_known[b];
        if (hit && (bank == 1'(b))) begin
          merged[b] = (merged[b] & ~mask) | ({pwdata, pwdata} & mask);
          known[b]  = known[b] | mask;
        end
      end
      if (seq_lt_written !== word0_landed_r)
        fail($sformatf("sequencer written flag %b, expected %b", seq_lt_written, word0_landed_r));
      if (word0_landed_r && (seq_lt_written_index !== word0_index_r))
        fail($sformatf("sequencer written index %0d, expected %0d", seq_lt_written_index,
                       word0_index_r));
      if (seq_data_r) begin
        for (int b = 0; b < 2; b++) begin
          if (((seq_lt_rdata[b] ^ word0_expected[b]) & word0_expected_known[b]) !== 0) begin
            fail($sformatf(
                 "sequencer word 0 bank %0d = %h, expected %h", b, seq_lt_rdata[b],
                 word0_expected[b]));
          end
        end
        if (seq_data_hit_r) merged_checks++;
      end
      if (hit) written_pulses++;
      seq_data_r     = seq_read_r;
      seq_data_hit_r = seq_read_r && hit;
      word0_expected[0] = merged[0];
      word0_expected[1] = merged[1];
      word0_expected_known[0] = known[0];
      word0_expected_known[1] = known[1];
      word0_landed_r = word0;
      word0_index_r  = paddr[14:7];
      word0_model[0] = merged[0];
      word0_model[1] = merged[1];
      word0_known[0] = known[0];
      word0_known[1] = known[1];
      if (psel && penable && pready) write_landed = 1'b0;
      else if (land) write_landed = 1'b1;
    end else begin
      write_landed   = 1'b0;
      seq_data_r     = 1'b0;
      word0_landed_r = 1'b0;
    end
    seq_read_r = seq_refetch && seq_lt_req;
  end

  // Exported flop tables against the model
  task automatic check_flop_tables();
    @(negedge clk);
    foreach (flop_model[key]) begin
      int bank;
      int width;
      logic [31:0] value;
      logic [31:0] exported;
      logic [10:0] off;
      width = field_width(key);
      value = flop_model[key];
      if (key[17:10] == 8'h88) begin
        bank = key[9];
        exported = 32'(apod_table[bank][key[8:2]]);
      end else begin
        bank = key[11];
        off  = key[10:0];
        if (off < 11'h080) exported = 32'(filter_bank[bank].fir[off[6:2]]);
        else if (off < 11'h180) exported = 32'(filter_bank[bank].gain[off[8:2]-32]);
        else if (off == 11'h180) exported = 32'(filter_bank[bank].gain_shift);
        else begin
          case (off[3:2])
            2'd0: exported = 32'(filter_bank[bank].nco[off[8:7]][off[6:4]].start_sample);
            2'd1: exported = 32'(filter_bank[bank].nco[off[8:7]][off[6:4]].freq);
            default: exported = 32'(filter_bank[bank].nco[off[8:7]][off[6:4]].slope);
          endcase
        end
      end
      if (width < 0) width = -width;
      if ((exported ^ value) & flop_known[key] & ((32'h1 << width) - 1)) begin
        fail($sformatf("exported table field %h = %h, expected %h", key, exported, value));
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (((geo_scale[b] ^ scale_model[b]) & scale_known[b]) !== 0) begin
        fail($sformatf("exported scale bank %0d = %h, expected %h", b, geo_scale[b],
                       scale_model[b]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Side inputs
  // --------------------------------------------------------------------------
  task automatic idle_inputs();
    desc_event    <= '0;
    swap_apply    <= '0;
    early_trigger <= 1'b0;
    trigger_lost  <= 1'b0;
  endtask

  always @(posedge clk) sample_count <= rst_n ? sample_count + 1 : 32'h0;

  task automatic set_in_use(logic [NUM_TABLES-1:0][1:0] in_use);
    line_ctx_t [LINE_TAGS-1:0] ctx;
    logic [LINE_TAGS-1:0] busy;
    ctx  = '0;
    busy = '0;
    // One tag per bank that must read as in use
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int k = 0; k < 2; k++) begin
        if (in_use[t][k]) begin
          busy[2*t+k] = 1'b1;
          for (int u = 0; u < NUM_TABLES; u++) begin
            ctx[2*t+k].banks[u] = (u == t) ? 1'(k) : 1'(model_active[u]);
          end
        end
      end
    end
    // Tags of the active banks keep the other tables honest
    for (int t = 0; t < NUM_TABLES; t++) begin
      for (int k = 0; k < 2; k++) begin
        model_in_use[t][k] = 1'b0;
        for (int g = 0; g < LINE_TAGS; g++) begin
          if (busy[g] && (ctx[g].banks[t] == 1'(k))) model_in_use[t][k] = 1'b1;
        end
      end
    end
    tag_busy <= busy;
    line_ctx <= ctx;
    repeat (3) @(posedge clk);
  endtask

  // Swap request through the register with the model
  task automatic request_swap(bank_set_t line_mask, bank_set_t frame_mask);
    bank_set_t request;
    bit expect_err;
    request    = line_mask | frame_mask;
    expect_err = (request & model_pending) != 0;
    reg_write(18'h00020, {24'h0, frame_mask, line_mask}, expect_err);
    if (!expect_err) begin
      if (!model_enable) model_active = model_active ^ request;
      else begin
        model_pending = model_pending | request;
        model_frame   = (model_frame & ~request) | frame_mask;
      end
    end
  endtask

  task automatic check_banks();
    logic [31:0] data;
    reg_read(18'h00024, data);
    if (data[3:0] !== model_active)
      fail($sformatf("BANKS active %b, model %b", data[3:0], model_active));
    if (bank_active !== model_active) fail("bank_active output differs");
    if (swap_pending !== model_pending) fail("swap_pending output differs");
    if ((swap_frame & swap_pending) !== (model_frame & model_pending)) fail("swap_frame differs");
  endtask

  // --------------------------------------------------------------------------
  // Random table address
  // --------------------------------------------------------------------------
  function automatic logic [17:0] random_table_address();
    int pick = $urandom_range(0, 99);
    int bank = $urandom_range(0, 1);
    if (pick < 30) begin
      return 18'h10000 + 18'(bank * 18'h8000) + 18'($urandom_range(0, 7) * 128) +
          18'($urandom_range(0, 31) * 4);
    end else if (pick < 50) begin
      if ($urandom_range(0, 9) == 0) return 18'h20000 + 18'(bank * 18'h1000);
      return 18'h20000 + 18'(bank * 18'h1000) + 18'h10 + 18'($urandom_range(
          0, 15
      ) * 16) + 18'($urandom_range(
          0, 3
      ) * 4);
    end else if (pick < 65) begin
      return 18'h22000 + 18'(bank * 18'h200) + 18'($urandom_range(0, 127) * 4);
    end else begin
      int kind = $urandom_range(0, 3);
      logic [17:0] base = 18'h24000 + 18'(bank * 18'h800);
      case (kind)
        0: return base + 18'($urandom_range(0, 31) * 4);
        1: return base + 18'h80 + 18'($urandom_range(0, 63) * 4);
        2: return base + 18'h180;
        default:
        return base + 18'h200 + 18'($urandom_range(
            0, 3
        ) * 18'h80) + 18'($urandom_range(
            0, 7
        ) * 16) + 18'($urandom_range(
            0, 2
        ) * 4);
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Walk writes passed to the sequencer
  // --------------------------------------------------------------------------
  int          walk_writes = 0;
  line_index_t walk_written;

  always @(negedge clk) begin
    if (rst_n && walk_we) begin
      walk_writes++;
      walk_written = walk_wdata;
    end
  end

  // --------------------------------------------------------------------------
  // Table words that a reset must keep
  // --------------------------------------------------------------------------
  // The scale and both halves of word 0 of entry 0, in both banks, with no
  // byte at zero. Each round writes the shadow banks and swaps them in.
  task automatic write_kept_words();
    for (int round = 0; round < 2; round++) begin
      logic [17:0] line_base;
      logic [17:0] geo_base;
      line_base = 18'h10000 + 18'(!model_active[TABLE_LINE] * 18'h8000);
      geo_base  = 18'h20000 + 18'(!model_active[TABLE_GEOM] * 18'h1000);
      table_access(1'b1, line_base, $urandom | 32'h0101_0101, 4'hF);
      table_access(1'b1, line_base + 18'h4, $urandom | 32'h0101_0101, 4'hF);
      table_access(1'b1, geo_base, $urandom | 32'h0101_0101, 4'hF);
      request_swap(bank_set_t'((1 << TABLE_LINE) | (1 << TABLE_GEOM)), '0);
    end
    if ((entry0_known[0] != '1) || (entry0_known[1] != '1)) fail("entry 0 not fully written");
    if ((scale_known[0] != '1) || (scale_known[1] != '1)) fail("scale not fully written");
  endtask

  task automatic check_kept_words(string when);
    int errors_before = errors;
    check_flop_tables();
    for (int b = 0; b < 2; b++) begin
      table_access(1'b0, 18'h20000 + 18'(b * 18'h1000), 0, 4'h0);
      table_access(1'b0, 18'h10000 + 18'(b * 18'h8000), 0, 4'h0);
      table_access(1'b0, 18'h10004 + 18'(b * 18'h8000), 0, 4'h0);
    end
    if (errors != errors_before) fail({"table words not kept ", when});
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("INFO tb_mbf_regs channels %0d", NUM_CHANNELS);
    run_test();
  end

  task automatic run_test();
    logic [31:0] data;
    logic [17:0] unmapped[] = '{
        18'h0001C,
        18'h00200,
        18'h00FFC,
        18'h01000,
        18'h0F000,
        18'h20004,
        18'h2000C,
        18'h20C10,
        18'h21C10,
        18'h22400,
        18'h23000,
        18'h24184,
        18'h2420C,
        18'h24400,
        18'h24C00,
        18'h25000,
        18'h30000,
        18'h3FFFC
    };

    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    tag_busy      = '0;
    line_ctx      = '0;
    sample_count  = '0;
    walk_pos      = 8'h5A;
    queue_count   = 3'd0;
    options       = 3'b111;
    lt_req        = 1'b0;
    geo_req       = 1'b0;
    seq_lt_req    = 1'b0;
    lt_bank       = 1'b0;
    lt_index      = '0;
    lt_word       = '0;
    geo_bank      = 1'b0;
    geo_element   = '0;
    seq_lt_index  = '0;
    model_active  = '0;
    model_pending = '0;
    model_frame   = '0;
    model_enable  = 1'b0;
    model_in_use  = '0;
    entry0_model  = '{default: '0};
    entry0_known  = '{default: '0};
    scale_model   = '{default: '0};
    scale_known   = '{default: '0};
    trigger_waiting = 1'b0;
    foreach (lt_known[b, i, w]) lt_known[b][i][w] = '0;
    foreach (geo_known[b, e]) geo_known[b][e] = '0;
    idle_inputs();
    repeat (4) @(posedge clk);

    // Access in the first cycle after reset
    rst_n <= 1'b1;
    reg_check(18'h00000, 32'h4D42_4601);

    // Reset values
    foreach (reg_table[i]) begin
      if (reg_table[i].name == "SAMPLE_COUNT") continue;
      if (reg_table[i].name == "WALK_POS") begin
        reg_check(reg_table[i].addr, 32'h5A);
        continue;
      end
      reg_check(reg_table[i].addr, reg_table[i].reset);
    end
    check_banks();

    // Access types
    foreach (reg_table[i]) begin
      logic [31:0] value = $urandom;
      logic [31:0] previous;
      case (reg_table[i].access)
        ACC_RO: begin
          reg_read(reg_table[i].addr, previous);
          reg_write(reg_table[i].addr, value, 1'b1);
          if (reg_table[i].name != "SAMPLE_COUNT") reg_check(reg_table[i].addr, previous);
        end
        ACC_RW: begin
          if (reg_table[i].name == "CTRL") continue;
          reg_write(reg_table[i].addr, value);
          reg_check(reg_table[i].addr, value & reg_table[i].bits);
          reg_write(reg_table[i].addr, ~value, 1'b0, 4'b0101);
          reg_check(reg_table[i].addr,
                    ((value & ~32'h00FF00FF) | (~value & 32'h00FF00FF)) & reg_table[i].bits);
        end
        ACC_RW_IDLE: begin
          reg_write(reg_table[i].addr, value);
          reg_check(reg_table[i].addr, value & reg_table[i].bits);
          reg_write(18'h00008, 32'h1);
          reg_write(reg_table[i].addr, ~value, 1'b1);
          reg_check(reg_table[i].addr, value & reg_table[i].bits);
          reg_write(18'h00008, 32'h0);
          reg_write(reg_table[i].addr, reg_table[i].reset);
        end
        default: begin
        end
      endcase
    end
    reg_write(18'h00050, 32'h0);
    reg_write(18'h00054, 32'h0);

    // Lane map: every word is mapped, bytes past the channel count read as
    // zero and their writes are dropped
    for (int w = 0; w < 16; w++) reg_write(18'h00100 + 18'(4 * w), 32'hFFFF_FFFF);
    for (int w = 0; w < 16; w++) reg_check(18'h00100 + 18'(4 * w), lane_bits(w));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cfg.lane_map[c] !== '1) fail($sformatf("lane map export, channel %0d", c));
    end
    for (int w = 0; w < 16; w++) begin
      reg_write(18'h00100 + 18'(4 * w), {8'(4 * w + 3), 8'(4 * w + 2), 8'(4 * w + 1), 8'(4 * w)});
    end
    for (int w = 0; w < 16; w++) reg_check(18'h00100 + 18'(4 * w), lane_reset(w));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cfg.lane_map[c] !== CHANNEL_W'(c)) fail($sformatf("lane map export, channel %0d", c));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cfg.dead_channels[c] !== 1'b0) fail($sformatf("dead mask export, channel %0d", c));
    end

    // SAMPLE_COUNT follows the time base
    begin
      logic [31:0] first, second;
      reg_read(18'h00058, first);
      reg_read(18'h00058, second);
      if ((second - first) != 3) fail($sformatf("sample counter step %0d", second - first));
    end

    // FRAME_LEN, SLOT_COUNT values and the enable lock
    reg_write(18'h00028, 32'h0, 1'b1);
    reg_write(18'h00028, 32'h101, 1'b1);
    reg_write(18'h00028, 32'h100);
    reg_check(18'h00028, 32'h100);
    reg_write(18'h00048, 32'h0, 1'b1);
    reg_write(18'h00048, 32'h10);
    reg_check(18'h00048, 32'h10);
    if (cfg.slot_count !== 16'h10 || cfg.frame_length !== 9'h100) fail("cfg export");

    // Range checks look at the field only, reserved bits ignore writes
    reg_write(18'h00028, 32'hA5C3_5A3C);
    reg_check(18'h00028, 32'h3C);
    if (cfg.frame_length !== 9'd60) fail("frame length from a write with reserved bits");
    reg_write(18'h00028, 32'hA5C3_5A00, 1'b1);
    reg_check(18'h00028, 32'h3C);
    reg_write(18'h00028, 32'hFFFF_FF01, 1'b1);
    reg_write(18'h00028, 32'hFFFF_FE01);
    reg_check(18'h00028, 32'h1);
    reg_write(18'h00028, 32'hA5C3_0000, 1'b0, 4'b1100);
    reg_check(18'h00028, 32'h1);
    reg_write(18'h00028, 32'hA5C3_5B00, 1'b1, 4'b0010);
    reg_write(18'h00028, 32'hA5C3_5A00, 1'b0, 4'b0010);
    reg_check(18'h00028, 32'h1);
    repeat (20) begin
      logic [31:0] value = $urandom;
      logic [ 8:0] length = value[8:0];
      bit          legal = (length >= 9'd1) && (length <= 9'd256);
      logic [31:0] stored;
      reg_read(18'h00028, stored);
      reg_write(18'h00028, value, !legal);
      reg_check(18'h00028, legal ? 32'(length) : stored);
    end
    reg_write(18'h00028, 32'hFFFF_0100);
    reg_check(18'h00028, 32'h100);
    reg_write(18'h00048, 32'hFFFF_0000, 1'b1);
    reg_write(18'h00048, 32'h5A5A_0010);
    reg_check(18'h00048, 32'h10);
    reg_write(18'h00020, 32'hFFFF_FF00);
    reg_check(18'h00020, 32'h0);
    check_banks();
    reg_write(18'h00008, 32'h1);
    model_enable = 1'b1;
    @(negedge clk);
    if (!cfg.enable) fail("enable not exported");
    @(posedge clk);
    reg_write(18'h00028, 32'h4, 1'b1);
    reg_write(18'h0002C, 32'h3, 1'b1);
    reg_write(18'h00008, 32'h0);
    model_enable = 1'b0;
    reg_write(18'h00028, 32'h4);
    fork
      begin
        reg_write(18'h0002C, 32'h3);
      end
      begin
        bit seen = 1'b0;
        repeat (6) begin
          @(negedge clk);
          #2;
          if (walk_we) begin
            seen = 1'b1;
            if (walk_wdata !== 8'h03) fail("walk position data");
          end
        end
        if (!seen) fail("walk position write not passed on");
      end
    join

    // Walk settings are refused while a trigger waits, other static
    // registers are not
    @(negedge clk);
    trigger_waiting = 1'b1;
    begin
      int writes_before = walk_writes;
      reg_write(18'h0002C, 32'h2, 1'b1);
      reg_write(18'h00028, 32'h7, 1'b1);
      reg_check(18'h00028, 32'h4);
      reg_check(18'h0002C, 32'h5A);
      if (cfg.frame_length !== 9'd4) fail("frame length changed by a refused write");
      reg_write(18'h00040, 32'h0000_1200);
      reg_check(18'h00040, 32'h0000_1200);
      reg_write(18'h00040, 32'h0);

      // The flag is judged in the setup cycle, so a write whose access phase
      // finds the intake empty is still refused
      fork
        reg_write(18'h0002C, 32'h2, 1'b1);
        begin
          wait (psel && !penable);
          @(posedge clk);
          trigger_waiting <= 1'b0;
        end
      join
      if (walk_writes != writes_before) fail("walk position written while a trigger waited");

      // Taken once the intake is empty
      reg_write(18'h0002C, 32'h2);
      reg_write(18'h00028, 32'h7);
      reg_check(18'h00028, 32'h7);
      if (cfg.frame_length !== 9'd7) fail("frame length not taken with the intake empty");
      if (walk_writes != writes_before + 1) fail("walk position write not passed on");
      else if (walk_written !== 8'h02) fail("walk position data");
      reg_write(18'h00028, 32'h4);
    end

    // Unmapped addresses
    foreach (unmapped[i]) begin
      logic [17:0] addr;
      addr = unmapped[i];
      reg_write(addr, 32'hFFFF_FFFF, 1'b1);
      reg_read(addr, data, 1'b1);
      if (data !== 0) fail("unmapped read returned data");
    end

    // Sticky events, W1C, set wins over clear, interrupt
    reg_write(18'h00014, 32'h0003_FFFF);
    @(posedge clk);
    desc_event <= '{
        valid: 1'b1,
        cause: DROP_WINDOW,
        desc_error: 1'b1,
        flags: '{
            filter_saturated: 1'b1,
            compound_saturated: 1'b0,
            overrange: 1'b1,
            early_trigger: 1'b0
        }
    };
    early_trigger <= 1'b1;
    @(posedge clk);
    desc_event <= '{valid: 1'b1, cause: DROP_NONE, desc_error: 1'b0, flags: '0};
    early_trigger <= 1'b0;
    trigger_lost <= 1'b1;
    @(posedge clk);
    idle_inputs();
    @(posedge clk);
    @(posedge clk);
    reg_check(18'h00010,
              32'h0000_0001 | (1 << 5) | (1 << 11) | (1 << 12) | (1 << 13) | (1 << 14) | (1 << 15));
    reg_check(18'h00050, 32'h1);
    reg_check(18'h00054, 32'h1);
    if (!irq) fail("interrupt not raised");
    reg_write(18'h00010, 32'h0000_0021);
    reg_check(18'h00010, (1 << 11) | (1 << 12) | (1 << 13) | (1 << 14) | (1 << 15));
    reg_write(18'h00014, 32'h0000_0800);
    reg_check(18'h00018, 32'h0000_0800);
    reg_write(18'h00010, 32'h0000_0800);
    @(posedge clk);
    @(negedge clk);
    if (irq) fail("interrupt still raised after clear");
    // A set in the cycle of the clear wins
    fork
      reg_write(18'h00010, 32'h0000_F000);
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!(psel && penable));
        desc_event = '{
            valid: 1'b1,
            cause: DROP_NONE,
            desc_error: 1'b0,
            flags: '{
                filter_saturated: 1'b0,
                compound_saturated: 1'b0,
                overrange: 1'b1,
                early_trigger: 1'b0
            }
        };
        @(posedge clk);
        desc_event <= '0;
      end
    join
    reg_check(18'h00010, 32'h0000_4001, 32'h0000_F001);
    reg_write(18'h00010, 32'h0003_FFFF);
    reg_check(18'h00010, 32'h0);
    // Counter write wins over a count in the same cycle
    fork
      reg_write(18'h00050, 32'h0000_1000);
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!(psel && penable));
        desc_event = '{valid: 1'b1, cause: DROP_NONE, desc_error: 1'b0, flags: '0};
        @(posedge clk);
        desc_event <= '0;
      end
    join
    reg_check(18'h00050, 32'h0000_1000);

    // Swaps while disabled take effect at once
    check_banks();
    request_swap(4'b0101, 4'b0000);
    check_banks();
    request_swap(4'b0000, 4'b1010);
    check_banks();
    reg_check(18'h00010, 32'h1 << 17, 32'h1 << 17);
    reg_write(18'h00010, 32'h1 << 17);

    // Swaps while enabled wait for the sequencer
    reg_write(18'h00008, 32'h1);
    model_enable = 1'b1;
    request_swap(4'b0011, 4'b0100);
    check_banks();
    request_swap(4'b0001, 4'b0000);
    check_banks();
    request_swap(4'b1000, 4'b0000);
    check_banks();
    @(posedge clk);
    swap_apply <= 4'b0110;
    @(posedge clk);
    swap_apply <= 4'b0000;
    model_active  = model_active ^ 4'b0110;
    model_pending = model_pending & ~4'b0110;
    check_banks();
    // Disabling applies what is pending
    reg_write(18'h00008, 32'h0);
    model_enable  = 1'b0;
    model_active  = model_active ^ model_pending;
    model_pending = '0;
    @(posedge clk);
    check_banks();
    reg_write(18'h00010, 32'h1 << 17);

    // Bank write protection for every table: active, shadow, pending, in use
    for (int t = 0; t < NUM_TABLES; t++) begin
      logic [17:0] base[2];
      case (t)
        0: begin
          base[0] = 18'h10008;
          base[1] = 18'h18008;
        end
        1: begin
          base[0] = 18'h20010;
          base[1] = 18'h21010;
        end
        2: begin
          base[0] = 18'h22004;
          base[1] = 18'h22204;
        end
        default: begin
          base[0] = 18'h24004;
          base[1] = 18'h24804;
        end
      endcase
      for (int k = 0; k < 2; k++) table_access(1'b1, base[k], $urandom, 4'hF);
      reg_write(18'h00008, 32'h1);
      model_enable = 1'b1;
      request_swap(bank_set_t'(1 << t), '0);
      for (int k = 0; k < 2; k++) table_access(1'b1, base[k], $urandom, 4'hF);
      reg_write(18'h00008, 32'h0);
      model_enable  = 1'b0;
      model_active  = model_active ^ model_pending;
      model_pending = '0;
      @(posedge clk);
      begin
        logic [NUM_TABLES-1:0][1:0] use_mask;
        use_mask = '0;
        use_mask[t][!model_active[t]] = 1'b1;
        set_in_use(use_mask);
      end
      check_banks();
      begin
        logic [31:0] banks_reg;
        reg_read(18'h00024, banks_reg);
        if (banks_reg[8+t+4*(!model_active[t])] !== 1'b1) fail("BANKS in-use bit");
      end
      for (int k = 0; k < 2; k++) table_access(1'b1, base[k], $urandom, 4'hF);
      set_in_use('0);
      for (int k = 0; k < 2; k++) table_access(1'b1, base[k], $urandom, 4'hF);
      for (int k = 0; k < 2; k++) table_access(1'b0, base[k], 0, 4'h0);
    end

    // Random table traffic with the hardware ports busy
    traffic_on = 1'b1;
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 4) begin
        bank_set_t line_mask = bank_set_t'($urandom) & ~model_pending;
        if (model_enable && (model_pending != 0) && ($urandom_range(0, 1) == 0)) begin
          bank_set_t apply = model_pending & bank_set_t'($urandom);
          @(posedge clk);
          swap_apply <= apply;
          @(posedge clk);
          swap_apply <= '0;
          model_active  = model_active ^ apply;
          model_pending = model_pending & ~apply;
        end else begin
          request_swap(line_mask, '0);
        end
      end else if (pick < 6) begin
        bit enable = $urandom_range(0, 1);
        reg_write(18'h00008, 32'(enable));
        model_enable = enable;
        if (!enable) begin
          model_active  = model_active ^ model_pending;
          model_pending = '0;
        end
      end else if (pick < 8) begin
        logic [NUM_TABLES-1:0][1:0] use_mask;
        use_mask = '0;
        if ($urandom_range(0, 1)) use_mask[$urandom_range(0, 3)][$urandom_range(0, 1)] = 1'b1;
        set_in_use(use_mask);
      end else begin
        logic [17:0] addr = random_table_address();
        bit write = ($urandom_range(0, 99) < 60);
        logic [3:0] strb = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
        table_access(write, addr, $urandom, strb);
      end
      if ((n % 200) == 0) begin
        check_flop_tables();
        check_banks();
      end
    end
    check_flop_tables();

    // The directed writes below need both shadow banks free of readers, and
    // the last random pick may have left one in use.
    set_in_use('0);
    reg_write(18'h00008, 32'h0);
    model_enable  = 1'b0;
    model_active  = model_active ^ model_pending;
    model_pending = '0;
    write_kept_words();

    // Reset in the middle of a waiting transfer, then an access at once
    @(posedge clk);
    traffic_on = 1'b0;
    hold_sequencer = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 18'h10000;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      #1;
      if (pready) fail("line-table read completed while the sequencer held the port");
      @(negedge clk);
    end
    // A register write held on the bus during reset must not be taken
    rst_n = 1'b0;
    pwrite = 1'b1;
    paddr = 18'h00008;
    pwdata = 32'h1;
    pstrb = 4'hF;
    hold_sequencer = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (pready || pslverr || irq || cfg.enable) fail("transfer taken during reset");
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    model_active  = '0;
    model_pending = '0;
    model_enable  = 1'b0;
    reg_check(18'h00008, 32'h0);
    reg_check(18'h00010, 32'h0);
    check_banks();
    check_kept_words("after reset");
    reg_check(18'h00028, 32'h1);
    table_access(1'b1, 18'h18000, 32'h1234_5678, 4'hF);
    table_access(1'b0, 18'h18000, 0, 4'h0);

    // ------------------------------------------------------------------------
    // Back-to-back shadow writes against a refetching sequencer
    // ------------------------------------------------------------------------
    begin
      int          bank;
      line_index_t index;
      bank = !model_active[TABLE_LINE];
      index = line_index_t'($urandom_range(0, LINE_ENTRIES - 1));
      seq_lt_index = index;
      table_access(1'b1, 18'h10000 + 18'(bank * 18'h8000) + 18'(index * 128), $urandom, 4'hF);
      table_access(1'b1, 18'h10000 + 18'(bank * 18'h8000) + 18'(index * 128) + 18'h4, $urandom,
                   4'hF);
      word0_model[bank]  = lt_model[bank][index][0];
      word0_model[!bank] = 'x;
      word0_known[bank]  = lt_known[bank][index][0];
      word0_known[!bank] = '0;
      @(negedge clk);
      seq_refetch = 1'b1;
      for (int k = 0; k < 300; k++) begin
        logic [17:0] addr;
        addr = 18'h10000 + 18'(bank * 18'h8000) + 18'(index * 128) + 18'($urandom_range(0, 1) * 4);
        if ($urandom_range(0, 3) == 0) begin
          addr = 18'h10000 + 18'(bank * 18'h8000) + 18'($urandom_range(0, LINE_ENTRIES - 1) * 128) +
              18'($urandom_range(0, 31) * 4);
        end
        table_access(1'b1, addr, $urandom, 4'($urandom_range(1, 15)));
      end
      @(posedge clk);
      seq_refetch = 1'b0;
      $display("INFO tb_mbf_regs word-0 writes %0d, %0d merged into a sequencer read",
               written_pulses, merged_checks);
      if ((merged_checks < 20) || (written_pulses < 100))
        fail("too few word-0 writes on the sequencer");
    end

    // ------------------------------------------------------------------------
    // Setup reads take precedence, register reads wait a bounded time
    // ------------------------------------------------------------------------
    begin
      logic        [17:0] fill_list       [$];
      logic        [17:0] read_list       [$];
      int                 worst_line = 0;
      int                 worst_geo = 0;
      int                 worst_other = 0;
      int                 long_waits = 0;
      line_index_t        walk_index;

      // Known data in both banks of every table
      for (int b = 0; b < 2; b++) begin
        logic [17:0] line_base = 18'h10000 + 18'(b * 18'h8000);
        logic [17:0] geo_base = 18'h20000 + 18'(b * 18'h1000);
        logic [17:0] apod_base = 18'h22000 + 18'(b * 18'h200);
        logic [17:0] filter_base = 18'h24000 + 18'(b * 18'h800);
        for (int i = 0; i < 8; i++) begin
          for (int h = 0; h < 32; h++) fill_list.push_back(line_base + 18'(i * 128 + h * 4));
        end
        fill_list.push_back(geo_base);
        for (int e = 0; e < 16; e++) begin
          for (int f = 0; f < 4; f++) fill_list.push_back(geo_base + 18'h10 + 18'(16 * e + 4 * f));
        end
        for (int i = 0; i < 16; i++) fill_list.push_back(apod_base + 18'(4 * i));
        for (int k = 0; k < 8; k++) fill_list.push_back(filter_base + 18'(4 * k));
        for (int k = 0; k < 8; k++) fill_list.push_back(filter_base + 18'h80 + 18'(4 * k));
        fill_list.push_back(filter_base + 18'h180);
        for (int p = 0; p < 4; p++) begin
          for (int f = 0; f < 3; f++) begin
            fill_list.push_back(filter_base + 18'h200 + 18'(p * 18'h80 + 4 * f));
          end
        end
      end
      for (int round = 0; round < 2; round++) begin
        foreach (fill_list[n]) begin
          int table_id, bank;
          bit mapped, is_ram;
          classify(fill_list[n], table_id, bank, mapped, is_ram);
          if (bank != model_active[table_id]) table_access(1'b1, fill_list[n], $urandom, 4'hF);
        end
        request_swap(4'hF, 4'h0);
      end
      read_list = fill_list;
      read_list.push_back(18'h00000);
      read_list.push_back(18'h0000C);
      read_list.push_back(18'h00024);
      read_list.push_back(18'h00058);

      // Back-to-back reads of every table against setup stretches
      setup_traffic = 1'b1;
      for (int n = 0; n < 3000; n++) begin
        logic [17:0] addr;
        int table_id, bank;
        bit mapped, is_ram;
        addr = read_list[$urandom_range(0, read_list.size()-1)];
        classify(addr, table_id, bank, mapped, is_ram);
        table_access(1'b0, addr, 0, 4'h0);
        if (last_waits > 2) long_waits++;
        if (is_ram && (table_id == 0))
          worst_line = (last_waits > worst_line) ? last_waits : worst_line;
        else if (is_ram) worst_geo = (last_waits > worst_geo) ? last_waits : worst_geo;
        else worst_other = (last_waits > worst_other) ? last_waits : worst_other;
      end
      if (worst_line > 22 || worst_geo > 66 || worst_other > 1) begin
        fail($sformatf(
             "read wait states line %0d geometry %0d other %0d", worst_line, worst_geo, worst_other
             ));
      end
      if (long_waits < 100 || line_stretches < 20 || geo_stretches < 20) begin
        fail($sformatf(
             "too little contention: %0d long waits, %0d and %0d stretches",
             long_waits,
             line_stretches,
             geo_stretches
             ));
      end
      $display(
          "INFO tb_mbf_regs setup traffic: %0d line and %0d geometry stretches, worst read waits line %0d geometry %0d other %0d",
          line_stretches, geo_stretches, worst_line, worst_geo, worst_other);

      // A stretch starts with a sequencer read in the first access cycle. The
      // setup reads come ahead of the sequencer, so the read waits for that
      // one sequencer read and the 16 setup reads, and is granted in the
      // cycle after them (18 wait states, within the bound of 22).
      for (int b = 0; b < 2; b++) begin
        kick_bank  = 1'(b);
        kick_delay = 1;
        kick_line  = 1'b1;
        wait_kick();
        table_access(1'b0, 18'h10000 + 18'(b * 18'h8000) + 18'h10C, 0, 4'h0);
        if (last_waits != 18)
          fail($sformatf("line-table read after a stretch %0d wait states", last_waits));
        kick_geo = 1'b1;
        wait_kick();
        table_access(1'b0, 18'h20000 + 18'(b * 18'h1000) + 18'h38, 0, 4'h0);
        if (last_waits != 66)
          fail($sformatf("geometry read worst case %0d wait states", last_waits));
      end

      // During a storm the read first waits four cycles for the sequencer,
      // whose pause then meets a stretch that starts in the same cycle
      seq_storm = 1'b1;
      for (int b = 0; b < 2; b++) begin
        kick_bank  = 1'(b);
        kick_delay = STORM_KICK;
        kick_line  = 1'b1;
        wait_kick();
        table_access(1'b0, 18'h10000 + 18'(b * 18'h8000) + 18'h10C, 0, 4'h0);
        if (last_waits != 22)
          fail($sformatf("line-table read worst case %0d wait states", last_waits));
      end
      seq_storm = 1'b0;

      // Writes: word 0 of the walk entry waits out the 16 setup reads of the
      // stretch (within the bound of 20), other words take the port at once,
      // geometry waits for its stretch
      if (!table_write_allowed(TABLE_LINE, !model_active[TABLE_LINE]))
        fail("line-table shadow bank not writable");
      if (!table_write_allowed(TABLE_GEOM, !model_active[TABLE_GEOM]))
        fail("geometry shadow bank not writable");
      walk_index      = line_index_t'($urandom_range(0, 7));
      seq_index_fixed = 1'b1;
      seq_lt_index    = walk_index;
      kick_bank       = model_active[TABLE_LINE];
      kick_delay      = 0;
      kick_line       = 1'b1;
      wait_kick();
      table_access(1'b1,
                   18'h10000 + 18'(!model_active[TABLE_LINE] * 18'h8000) + 18'(walk_index * 128),
                   $urandom, 4'hF);
      if (last_waits != 16)
        fail($sformatf("walk-entry write during a stretch %0d wait states", last_waits));
      kick_line = 1'b1;
      wait_kick();
      table_access(
          1'b1, 18'h10000 + 18'(!model_active[TABLE_LINE] * 18'h8000) + 18'(walk_index * 128 + 8),
          $urandom, 4'hF);
      if (last_waits != 1)
        fail($sformatf("line-table write beside a stretch %0d wait states", last_waits));
      seq_index_fixed = 1'b0;
      kick_geo = 1'b1;
      wait_kick();
      table_access(1'b1, 18'h20000 + 18'(!model_active[TABLE_GEOM] * 18'h1000) + 18'h14, $urandom,
                   4'hF);
      if (last_waits != 64)
        fail($sformatf("geometry write worst case %0d wait states", last_waits));
      repeat (200) @(posedge clk);
      setup_traffic = 1'b0;
      repeat (4) @(posedge clk);
      if (stretch_errors != 0) fail("hardware stretches delayed");
    end

    $display("INFO tb_mbf_regs line reads %0d geometry reads %0d word-0 reads %0d stalls %0d",
             lt_checks, geo_checks, seq_checks, lt_stalls);
    $display("INFO tb_mbf_regs APB wait states 0:%0d 1:%0d 2:%0d 3:%0d 4+:%0d", wait_histogram[0],
             wait_histogram[1], wait_histogram[2], wait_histogram[3], wait_histogram[4]);
    if (wait_histogram[2] + wait_histogram[3] + wait_histogram[4] == 0) begin
      fail("no transfer waited for a busy memory port");
    end
    if (lt_checks < 100 || geo_checks < 100 || seq_checks < 50) fail("too few port reads");
    if (errors != 0) begin
      $display("FAIL tb_mbf_regs %0d errors", errors);
      $fatal(1, "tb_mbf_regs failed");
    end
    $display("PASS tb_mbf_regs");
    $finish;
  endtask

endmodule
/*verilator coverage_on*/
