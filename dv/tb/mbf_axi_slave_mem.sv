// ============================================================================
// mbf_axi_slave_mem.sv : AXI4 write-only slave memory model
// ============================================================================

module mbf_axi_slave_mem
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
#(
    parameter int RESPONSE_LATENCY  = 32,
    parameter int READY_LOW_PERCENT = 30
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic [           3:0] i_awcache,
    input  logic [           2:0] i_awprot,
    input  logic [           3:0] i_awqos,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam int PAGE_BYTES = 4096;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int                    response_latency = RESPONSE_LATENCY;
  int                    ready_low_percent = READY_LOW_PERCENT;
  bit                    stall = 1'b0;
  bit                    keep_responses = 1'b0;
  int                    error_burst = -1;
  logic [AXI_ADDR_W-1:0] error_addr_low = '0;
  logic [AXI_ADDR_W-1:0] error_addr_high = '0;
  int                    error_addr_count = 0;
  bit                    quiet = 1'b1;
  int                    response_jitter = 0;
  // A slave that takes the reset through a register, as the block does,
  // still shows its ready and BVALID of normal operation in the cycle that
  // starts at the first edge sampling reset low.
  bit                    late_reset = 1'b0;
  bit                    hold_responses = 1'b0;

  // Errors aimed at one line by its trigger timestamp, decided when the last
  // beat of a burst is in. A data rule counts the line's bursts from 0.
  typedef enum int {
    AIM_DATA,
    AIM_OPEN,
    AIM_FINAL
  } aim_e;

  typedef struct {
    aim_e       kind;
    longint     timestamp;
    int         burst;
    logic [1:0] resp;
    bit         used;
  } aimed_error_t;

  aimed_error_t                  aimed             [$];
  longint                        aim_tolerance = 3;
  logic         [AXI_ADDR_W-1:0] ring_base = '0;
  int unsigned                   slot_stride = 0;
  int unsigned                   slot_count = 1;
  logic         [AXI_ADDR_W-1:0] desc_base = '0;
  longint                        slot_timestamp    [int unsigned];
  int                            slot_bursts       [int unsigned];
  int unsigned                   aimed_hits = 0;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           burst;
    int unsigned           beats_done;
    bit                    error;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint unsigned     due;
  } response_t;

  axi_image_c      image = new();
  burst_t          bursts              [$];
  beat_t           beats               [$];
  response_t       pending             [$];
  longint unsigned cycle = 0;
  int unsigned     burst_count = 0;
  int unsigned     beat_count = 0;
  int unsigned     error_responses = 0;
  int              outstanding = 0;
  int              max_outstanding = 0;
  int              protocol_errors = 0;

  initial begin
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_bid     = '0;
    o_bresp   = 2'b00;
    o_bvalid  = 1'b0;
  end

  function automatic bit draw_ready();
    if (stall) return 1'b0;
    if (ready_low_percent <= 0) return 1'b1;
    return $urandom_range(99) >= ready_low_percent;
  endfunction

  function automatic bit select_error(logic [AXI_ADDR_W-1:0] addr, int unsigned number);
    if (error_burst >= 0 && number == error_burst) return 1'b1;
    if (error_addr_count > 0 && addr >= error_addr_low && addr < error_addr_high) begin
      error_addr_count--;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Aimed error of a burst, from its address and, for a descriptor, its data
  function automatic logic [1:0] aimed_response(logic [AXI_ADDR_W-1:0] addr,
                                                logic [AXI_DATA_W-1:0] data);
    longint offset;
    if (slot_count == 0) return AXI_RESP_OKAY;
    offset = longint'(addr) - longint'(desc_base);
    if (offset >= 0 && offset < longint'(slot_count) * DESC_BYTES) begin
      descriptor_t desc = decode_descriptor(data);
      int unsigned slot = int'(offset / DESC_BYTES);
      if (desc.state == DESC_IN_PROGRESS) begin
        slot_timestamp[slot] = longint'(desc.timestamp);
        slot_bursts[slot] = 0;
      end
      foreach (aimed[i]) begin
        if (aimed[i].used || aimed[i].kind == AIM_DATA) continue;
        if ((aimed[i].kind == AIM_OPEN) != (desc.state == DESC_IN_PROGRESS)) continue;
        if (desc.state == DESC_DROPPED && desc.cause == DROP_BUSY) continue;
        if (timestamp_near(longint'(desc.timestamp), aimed[i].timestamp)) begin
          aimed[i].used = 1'b1;
          aimed_hits++;
          return aimed[i].resp;
        end
      end
      return AXI_RESP_OKAY;
    end
    offset = longint'(addr) - longint'(ring_base);
    if (slot_stride > 0 && offset >= 0 && offset < longint'(slot_count) * slot_stride) begin
      int unsigned slot = int'(offset / slot_stride);
      if (!slot_timestamp.exists(slot)) return AXI_RESP_OKAY;
      foreach (aimed[i]) begin
        if (aimed[i].used || aimed[i].kind != AIM_DATA) continue;
        if (timestamp_near(
                slot_timestamp[slot], aimed[i].timestamp
            ) && slot_bursts[slot] == aimed[i].burst) begin
          aimed[i].used = 1'b1;
          aimed_hits++;
          slot_bursts[slot]++;
          return aimed[i].resp;
        end
      end
      slot_bursts[slot]++;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Aimed errors from a test: kind 0 data, 1 in-progress, 2 final descriptor
  function automatic void add_aim(int kind, longint timestamp, int burst, logic [1:0] resp);
    aimed_error_t aim;
    aim.kind = (kind == 0) ? AIM_DATA : (kind == 1) ? AIM_OPEN : AIM_FINAL;
    aim.timestamp = timestamp;
    aim.burst = burst;
    aim.resp = resp;
    aim.used = 1'b0;
    aimed.push_back(aim);
  endfunction

  function automatic void shift_aims(longint offset);
    foreach (aimed[i]) aimed[i].timestamp += offset;
  endfunction

  // Name of an aimed error that was answered, empty while it waits
  function automatic string aim_hit_name(int i);
    if (!aimed[i].used) return "";
    return $sformatf(
        "%s_%s",
        (aimed[i].kind == AIM_DATA) ? "data" : (aimed[i].kind == AIM_OPEN) ? "open" : "final",
        (aimed[i].resp == AXI_RESP_DECERR) ? "decerr" : "slverr"
    );
  endfunction

  function automatic bit timestamp_near(longint seen, longint wanted);
    longint step = longint'(TIME_W'(seen - wanted));
    if (step >= (longint'(1) << (TIME_W - 1))) step -= longint'(1) << TIME_W;
    return step >= -aim_tolerance && step <= aim_tolerance;
  endfunction

  // Clear queues while the master is in reset, as the interconnect would
  function automatic void flush();
    bursts.delete();
    beats.delete();
    pending.delete();
    outstanding = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Channel process
  // --------------------------------------------------------------------------
  logic rst_sampled_n = 1'b1;
  logic in_reset;

  always_comb in_reset = late_reset ? !rst_sampled_n : !i_rst_n;

  always @(posedge i_clk) begin
    cycle++;
    rst_sampled_n <= i_rst_n;

    if (in_reset && keep_responses) begin
      // A slave outside the block's reset still owes its responses, and
      // presents them from the first cycle after reset
      bursts.delete();
      beats.delete();
      foreach (pending[i]) pending[i].due = 0;
      outstanding = pending.size();
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else if (in_reset) begin
      flush();
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else begin
      // Address channel
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.id = i_awid;
        burst.addr = i_awaddr;
        burst.len = i_awlen;
        burst.burst = burst_count;
        burst.beats_done = 0;
        burst.error = select_error(i_awaddr, burst_count);
        burst.resp = burst.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        bursts.push_back(burst);
        burst_count++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (!quiet) begin
          $display("%t AXI AW #%0d addr=0x%08h len=%0d%s", $time, burst.burst, i_awaddr, i_awlen,
                   burst.error ? " (error)" : "");
        end
      end

      // Data channel
      if (i_wvalid && o_wready) begin
        beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        beats.push_back(beat);
      end

      // Pair beats with bursts in order
      while (beats.size() > 0 && bursts.size() > 0 && bursts[0].beats_done <= bursts[0].len) begin
        beat_t      beat;
        axi_write_t entry;
        bit         expect_last;
        beat = beats.pop_front();
        expect_last = (bursts[0].beats_done == bursts[0].len);
        if (bursts[0].beats_done == 0 && aimed.size() > 0 && !bursts[0].error) begin
          bursts[0].resp  = aimed_response(bursts[0].addr, beat.data);
          bursts[0].error = (bursts[0].resp != AXI_RESP_OKAY);
        end
        entry.cycle = cycle;
        entry.burst = bursts[0].burst;
        entry.beat  = bursts[0].beats_done;
        entry.addr  = bursts[0].addr + AXI_ADDR_W'(bursts[0].beats_done * AXI_STRB_W);
        entry.data  = beat.data;
        entry.strb  = beat.strb;
        entry.error = bursts[0].error;
        image.write_beat(entry);
        beat_count++;
        if (beat.last !== expect_last) begin
          protocol_errors++;
          tb_error($sformatf(
                   "AXI: WLAST=%0b on beat %0d of burst #%0d with AWLEN=%0d",
                   beat.last,
                   bursts[0].beats_done,
                   bursts[0].burst,
                   bursts[0].len
                   ));
        end
        bursts[0].beats_done++;
        if (expect_last) begin
          response_t response;
          response.id   = bursts[0].id;
          response.resp = bursts[0].resp;
          response.due  = cycle + longint'(response_latency);
          if (response_jitter > 0) response.due += longint'($urandom_range(response_jitter));
          if (bursts[0].error) error_responses++;
          pending.push_back(response);
          void'(bursts.pop_front());
        end
      end

      // Response channel
      if (o_bvalid && i_bready) begin
        void'(pending.pop_front());
        outstanding--;
      end
      if (pending.size() > 0 && pending[0].due <= cycle && !hold_responses &&
          !(o_bvalid && !i_bready)) begin
        o_bvalid <= 1'b1;
        o_bid    <= pending[0].id;
        o_bresp  <= pending[0].resp;
      end else if (!(o_bvalid && !i_bready)) begin
        o_bvalid <= 1'b0;
      end

      o_awready <= draw_ready();
      o_wready  <= draw_ready();
    end
  end

  // --------------------------------------------------------------------------
  // Memory access for checkers
  // --------------------------------------------------------------------------
  function automatic logic [127:0] read_16(logic [AXI_ADDR_W-1:0] addr);
    return image.read_16(addr);
  endfunction

  function automatic bit quiescent();
    return bursts.size() == 0 && beats.size() == 0 && pending.size() == 0 && !o_bvalid;
  endfunction

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  property p_aw_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_awvalid && !o_awready) |=> (i_awvalid && $stable(
        i_awaddr
    ) && $stable(
        i_awlen
    ) && $stable(
        i_awid
    ) && $stable(
        i_awsize
    ) && $stable(
        i_awburst
    ) && $stable(
        i_awlock
    ) && $stable(
        i_awcache
    ) && $stable(
        i_awprot
    ) && $stable(
        i_awqos
    ));
  endproperty
  a_aw_held :
  assert property (p_aw_held)
  else tb_error("AXI: AW dropped or changed before AWREADY");

  property p_w_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_wvalid && !o_wready) |=> (i_wvalid && $stable(
        i_wdata
    ) && $stable(
        i_wstrb
    ) && $stable(
        i_wlast
    ));
  endproperty
  a_w_held :
  assert property (p_w_held)
  else tb_error("AXI: W dropped or changed before WREADY");

  // A slave with a late reset drops BVALID at the edge after the first one
  // that samples reset low, which can already sample it high again
  property p_b_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_bvalid && !i_bready) |=> (o_bvalid && $stable(
        o_bid
    ) && $stable(
        o_bresp
    )) || $past(
        in_reset
    );
  endproperty
  a_b_held :
  assert property (p_b_held)
  else tb_error("AXI: model dropped BVALID before BREADY");

  property p_burst_incr;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> (i_awburst == BURST_INCR);
  endproperty
  a_burst_incr :
  assert property (p_burst_incr)
  else tb_error($sformatf("AXI: AWBURST=%0d, only INCR is expected", i_awburst));

  property p_size_16;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> (i_awsize == SIZE_16_BYTES);
  endproperty
  a_size_16 :
  assert property (p_size_16)
  else tb_error($sformatf("AXI: AWSIZE=%0d, 16-byte beats expected", i_awsize));

  property p_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> (i_awaddr[3:0] == 4'h0);
  endproperty
  a_aligned :
  assert property (p_aligned)
  else tb_error($sformatf("AXI: AWADDR 0x%08h not aligned to the beat", i_awaddr));

  property p_page;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid |->
        (32'(i_awaddr[11:0]) + (32'(i_awlen) + 32'd1) * AXI_STRB_W <= PAGE_BYTES);
  endproperty
  a_page :
  assert property (p_page)
  else tb_error($sformatf("AXI: burst at 0x%08h with AWLEN=%0d crosses 4 KB", i_awaddr, i_awlen));

  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_awvalid, i_wvalid, i_bready}
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known)
  else tb_error("AXI: AWVALID, WVALID or BREADY unknown");

  // The master acts on reset one edge after sampling it, so its valids are
  // low in every cycle that starts at one of the edges from the second that
  // samples reset low to the first that samples it high. The check starts at the third edge, where $past has two
  // real samples; before that it would read the random start of its history.
  bit [1:0] past_edges = 2'd0;
  always @(posedge i_clk) if (past_edges != 2'd3) past_edges <= past_edges + 2'd1;

  property p_idle_in_reset;
    @(posedge i_clk) (past_edges == 2'd3 && $past(
        !i_rst_n
    ) && $past(
        !i_rst_n, 2
    )) |-> (!i_awvalid && !i_wvalid);
  endproperty
  a_idle_in_reset :
  assert property (p_idle_in_reset)
  else tb_error("AXI: AWVALID or WVALID asserted in reset");

endmodule
