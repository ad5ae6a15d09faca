// ============================================================================
// mbf_seq_pkg.sv : types shared by the sequencer modules
// ============================================================================

package mbf_seq_pkg;
  import mbf_pkg::*;

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    tx_desc_t               desc;
    timestamp_t             timestamp;
    logic [GAP_COUNT_W-1:0] gaps;
  } trigger_t;

  // Undecided triggers recorded behind an intake entry
  typedef struct packed {
    logic [REJECT_COUNT_W-1:0] count;
    timestamp_t                timestamp;
  } overflow_t;

  // BUSY run: count and first trigger
  typedef struct packed {
    logic [REJECT_COUNT_W-1:0] count;
    timestamp_t                timestamp;
    line_index_t               index;
    logic [GAP_COUNT_W-1:0]    gaps;
  } run_t;

endpackage
