// ============================================================================
// mbf_dma_pkg.sv : output DMA descriptor and queue formats
// ============================================================================

package mbf_dma_pkg;

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Output FIFO and packing
  // --------------------------------------------------------------------------
  localparam int DMA_FIFO_WORDS = 256;
  localparam int LANE_W = 32;
  localparam int WORD_LANES = AXI_DATA_W / LANE_W;
  localparam int CARRY_LANES = WORD_LANES - 1;
  localparam int LANE_COUNT_W = 3;
  localparam int TAP_LANES = NUM_TAP_CHANNELS * RING_SAMPLE_W / LANE_W;
  localparam int PACK_QUEUE_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Addressing
  // --------------------------------------------------------------------------
  localparam int WORD_COUNT_W = 16;
  localparam int SAMPLE_COUNT_W = 16;
  localparam int DESC_SEQ_W = 32;
  localparam int SLOT_W = 16;
  localparam int WORD_BYTE_BITS = $clog2(AXI_STRB_W);
  localparam int DESC_BYTE_BITS = $clog2(DESC_BYTES);
  localparam int BURST_BYTE_BITS = $clog2(AXI_BURST_BEATS * AXI_STRB_W);
  localparam int BURST_LEN_W = $clog2(AXI_BURST_BEATS) + 1;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Non-bufferable, so a write response means the data has reached memory
  localparam logic [3:0] AXI_CACHE_NONBUF = 4'b0010;

  // --------------------------------------------------------------------------
  // Descriptor, 16 bytes, little endian
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DESC_EMPTY       = 2'd0,
    DESC_IN_PROGRESS = 2'd1,
    DESC_COMPLETE    = 2'd2,
    DESC_DROPPED     = 2'd3
  } desc_state_e;

  typedef struct packed {
    logic [6:0]                reserved;
    out_mode_e                 out_mode;
    logic [BEAM_W-1:0]         beams_minus_one;
    logic [COMP_COUNT_W-1:0]   members_minus_one;
    line_flags_t               flags;
    drop_cause_e               cause;
    desc_state_e               state;
    line_index_t               index;
    logic [OVR_COUNT_W-1:0]    overrange_count;
    logic [SAMPLE_COUNT_W-1:0] samples;
    timestamp_t                timestamp;
    logic [DESC_SEQ_W-1:0]     seq;
  } desc_t;

  // Position in the descriptor and frame rings
  typedef struct packed {
    logic [DESC_SEQ_W-1:0] seq;
    logic [SLOT_W-1:0]     slot;
    logic [31:0]           offset;
  } desc_pos_t;

  // --------------------------------------------------------------------------
  // Write-channel commands and write-response bookkeeping
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WCMD_DESC    = 2'd0,
    WCMD_DATA    = 2'd1,
    WCMD_DISCARD = 2'd2
  } wcmd_kind_e;

  typedef struct packed {
    wcmd_kind_e            kind;
    logic [AXI_DATA_W-1:0] payload;
  } wcmd_t;

  typedef enum logic [1:0] {
    RESP_IPD   = 2'd0,
    RESP_DATA  = 2'd1,
    RESP_FINAL = 2'd2,
    RESP_BUSY  = 2'd3
  } resp_kind_e;

  // --------------------------------------------------------------------------
  // Line records and the response queue
  // --------------------------------------------------------------------------
  // One line record per tag, so a record is always free for a new line
  localparam int DMA_RECORDS = LINE_TAGS;
  localparam int REC_INDEX_W = $clog2(DMA_RECORDS);
  localparam int RESP_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int RESP_PTR_W = $clog2(RESP_DEPTH) + 1;
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING) + 1;

  typedef logic [REC_INDEX_W-1:0] rec_index_t;

  typedef struct packed {
    resp_kind_e  kind;
    rec_index_t  rec;
    drop_cause_e cause;
    line_flags_t flags;
  } resp_entry_t;

endpackage
