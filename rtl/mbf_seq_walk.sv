// ============================================================================
// mbf_seq_walk.sv : walk position and read-ahead of word 0
// ============================================================================

module mbf_seq_walk
  import mbf_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic        [LINE_INDEX_W:0]       i_frame_length,
    // Decision on the walk entry
    input  logic                               i_decide,
    input  logic                               i_restart,
    // Line-table word 0 of both banks, data two cycles after the grant
    output logic                               o_seq_lt_req,
    output line_index_t                        o_seq_lt_index,
    input  logic                               i_seq_lt_gnt,
    input  logic                               i_seq_yield,
    input  logic        [           1:0][63:0] i_seq_lt_rdata,
    input  logic                               i_seq_lt_written,
    input  line_index_t                        i_seq_lt_written_index,
    // Walk position
    input  logic                               i_walk_we,
    input  line_index_t                        i_walk_wdata,
    output line_index_t                        o_walk_pos,
    output line_index_t                        o_walk_next,
    // Word 0 of the walk entry
    output logic        [           1:0][63:0] o_word,
    output logic                               o_word_ready,
    output logic                               o_written_hit
);

  // --------------------------------------------------------------------------
  // Word 0 stream
  // --------------------------------------------------------------------------
  function automatic line_index_t following(line_index_t position,
                                            logic [LINE_INDEX_W:0] frame_length);
    if ((LINE_INDEX_W + 1)'(position) + 1'b1 >= frame_length) begin
      following = '0;
    end else begin
      following = position + 1'b1;
    end
  endfunction

  localparam int STREAM_WORDS = 2;

  line_index_t                                walk_r;
  line_index_t                                walk_nxt;
  line_index_t                                walk_ahead;
  line_index_t                                restart_position;
  line_index_t                                restart_second;
  logic        [STREAM_WORDS-1:0]             buffer_valid_r;
  line_index_t [STREAM_WORDS-1:0]             buffer_index_r;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] buffer_word_r;
  logic        [STREAM_WORDS-1:0]             flight_valid_r;
  line_index_t [STREAM_WORDS-1:0]             flight_index_r;
  line_index_t                                fetch_r;
  logic        [STREAM_WORDS-1:0]             restart_valid_r;
  line_index_t [STREAM_WORDS-1:0]             restart_index_r;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] restart_word_r;
  logic                                       arrival;
  logic                                       written_hit;
  logic                                       head_valid;
  line_index_t                                head_index;
  logic        [             2:0]             owned;
  logic                                       stream_flush;
  logic                                       frame_changed;
  logic        [  LINE_INDEX_W:0]             frame_length_r;
  logic                                       fetch;
  line_index_t                                fetch_index;
  logic        [             1:0][63:0]       walk_word;
  logic                                       word_ready;
  line_index_t [STREAM_WORDS-1:0]             restart_target;
  logic        [STREAM_WORDS-1:0]             restart_kept;
  logic        [STREAM_WORDS-1:0]             restart_ready;
  logic        [STREAM_WORDS-1:0][ 1:0][63:0] restart_word;
  logic                                       restart_first_ready;
  logic                                       restart_second_ready;

  // The word of the walk entry arrives two cycles after its read, so the
  // sequencer keeps a stream of the next two entries of the walk, read or
  // in flight, and reads the entry after them as it decides. Read addresses
  // never depend on read data. A restart needs the words of next(0) and
  // next(next(0)), which are kept from the last decisions made there until a
  // write to word 0 of their entry is reported.
  assign walk_ahead       = following(walk_r, i_frame_length);
  assign restart_position = following('0, i_frame_length);
  assign restart_second   = following(restart_position, i_frame_length);
  assign restart_target   = {restart_second, restart_position};

  // Stream head
  assign arrival          = flight_valid_r[STREAM_WORDS-1];

  always_comb begin
    written_hit = 1'b0;
    for (int w = 0; w < STREAM_WORDS; w++) begin
      if (buffer_valid_r[w] && (buffer_index_r[w] == i_seq_lt_written_index)) begin
        written_hit = i_seq_lt_written;
      end
    end
  end

  assign head_valid = buffer_valid_r[0] || arrival;
  assign head_index = buffer_valid_r[0] ? buffer_index_r[0] : flight_index_r[STREAM_WORDS-1];
  assign walk_word = buffer_valid_r[0] ? buffer_word_r[0] : i_seq_lt_rdata;

  // A held word older than a write to its entry, a new frame length or a
  // head that is not the walk entry empties the stream, which then reads
  // again from the walk position.
  assign frame_changed = (i_frame_length != frame_length_r);
  assign stream_flush = written_hit || frame_changed || (head_valid && (head_index != walk_r));
  assign word_ready = head_valid && !stream_flush;

  always_comb begin
    owned = '0;
    for (int w = 0; w < STREAM_WORDS; w++) begin
      owned = owned + 3'(buffer_valid_r[w]) + 3'(flight_valid_r[w]);
    end
  end

  // Restart targets, also from a decision made there now
  for (genvar w = 0; w < STREAM_WORDS; w++) begin : g_restart
    assign restart_kept[w] = restart_valid_r[w]
        && (restart_index_r[w] == restart_target[w])
        && !(i_seq_lt_written && (i_seq_lt_written_index == restart_target[w]));
    assign restart_ready[w] = (walk_r == restart_target[w]) || restart_kept[w];
    assign restart_word[w] = (walk_r == restart_target[w]) ? walk_word : restart_word_r[w];
  end

  assign restart_first_ready = restart_ready[0];
  assign restart_second_ready = restart_ready[0] && restart_ready[1];

  // Read ahead
  assign fetch = i_decide || (!i_seq_yield && (stream_flush || (owned < 3'(STREAM_WORDS))));
  assign fetch_index = stream_flush ? walk_r : fetch_r;
  assign o_seq_lt_req = fetch;
  assign o_seq_lt_index = fetch_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_valid_r  <= '0;
      buffer_index_r  <= '0;
      flight_valid_r  <= '0;
      flight_index_r  <= '0;
      fetch_r         <= '0;
      restart_valid_r <= '0;
      restart_index_r <= '0;
    end else if (i_walk_we) begin
      buffer_valid_r  <= '0;
      flight_valid_r  <= '0;
      fetch_r         <= i_walk_wdata;
      restart_valid_r <= '0;
    end else begin
      // In flight
      flight_valid_r[0] <= fetch && i_seq_lt_gnt && !(i_decide && i_restart);
      flight_index_r[0] <= fetch_index;
      flight_valid_r[1] <= flight_valid_r[0] && !stream_flush && !(i_decide && i_restart);
      flight_index_r[1] <= flight_index_r[0];
      if (fetch && i_seq_lt_gnt) begin
        fetch_r <= following(fetch_index, i_frame_length);
      end else begin
        fetch_r <= fetch_index;
      end

      // Held words, oldest first
      if (stream_flush) begin
        buffer_valid_r <= '0;
      end else if (i_decide && i_restart) begin
        buffer_valid_r[0] <= restart_first_ready;
        buffer_index_r[0] <= restart_position;
        buffer_valid_r[1] <= restart_second_ready;
        buffer_index_r[1] <= restart_second;
        if (!restart_first_ready) begin
          fetch_r <= restart_position;
        end else if (!restart_second_ready) begin
          fetch_r <= restart_second;
        end else begin
          fetch_r <= following(restart_second, i_frame_length);
        end
      end else if (buffer_valid_r[0]) begin
        if (i_decide) begin
          buffer_valid_r[0] <= buffer_valid_r[1] || arrival;
          buffer_index_r[0] <= buffer_valid_r[1] ? buffer_index_r[1] : flight_index_r[1];
          buffer_valid_r[1] <= buffer_valid_r[1] && arrival;
          buffer_index_r[1] <= flight_index_r[1];
        end else if (arrival) begin
          buffer_valid_r[1] <= 1'b1;
          buffer_index_r[1] <= flight_index_r[1];
        end
      end else begin
        buffer_valid_r[0] <= arrival && !i_decide;
        buffer_index_r[0] <= flight_index_r[1];
      end

      // Restart targets
      for (int w = 0; w < STREAM_WORDS; w++) begin
        if (i_decide && (walk_r == restart_target[w])) begin
          restart_valid_r[w] <= 1'b1;
          restart_index_r[w] <= walk_r;
        end else if (i_seq_lt_written && (i_seq_lt_written_index == restart_index_r[w])) begin
          restart_valid_r[w] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_length_r <= '0;
    end else begin
      frame_length_r <= i_frame_length;
    end
  end

  // Word storage needs no reset, the valid bits guard it
  always_ff @(posedge i_clk) begin
    if (!stream_flush) begin
      if (i_decide && i_restart) begin
        buffer_word_r[0] <= restart_word[0];
        buffer_word_r[1] <= restart_word[1];
      end else if (buffer_valid_r[0]) begin
        if (i_decide) begin
          buffer_word_r[0] <= buffer_valid_r[1] ? buffer_word_r[1] : i_seq_lt_rdata;
        end
        if (arrival) begin
          buffer_word_r[1] <= i_seq_lt_rdata;
        end
      end else begin
        buffer_word_r[0] <= i_seq_lt_rdata;
      end
    end
    for (int w = 0; w < STREAM_WORDS; w++) begin
      if (i_decide && (walk_r == restart_target[w])) begin
        restart_word_r[w] <= walk_word;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk position
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
    end else if (i_walk_we) begin
      walk_r <= i_walk_wdata;
    end else if (i_decide) begin
      walk_r <= walk_nxt;
    end
  end

  assign walk_nxt      = i_restart ? restart_position : walk_ahead;

  assign o_walk_pos    = walk_r;
  assign o_walk_next   = walk_nxt;
  assign o_word        = walk_word;
  assign o_word_ready  = word_ready;
  assign o_written_hit = written_hit;

endmodule
