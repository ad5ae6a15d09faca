// ============================================================================
// mbf_apod_pkg.sv : aperture engine sizes and job tags
// ============================================================================

package mbf_apod_pkg;

  import mbf_pkg::*;

  // --------------------------------------------------------------------------
  // Lanes, slots and zones
  // --------------------------------------------------------------------------
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int SLOTS = NUM_CHANNELS / LANES;
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int ZONE_W = 4;
  localparam int ZONE_INDEX_W = 13;
  localparam int BOUND_W = 2 * ZONE_INDEX_W;
  localparam int BOUND_WORD_W = NUM_BEAMS * BOUND_W;
  localparam int SIN_W = 13;
  localparam int OFFSET_W = 23;
  localparam int STEP_W = 22;
  localparam int SLOT_COUNT_W = LANE_W + 1;
  localparam int LANDED_W = SLOT_W + 2;
  localparam int RECIP_W = 28;
  localparam int GATE_W = 26;
  localparam int GATE_WORD_W = NUM_BEAMS * GATE_W;
  localparam int STORE_DEPTH = 2 << SLOT_W;

  // --------------------------------------------------------------------------
  // Lateral distance
  // --------------------------------------------------------------------------
  localparam int DIFF_W = SPOS_W + 1;
  localparam int DIFF_SHIFT = 6;
  localparam int DIFF_KEEP_W = DIFF_W - DIFF_SHIFT;
  localparam int DIR_SHIFT = 5;
  localparam int DIR_KEEP_W = DIR_W - DIR_SHIFT;
  localparam int CROSS_W = DIFF_KEEP_W + DIR_KEEP_W + 1;
  localparam int DIFF_LOW_W = 11;
  localparam int DIFF_HIGH_W = DIFF_KEEP_W - DIFF_LOW_W;
  localparam int DIR_LOW_W = 10;
  localparam int DIR_HIGH_W = DIR_KEEP_W - DIR_LOW_W;
  localparam int PIECE_W = DIFF_HIGH_W + DIR_LOW_W + 2;
  localparam int LATERAL_SHIFT = 18;
  localparam int LATERAL_W = 22;
  localparam int KEPT_W = CROSS_W - LATERAL_SHIFT;
  localparam int SCALED_W = LATERAL_W + FNUM_W;

  localparam logic [GATE_W-1:0] GATE_OFF = '1;

  // --------------------------------------------------------------------------
  // Zone jobs
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DEST_STAGE   = 2'd0,
    DEST_SHADOW0 = 2'd1,
    DEST_SHADOW1 = 2'd2
  } dest_e;

  typedef struct packed {
    dest_e             dest;
    logic [SLOT_W-1:0] slot;
    logic              epoch;
  } job_tag_t;

  localparam int TAG_W = $bits(job_tag_t);

  typedef apod_weight_t [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] weight_set_t;
  typedef logic [NUM_CHANNELS-1:0][NUM_BEAMS-1:0] pair_flags_t;

endpackage
