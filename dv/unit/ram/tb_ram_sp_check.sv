// ============================================================================
// tb_ram_sp_check.sv : random check of one single-port RAM wrapper
// ============================================================================

// Coverage is counted on the RTL only
/*verilator coverage_off*/
module tb_ram_sp_check #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    parameter int OPS = 4000
) (
    input  logic i_clk,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] ref_mem      [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  logic              expect_valid;

  mbf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Random writes, masked writes, reads and idle cycles; read data must appear
  // one cycle after the read and hold through idle and write cycles
  initial begin
    o_done = 1'b0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    expect_valid = 1'b0;
    wait (i_start);
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge i_clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(a);
      wdata = random_word();
      wmask = '1;
      ref_mem[a] = wdata;
    end
    for (int op = 0; op < OPS; op++) begin
      @(negedge i_clk);
      if (expect_valid && rdata !== expect_data) begin
        $error("FAIL tb_ram %0dx%0d read %h expected %h", DEPTH, WIDTH, rdata, expect_data);
        o_errors++;
      end
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      case ($urandom_range(3))
        0: begin
          en = 1'b1;
          we = 1'b1;
          wdata = random_word();
          wmask = random_word();
          ref_mem[addr] = (ref_mem[addr] & ~wmask) | (wdata & wmask);
        end
        1, 2: begin
          en = 1'b1;
          we = 1'b0;
          expect_data = ref_mem[addr];
          expect_valid = 1'b1;
        end
        default: begin
          en = 1'b0;
          we = 1'b0;
        end
      endcase
    end
    @(negedge i_clk);
    en = 1'b0;
    o_done = 1'b1;
  end

endmodule
/*verilator coverage_on*/
