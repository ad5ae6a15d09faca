// ============================================================================
// mbf_tb_pkg.sv : testbench types, register map and formats
// ============================================================================

package mbf_tb_pkg;

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  localparam real CLK_PERIOD_NS = 15.625;
  localparam real SAMPLE_RATE_HZ = 64.0e6;

  // --------------------------------------------------------------------------
  // Line timing, cycles
  // --------------------------------------------------------------------------
  // A line is set up TIMING_SETUP cycles after it leaves the firing queue and
  // loses at most TIMING_SWITCH cycles at the switch. Its first output sample
  // waits at most TIMING_LOAD cycles for its newest sample.
  localparam int TIMING_SETUP = 126;
  localparam int TIMING_SWITCH = 16;
  localparam int TIMING_LOAD = 31;
  localparam int TIMING_MIN_INTERVAL = 1 + TIMING_SETUP + TIMING_SWITCH + 1;

  function automatic longint min_interval(int length);
    return (length + TIMING_SWITCH > TIMING_MIN_INTERVAL) ? longint'(length + TIMING_SWITCH)
                                                          : longint'(TIMING_MIN_INTERVAL);
  endfunction

  // --------------------------------------------------------------------------
  // Error count
  // --------------------------------------------------------------------------
  // Every checker reports through here, so a test cannot print PASS after an
  // assertion or model check has failed. A flood of errors ends the run.
  int unsigned error_count = 0;
  string report_name = "";
  bit fail_reported = 1'b0;

  localparam int unsigned ERROR_LIMIT = 200;

  // The bodies sit in static methods. A class method is compiled once, but
  // a package function is copied into each of its callers, so the
  // functions below only pass the call on.
  class report_c;
    // The first failure is reported as the test result, since some
    // simulators stop at the first error.
    static function void report_fail(string reason);
      if (fail_reported) return;
      fail_reported = 1'b1;
      $display("FAIL %s %s", report_name, reason);
    endfunction

    static function void tb_error(string text);
      error_count++;
      report_fail(text);
      $error("%s", text);
      if (error_count >= ERROR_LIMIT) $fatal(1, "stopping after %0d checker errors", error_count);
    endfunction
  endclass

  function automatic void report_fail(string reason);
    report_c::report_fail(reason);
  endfunction

  function automatic void tb_error(string text);
    report_c::tb_error(text);
  endfunction

  // --------------------------------------------------------------------------
  // Control and status registers
  // --------------------------------------------------------------------------
  // Offsets and fields follow the register header. They are kept here alone,
  // so a change of the map touches this section only.
  localparam logic [APB_ADDR_W-1:0] REG_ID = 18'h00000;
  localparam logic [APB_ADDR_W-1:0] REG_FEATURES = 18'h00004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 18'h00008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 18'h0000C;
  localparam logic [APB_ADDR_W-1:0] REG_EVENTS = 18'h00010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 18'h00014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_PENDING = 18'h00018;
  localparam logic [APB_ADDR_W-1:0] REG_SWAP = 18'h00020;
  localparam logic [APB_ADDR_W-1:0] REG_BANKS = 18'h00024;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_LENGTH = 18'h00028;
  localparam logic [APB_ADDR_W-1:0] REG_WALK_POS = 18'h0002C;
  localparam logic [APB_ADDR_W-1:0] REG_COND = 18'h00030;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE = 18'h00040;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_STRIDE = 18'h00044;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_COUNT = 18'h00048;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE = 18'h0004C;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_COUNT = 18'h00050;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT = 18'h00054;
  localparam logic [APB_ADDR_W-1:0] REG_SAMPLE_COUNT = 18'h00058;
  localparam logic [APB_ADDR_W-1:0] REG_DEAD_MASK_LO = 18'h00060;
  localparam logic [APB_ADDR_W-1:0] REG_DEAD_MASK_HI = 18'h00064;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_MAP = 18'h00100;

  localparam logic [31:0] ID_VALUE = 32'h4D42_4601;
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int SWAP_AT_LINE_LSB = 0;
  localparam int SWAP_AT_FRAME_LSB = 4;
  localparam int RESET_ACTIVE_BANK = 0;
  localparam int LANE_MAP_PER_WORD = 4;
  localparam int LANE_MAP_FIELD_W = 8;
  localparam logic [63:0] DEAD_MASK_WRITABLE = {64{1'b1}} >> (64 - NUM_CHANNELS);
  localparam logic [31:0] LANE_MAP_WRITABLE = {LANE_MAP_PER_WORD{8'((1 << CHANNEL_W) - 1)}};
  localparam int APERTURE_START = (NUM_ELEMENTS - NUM_CHANNELS) / 2;
  localparam int APERTURE_LAST = NUM_ELEMENTS - NUM_CHANNELS;
  localparam int EVENT_LINE_DONE = 0;
  localparam int EVENT_DESC_ERROR = 11;
  localparam int EVENT_EARLY_TRIGGER = 12;
  localparam int EVENT_TRIGGER_LOST = 13;
  localparam int EVENT_OVERRANGE = 14;
  localparam int EVENT_FILTER_SATURATED = 15;
  localparam int EVENT_COMPOUND_SATURATED = 16;
  localparam int EVENT_SWAP_DONE = 17;
  localparam int EVENT_RESTART_SKIPPED = 18;
  localparam logic [31:0] EVENT_ALL = 32'h0007_FFFF;

  // Drop cause n sets event bit n
  function automatic int event_bit(drop_cause_e cause);
    return int'(cause);
  endfunction

  function automatic logic [31:0] features_value(bit has_compound, bit has_tap, bit has_wave_tx);
    return 32'(NUM_CHANNELS) | (32'(NUM_ELEMENTS) << 8) | (32'(NUM_BEAMS) << 16) |
        (32'(has_compound) << 24) | (32'(has_tap) << 25) | (32'(has_wave_tx) << 26);
  endfunction

  // Access types of the register table
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    string                 name;
    logic [APB_ADDR_W-1:0] addr;
    access_e access;
    logic [APB_DATA_W-1:0] reset_value;
    logic [APB_DATA_W-1:0] writable_mask;
    logic [APB_DATA_W-1:0] check_mask;
    bit                    disabled_only;
  } reg_spec_t;

  // Register table for the reset and access test. Bits outside check_mask
  // (the free-running sample counter) are not compared. Writes to read-only
  // registers return PSLVERR, and so do writes to disabled-only registers
  // while the block is enabled.
  function automatic void get_reg_table(ref reg_spec_t specs[$], input logic [31:0] features);
    specs.delete();
    specs.push_back('{"ID", REG_ID, ACCESS_RO, ID_VALUE, 32'h0, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"FEATURES", REG_FEATURES, ACCESS_RO, features, 32'h0, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"CTRL", REG_CTRL, ACCESS_RW, 32'h0, 32'h1, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"STATUS", REG_STATUS, ACCESS_RO, 32'h0, 32'h0, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"EVENTS", REG_EVENTS, ACCESS_W1C, 32'h0, 32'h0, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 32'h0, EVENT_ALL, 32'hFFFF_FFFF, 1'b0
                    });
    specs.push_back('{"IRQ_PENDING", REG_IRQ_PENDING, ACCESS_RO, 32'h0, 32'h0, 32'hFFFF_FFFF, 1'b0
                    });
    specs.push_back('{"BANKS", REG_BANKS, ACCESS_RO, 32'h0, 32'h0, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"FRAME_LEN", REG_FRAME_LENGTH, ACCESS_RW, 32'h1, 32'h1FF, 32'hFFFF_FFFF, 1'b1
                    });
    specs.push_back('{"WALK_POS", REG_WALK_POS, ACCESS_RW, 32'h0, 32'hFF, 32'hFFFF_FFFF, 1'b1});
    specs.push_back('{"COND", REG_COND, ACCESS_RW, 32'h100, 32'h10F, 32'hFFFF_FFFF, 1'b0});
    specs.push_back('{"RING_BASE", REG_RING_BASE, ACCESS_RW, 32'h0, 32'hFFFF_FF00, 32'hFFFF_FFFF,
                    1'b1});
    specs.push_back('{"SLOT_STRIDE", REG_SLOT_STRIDE, ACCESS_RW, 32'h0, 32'hFFFF_FF00,
                    32'hFFFF_FFFF, 1'b1});
    specs.push_back('{"SLOT_COUNT", REG_SLOT_COUNT, ACCESS_RW, 32'h1, 32'hFFFF, 32'hFFFF_FFFF, 1'b1
                    });
    specs.push_back('{"DESC_BASE", REG_DESC_BASE, ACCESS_RW, 32'h0, 32'hFFFF_FFF0, 32'hFFFF_FFFF,
                    1'b1});
    specs.push_back('{"LINE_COUNT", REG_LINE_COUNT, ACCESS_RW, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                    1'b0});
    specs.push_back('{"DROP_COUNT", REG_DROP_COUNT, ACCESS_RW, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                    1'b0});
    specs.push_back('{"SAMPLE_COUNT", REG_SAMPLE_COUNT, ACCESS_RO, 32'h0, 32'h0, 32'h0, 1'b0});
    specs.push_back('{"DEAD_LO", REG_DEAD_MASK_LO, ACCESS_RW, 32'h0, DEAD_MASK_WRITABLE[31:0],
                    32'hFFFF_FFFF, 1'b1});
    specs.push_back('{"DEAD_HI", REG_DEAD_MASK_HI, ACCESS_RW, 32'h0, DEAD_MASK_WRITABLE[63:32],
                    32'hFFFF_FFFF, 1'b1});
    for (int word = 0; word < NUM_CHANNELS / LANE_MAP_PER_WORD; word++) begin
      logic [31:0] identity = '0;
      for (int k = 0; k < LANE_MAP_PER_WORD; k++) begin
        identity[k*LANE_MAP_FIELD_W+:LANE_MAP_FIELD_W] = LANE_MAP_FIELD_W'(word * 4 + k);
      end
      specs.push_back('{$sformatf("LANE_MAP%0d", word), REG_LANE_MAP + APB_ADDR_W'(4 * word),
                      ACCESS_RW, identity, LANE_MAP_WRITABLE, 32'hFFFF_FFFF, 1'b1});
    end
  endfunction

  // Addresses inside the register block that no register decodes
  localparam logic [APB_ADDR_W-1:0] UNMAPPED_ADDRS[4] = '{
      18'h0001C,
      18'h00034,
      18'h00140,
      18'h00FFC
  };

  // --------------------------------------------------------------------------
  // Table address map
  // --------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] LINE_TABLE_BASE = 18'h10000;
  localparam logic [APB_ADDR_W-1:0] LINE_TABLE_BANK_STRIDE = 18'h08000;
  localparam int LINE_ENTRY_BYTES = 128;
  localparam logic [APB_ADDR_W-1:0] GEOM_TABLE_BASE = 18'h20000;
  localparam logic [APB_ADDR_W-1:0] GEOM_TABLE_BANK_STRIDE = 18'h01000;
  localparam int GEOM_ELEMENT_OFFSET = 'h10;
  localparam int GEOM_ELEMENT_BYTES = 16;
  localparam logic [APB_ADDR_W-1:0] APOD_TABLE_BASE = 18'h22000;
  localparam logic [APB_ADDR_W-1:0] APOD_TABLE_BANK_STRIDE = 18'h00200;
  localparam logic [APB_ADDR_W-1:0] FILT_TABLE_BASE = 18'h24000;
  localparam logic [APB_ADDR_W-1:0] FILT_TABLE_BANK_STRIDE = 18'h00800;
  localparam int FILT_FIR_OFFSET = 'h000;
  localparam int FILT_GAIN_OFFSET = 'h080;
  localparam int FILT_GAIN_SHIFT_OFFSET = 'h180;
  localparam int FILT_NCO_OFFSET = 'h200;
  localparam int FILT_NCO_PROFILE_STRIDE = 'h80;
  localparam int FILT_NCO_SEGMENT_STRIDE = 'h10;

  function automatic logic [APB_ADDR_W-1:0] line_word_addr(int bank, int index, int word32);
    return LINE_TABLE_BASE + APB_ADDR_W'(bank) * LINE_TABLE_BANK_STRIDE +
        APB_ADDR_W'(index * LINE_ENTRY_BYTES + word32 * 4);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] geom_element_addr(int bank, int element);
    return GEOM_TABLE_BASE + APB_ADDR_W'(bank) * GEOM_TABLE_BANK_STRIDE +
        APB_ADDR_W'(GEOM_ELEMENT_OFFSET + element * GEOM_ELEMENT_BYTES);
  endfunction

  // --------------------------------------------------------------------------
  // Line-specs entry encoding
  // --------------------------------------------------------------------------
  // Bit positions of the 64-bit words as software writes them
  function automatic line_words_t encode_line_entry(line_entry_t entry);
    line_words_t words = '0;
    words[0][0]     = entry.valid;
    words[0][8:1]   = entry.tx_desc;
    words[0][10:9]  = entry.tx_model;
    words[0][12:11] = entry.beams_minus_one;
    words[0][16:13] = entry.decim_minus_one;
    words[0][17]    = entry.out_mode;
    words[0][21:18] = entry.comp_members_minus_one;
    words[0][25:22] = entry.comp_member;
    words[0][33:26] = entry.comp_weight;
    words[0][49:34] = entry.length;
    words[0][63:50] = entry.depth_step;
    words[1][15:0]  = entry.start_sample;
    words[1][23:16] = entry.aperture_start;
    words[1][31:24] = entry.f_number;
    words[1][43:32] = entry.accept_cos;
    for (int t = 0; t < NUM_TAP_CHANNELS; t++) begin
      words[2][t*8+:CHANNEL_W] = entry.tap_channels[t];
    end
    words[2][55:32] = entry.tx_offset;
    words[3][24:0]  = entry.tx_direction.sin_v;
    words[3][56:32] = entry.tx_direction.cos_v;
    words[4][23:0]  = entry.tx_source.x;
    words[4][55:32] = entry.tx_source.z;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      words[5+2*b][23:0]  = entry.beam[b].origin.x;
      words[5+2*b][55:32] = entry.beam[b].origin.z;
      words[5+2*b][25:24] = entry.beam[b].nco_profile;
      words[6+2*b][24:0]  = entry.beam[b].direction.sin_v;
      words[6+2*b][56:32] = entry.beam[b].direction.cos_v;
    end
    return words;
  endfunction

  // Word 0 fields, as the sequencer decides on them
  function automatic line_entry_t decode_line_word0(logic [63:0] word);
    line_entry_t entry = '0;
    entry.valid                  = word[0];
    entry.tx_desc                = word[8:1];
    entry.tx_model               = tx_model_e'(word[10:9]);
    entry.beams_minus_one        = word[12:11];
    entry.decim_minus_one        = word[16:13];
    entry.out_mode               = out_mode_e'(word[17]);
    entry.comp_members_minus_one = word[21:18];
    entry.comp_member            = word[25:22];
    entry.comp_weight            = word[33:26];
    entry.length                 = word[49:34];
    entry.depth_step             = word[63:50];
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // Field encodings of the datapath
  // --------------------------------------------------------------------------
  localparam real COORD_LSB_M = 1.0e-6 / 64.0;
  localparam int DEPTH_STEP_HALF = 'h2000;
  localparam int FNUM_FRAC = 4;
  localparam int APOD_FULL_SCALE = 'hFFF;
  localparam int GAIN_UNITY = 'h1000;

  function automatic coord_t metres_to_coord(real metres);
    return coord_t'($rtoi(metres / COORD_LSB_M + ((metres >= 0.0) ? 0.5 : -0.5)));
  endfunction

  function automatic dir_t real_to_dir(real value);
    real scaled = value * real'(longint'(1) << DIR_FRAC);
    return dir_t'($rtoi(scaled + ((scaled >= 0.0) ? 0.5 : -0.5)));
  endfunction

  function automatic normal_t real_to_normal(real value);
    real scaled = value * real'(longint'(1) << NORMAL_FRAC);
    return normal_t'($rtoi(scaled + ((scaled >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // Samples per specs unit of position, fs / (c * 64e6), with SCALE_FRAC bits
  function automatic scale_t geometry_scale(real sound_speed);
    real per_unit = SAMPLE_RATE_HZ / sound_speed * COORD_LSB_M;
    return scale_t'(longint'(per_unit * real'(longint'(1) << SCALE_FRAC) + 0.5));
  endfunction

  // One sample-distance unit (c/fs) in metres
  function automatic real sample_distance_m(real sound_speed);
    return sound_speed / SAMPLE_RATE_HZ;
  endfunction

  function automatic logic [NCO_FREQ_W-1:0] nco_freq_word(real frequency_hz);
    return NCO_FREQ_W'(longint'(frequency_hz / SAMPLE_RATE_HZ * real'(longint'(1) << NCO_PHASE_W) +
                                0.5));
  endfunction

  // --------------------------------------------------------------------------
  // Line descriptor
  // --------------------------------------------------------------------------
  // Layout of the 16-byte descriptor as the DMA writes it
  localparam int DESC_SEQ_LSB = 0;
  localparam int DESC_SEQ_W = 32;
  localparam int DESC_TIMESTAMP_LSB = 32;
  localparam int DESC_COUNT_LSB = 64;
  localparam int DESC_OVR_COUNT_LSB = 80;
  localparam int DESC_INDEX_LSB = 96;
  localparam int DESC_STATE_LSB = 104;
  localparam int DESC_STATE_W = 2;
  localparam int DESC_CAUSE_LSB = 106;
  localparam int DESC_FLAGS_LSB = 110;
  localparam int DESC_MEMBERS_LSB = 114;
  localparam int DESC_BEAMS_LSB = 118;
  localparam int DESC_MODE_LSB = 120;
  localparam int DESC_RESERVED_LSB = 121;

  typedef enum logic [DESC_STATE_W-1:0] {
    DESC_EMPTY       = 2'd0,
    DESC_IN_PROGRESS = 2'd1,
    DESC_COMPLETE    = 2'd2,
    DESC_DROPPED     = 2'd3
  } desc_state_e;

  typedef logic [DESC_SEQ_W-1:0] desc_seq_t;

  typedef struct {
    desc_seq_t   seq;
    line_index_t index;
    desc_state_e state;
    drop_cause_e cause;
    timestamp_t  timestamp;
    int unsigned sample_count;
    int unsigned overrange_count;
    line_flags_t flags;
    int unsigned members;
    int unsigned beams;
    out_mode_e   out_mode;
    logic [6:0]  reserved;
  } descriptor_t;

  function automatic descriptor_t decode_descriptor(logic [127:0] raw);
    descriptor_t desc;
    desc.seq             = raw[DESC_SEQ_LSB+:DESC_SEQ_W];
    desc.timestamp       = raw[DESC_TIMESTAMP_LSB+:TIME_W];
    desc.sample_count    = raw[DESC_COUNT_LSB+:16];
    desc.overrange_count = raw[DESC_OVR_COUNT_LSB+:16];
    desc.index           = raw[DESC_INDEX_LSB+:LINE_INDEX_W];
    desc.state           = desc_state_e'(raw[DESC_STATE_LSB+:DESC_STATE_W]);
    desc.cause           = drop_cause_e'(raw[DESC_CAUSE_LSB+:4]);
    desc.flags           = raw[DESC_FLAGS_LSB+:4];
    desc.members         = int'(raw[DESC_MEMBERS_LSB+:4]) + 1;
    desc.beams           = int'(raw[DESC_BEAMS_LSB+:2]) + 1;
    desc.out_mode        = out_mode_e'(raw[DESC_MODE_LSB]);
    desc.reserved        = raw[DESC_RESERVED_LSB+:7];
    return desc;
  endfunction

  function automatic logic [127:0] encode_descriptor(descriptor_t desc);
    logic [127:0] raw = '0;
    raw[DESC_SEQ_LSB+:DESC_SEQ_W]     = desc.seq;
    raw[DESC_TIMESTAMP_LSB+:TIME_W]   = desc.timestamp;
    raw[DESC_COUNT_LSB+:16]           = 16'(desc.sample_count);
    raw[DESC_OVR_COUNT_LSB+:16]       = 16'(desc.overrange_count);
    raw[DESC_INDEX_LSB+:LINE_INDEX_W] = desc.index;
    raw[DESC_STATE_LSB+:DESC_STATE_W] = desc.state;
    raw[DESC_CAUSE_LSB+:4]            = desc.cause;
    raw[DESC_FLAGS_LSB+:4]            = desc.flags;
    raw[DESC_MEMBERS_LSB+:4]          = 4'(desc.members - 1);
    raw[DESC_BEAMS_LSB+:2]            = 2'(desc.beams - 1);
    raw[DESC_MODE_LSB]                = desc.out_mode;
    return raw;
  endfunction

  function automatic string descriptor_text(descriptor_t desc);
    return $sformatf(
        "seq=%0d index=%0d state=%s cause=%s ts=%0d count=%0d ovr=%0d beams=%0d",
        desc.seq,
        desc.index,
        desc.state.name(),
        desc.cause.name(),
        desc.timestamp,
        desc.sample_count,
        desc.overrange_count,
        desc.beams
    );
  endfunction

  // Bytes of one output sample in a slot
  function automatic int sample_bytes(out_mode_e mode, int beams);
    return (mode == OUT_TAP) ? NUM_TAP_CHANNELS * 2 : beams * 4;
  endfunction

  function automatic int line_beats(out_mode_e mode, int beams, int samples);
    int bytes = sample_bytes(mode, beams) * samples;
    return (bytes + AXI_STRB_W - 1) / AXI_STRB_W;
  endfunction

  // --------------------------------------------------------------------------
  // AXI write log
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned       cycle;
    int unsigned           burst;
    int unsigned           beat;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    error;
  } axi_write_t;

  class axi_image_c;
    logic [7:0] bytes[logic [AXI_ADDR_W-1:0]];
    axi_write_t writes[$];

    function void write_beat(axi_write_t entry);
      writes.push_back(entry);
      if (entry.error) return;
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if (entry.strb[i]) bytes[entry.addr+AXI_ADDR_W'(i)] = entry.data[8*i+:8];
      end
    endfunction

    function logic [7:0] read_byte(logic [AXI_ADDR_W-1:0] addr);
      return bytes.exists(addr) ? bytes[addr] : 8'h00;
    endfunction

    function logic [127:0] read_16(logic [AXI_ADDR_W-1:0] addr);
      logic [127:0] value;
      for (int i = 0; i < 16; i++) value[8*i+:8] = read_byte(addr + AXI_ADDR_W'(i));
      return value;
    endfunction

    function void clear();
      bytes.delete();
      writes.delete();
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Scan walk model
  // --------------------------------------------------------------------------
  typedef struct {
    bit          accepted;
    drop_cause_e cause;
    line_index_t index;
  } walk_result_t;

  // Expected decision of the sequencer for each trigger, from the entries'
  // valid bits and expected transmit descriptors
  class walk_model_c;
    bit       entry_valid       [LINE_ENTRIES];
    tx_desc_t entry_desc        [LINE_ENTRIES];
    bit       entry_config_error[LINE_ENTRIES];
    int       frame_length                      = 1;
    int       position                          = 0;

    function void set_entry(int index, bit valid, tx_desc_t desc, bit config_error = 1'b0);
      entry_valid[index] = valid;
      entry_desc[index] = desc;
      entry_config_error[index] = config_error;
    endfunction

    function bit config_fails(int index);
      return !entry_valid[index] || entry_config_error[index];
    endfunction

    function int next_position(int index);
      return (index + 1 >= frame_length) ? 0 : index + 1;
    endfunction

    // Decision rules in order: restart, sequence, recurring entry 0, config
    function walk_result_t trigger(tx_desc_t desc);
      walk_result_t result;
      int           current = position;
      result.index = line_index_t'(current);
      result.accepted = 1'b0;
      result.cause = DROP_NONE;

      if (current != 0 && desc == entry_desc[0] && entry_desc[current] != entry_desc[0]) begin
        result.index = '0;
        if (config_fails(0)) result.cause = DROP_CONFIG;
        current = 0;
      end else if (desc != entry_desc[current]) begin
        result.cause = DROP_SEQUENCE;
      end else if (current != 0 && entry_desc[current] == entry_desc[0]) begin
        result.cause = DROP_CONFIG;
      end else if (config_fails(current)) begin
        result.cause = DROP_CONFIG;
      end

      result.accepted = (result.cause == DROP_NONE);
      position = next_position(current);
      return result;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Expected line record for the scoreboard
  // --------------------------------------------------------------------------
  typedef struct {
    bit          complete;
    drop_cause_e cause;
    bit          check_index;
    line_index_t index;
    out_mode_e   mode;
    int          beams;
    int          samples;
    int          members;
    int          rejects;
    longint      trigger_sample;
    bit          token_fields;
  } expected_line_t;

  // One trigger sent while enabled, with the walk's decision and the entry
  // it was decided on. force_cause is a drop that the design reports further
  // down, such as an ADC gap or an AXI error. A trigger in a valid gap is
  // stamped with the first sample after the gap, which is its sample here.
  // token_fields marks a line dropped at setup, whose descriptor has the
  // fields of a drop token.
  typedef struct {
    longint sample;
    walk_result_t   result;
    line_entry_t    entry;
    drop_cause_e    force_cause;
    bit             token_fields;
  } trigger_record_t;

  function automatic bit is_busy(descriptor_t desc);
    return desc.state == DESC_DROPPED && desc.cause == DROP_BUSY;
  endfunction

endpackage
