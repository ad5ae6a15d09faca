// ============================================================================
// mbf_apb_master.sv : APB4 master bus-functional model
// ============================================================================

module mbf_apb_master
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
#(
    parameter int TIMEOUT_CYCLES = 1000
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  // --------------------------------------------------------------------------
  // Request hand-off between tasks and the bus process
  // --------------------------------------------------------------------------
  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0]            strb;
    bit                    checked;
    bit                    expect_err;
    bit                    quiet;
  } request_t;

  typedef struct {
    logic [APB_DATA_W-1:0] data;
    bit                    error;
    int                    wait_states;
    bit                    aborted;
  } response_t;

  request_t  requests             [$];
  response_t responses            [$];
  int        transfer_count = 0;
  int        slverr_count = 0;
  int        mismatch_count = 0;
  int        last_wait_states = 0;
  int        aborted_count = 0;
  bit        quiet = 1'b0;
  // Off by default, so older tests keep a transfer alive across a reset.
  // With it set, the master takes the block's reset at the edge that samples
  // it, ends the transfer in flight and starts no setup phase until reset is
  // sampled high.
  bit        own_reset = 1'b0;

  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  bus_state_e state = BUS_IDLE;
  request_t   current;
  int         wait_count;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // --------------------------------------------------------------------------
  // Bus process
  // --------------------------------------------------------------------------
  // Requests are issued from a clocked process so that a transfer can start
  // in the first cycle after reset ends and the DUT outputs are sampled
  // before the edge.
  always @(posedge i_clk) begin
    if (own_reset && i_rst_n !== 1'b1) begin
      if (state != BUS_IDLE) begin
        response_t response;
        response.data = '0;
        response.error = 1'b0;
        response.wait_states = wait_count;
        response.aborted = 1'b1;
        responses.push_back(response);
        aborted_count++;
      end
      o_psel    <= 1'b0;
      o_penable <= 1'b0;
      state = BUS_IDLE;
    end else begin
      case (state)
        BUS_IDLE, BUS_ACCESS: begin
          if (state == BUS_ACCESS) begin
            if (i_pready === 1'b1) begin
              response_t response;
              response.data = i_prdata;
              response.error = (i_pslverr === 1'b1);
              response.wait_states = wait_count;
              response.aborted = 1'b0;
              if (i_pslverr === 1'bx || (!current.write && $isunknown(
                      i_prdata
                  ) && i_pslverr !== 1'b1)) begin
                tb_error($sformatf("APB: unknown PSLVERR or PRDATA at address 0x%05h", current.addr));
              end
              if (current.checked) check_response(current, response);
              responses.push_back(response);
              transfer_count++;
            end else begin
              if (i_pready !== 1'b0)
                tb_error($sformatf("APB: PREADY unknown at address 0x%05h", current.addr));
              wait_count++;
              if (wait_count > TIMEOUT_CYCLES) begin
                $fatal(1, "APB: no PREADY after %0d cycles at address 0x%05h", TIMEOUT_CYCLES,
                       current.addr);
              end
            end
          end

          if (state == BUS_IDLE || i_pready === 1'b1) begin
            if (requests.size() > 0) begin
              current = requests.pop_front();
              o_psel    <= 1'b1;
              o_penable <= 1'b0;
              o_pwrite  <= current.write;
              o_paddr   <= current.addr;
              o_pwdata  <= current.write ? current.data : '0;
              o_pstrb   <= current.write ? current.strb : 4'h0;
              o_pprot   <= 3'b000;
              wait_count = 0;
              state = BUS_SETUP;
            end else begin
              o_psel    <= 1'b0;
              o_penable <= 1'b0;
              state = BUS_IDLE;
            end
          end
        end

        BUS_SETUP: begin
          o_penable <= 1'b1;
          state = BUS_ACCESS;
        end

        default: state = BUS_IDLE;
      endcase
    end
  end

  // Outcome check of a blocking transfer
  // It runs in the bus process rather than in the calling task. A task body
  // is copied into every caller by Verilator, and these messages would
  // otherwise be repeated at each of thousands of register writes.
  function automatic void check_response(request_t request, response_t response);
    last_wait_states = response.wait_states;
    if (response.error) slverr_count++;
    if (response.error != request.expect_err) begin
      mismatch_count++;
      tb_error($sformatf(
               "APB: %s 0x%05h PSLVERR=%0b, expected %0b",
               request.write ? "write" : "read",
               request.addr,
               response.error,
               request.expect_err
               ));
    end else if (!request.quiet) begin
      $display("%t APB %s 0x%05h = 0x%08h%s (%0d wait)", $time,
               request.write ? "write" : "read ", request.addr,
               request.write ? request.data : response.data, response.error ? " SLVERR" : "",
               response.wait_states);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tasks
  // --------------------------------------------------------------------------
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              inout logic [APB_DATA_W-1:0] data, input bit expect_err,
                              input logic [3:0] strb = 4'hF);
    request_t  request;
    response_t response;
    request.write      = write;
    request.addr       = addr;
    request.data       = data;
    request.strb       = strb;
    request.checked    = 1'b1;
    request.expect_err = expect_err;
    request.quiet      = quiet;
    requests.push_back(request);
    while (responses.size() == 0) @(posedge i_clk);
    response = responses.pop_front();
    if (!write) data = response.data;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input bit expect_err = 1'b0);
    logic [APB_DATA_W-1:0] value = data;
    apb_transfer(1'b1, addr, value, expect_err);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          input bit expect_err = 1'b0);
    logic [APB_DATA_W-1:0] value = '0;
    apb_transfer(1'b0, addr, value, expect_err);
    data = value;
  endtask

  task automatic apb_write_strb(input logic [APB_ADDR_W-1:0] addr,
                                input logic [APB_DATA_W-1:0] data, input logic [3:0] strb,
                                input bit expect_err = 1'b0);
    logic [APB_DATA_W-1:0] value = data;
    apb_transfer(1'b1, addr, value, expect_err, strb);
  endtask

  // Queue a transfer without waiting, for accesses timed to a clock edge
  function automatic void apb_post(bit write, logic [APB_ADDR_W-1:0] addr,
                                   logic [APB_DATA_W-1:0] data);
    request_t request;
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.strb  = 4'hF;
    request.checked = 1'b0;
    request.expect_err = 1'b0;
    request.quiet = 1'b1;
    requests.push_back(request);
  endfunction

  task automatic apb_collect(output logic [APB_DATA_W-1:0] data, output bit error);
    bit aborted;
    apb_collect_status(data, error, aborted);
  endtask

  task automatic apb_collect_status(output logic [APB_DATA_W-1:0] data, output bit error,
                                    output bit aborted);
    response_t response;
    while (responses.size() == 0) @(posedge i_clk);
    response = responses.pop_front();
    data = response.data;
    error = response.error;
    aborted = response.aborted;
  endtask

  function automatic bit idle();
    return state == BUS_IDLE && requests.size() == 0;
  endfunction

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // A transfer ended by the master's own reset leaves its phase early
  logic reset_ended = 1'b0;
  always @(posedge i_clk) reset_ended <= own_reset && i_rst_n !== 1'b1;

  // The master's own rules are checked too, because the tests time accesses
  // against reset and rely on clean setup and access phases.
  property p_enable_needs_select;
    @(posedge i_clk) o_penable |-> o_psel;
  endproperty
  a_enable_needs_select :
  assert property (p_enable_needs_select)
  else tb_error("APB: PENABLE without PSEL");

  property p_setup_then_access;
    @(posedge i_clk) (o_psel && !o_penable) |=> (o_psel && o_penable) || reset_ended;
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access)
  else tb_error("APB: setup phase not followed by access phase");

  property p_stable_while_waiting;
    @(posedge i_clk) (o_psel && o_penable && !i_pready) |=> reset_ended || (o_psel && o_penable && $stable(
        o_paddr
    ) && $stable(
        o_pwrite
    ) && $stable(
        o_pwdata
    ) && $stable(
        o_pstrb
    ) && $stable(
        o_pprot
    ));
  endproperty
  a_stable_while_waiting :
  assert property (p_stable_while_waiting)
  else tb_error("APB: address, control or data changed during wait states");

  property p_enable_drops_after_ready;
    @(posedge i_clk) (o_psel && o_penable && i_pready) |=> !o_penable;
  endproperty
  a_enable_drops_after_ready :
  assert property (p_enable_drops_after_ready)
  else tb_error("APB: PENABLE held after the transfer completed");

  property p_setup_stable;
    @(posedge i_clk) (o_psel && !o_penable) |=> ($stable(
        o_paddr
    ) && $stable(
        o_pwrite
    ) && $stable(
        o_pwdata
    ) && $stable(
        o_pstrb
    ));
  endproperty
  a_setup_stable :
  assert property (p_setup_stable)
  else tb_error("APB: payload changed between setup and access phase");

  property p_read_strobe_zero;
    @(posedge i_clk) (o_psel && !o_pwrite) |-> (o_pstrb == 4'h0);
  endproperty
  a_read_strobe_zero :
  assert property (p_read_strobe_zero)
  else tb_error("APB: PSTRB nonzero on a read");

  property p_ready_known;
    @(posedge i_clk) disable iff (!i_rst_n) (o_psel && o_penable) |-> !$isunknown(
        i_pready
    );
  endproperty
  a_ready_known :
  assert property (p_ready_known)
  else tb_error("APB: PREADY unknown in the access phase");

  property p_slverr_known;
    @(posedge i_clk) disable iff (!i_rst_n) (o_psel && o_penable && i_pready) |-> !$isunknown(
        i_pslverr
    );
  endproperty
  a_slverr_known :
  assert property (p_slverr_known)
  else tb_error("APB: PSLVERR unknown at the end of a transfer");

endmodule
