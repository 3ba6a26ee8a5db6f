module omp_apb_bfm
  import omp_pkg::*;
  import omp_tb_pkg::*;
#(
    parameter int unsigned ReadyTimeout = 256
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  // TRANSFER ENGINE
  // One clocked process drives the port and the tasks below only post a request to it.
  // This keeps the code behind each call site small, since the simulator inlines every task.
  // A request posted before an edge starts its setup phase at that edge.
  typedef enum int {
    PhaseIdle,
    PhaseSetup,
    PhaseAccess
  } phase_e;

  logic        [31:0] call_addr;
  logic        [31:0] call_wdata;
  logic        [31:0] call_rdata;
  logic        [ 3:0] call_strb;
  bit                 call_write;
  bit                 call_pending = 1'b0;
  bit                 call_slverr;
  bit                 call_timed_out;
  phase_e             phase = PhaseIdle;
  int unsigned        waited;
  int unsigned        idle_cycles = 0;  // PSEL low between transfers, +APB_IDLE
  int unsigned        idle_left = 0;
  bit                 trace = 1'b0;

  initial begin
    req_o = '0;
    void'($value$plusargs("APB_IDLE=%d", idle_cycles));
    trace = $test$plusargs("APB_TRACE");
  end

  always @(posedge clk_i) begin
    case (phase)
      PhaseIdle: begin
        if (idle_left > 0) begin
          idle_left--;
        end else if (call_pending) begin
          req_o.paddr <= call_addr;
          req_o.pprot <= 3'b000;
          req_o.psel <= 1'b1;
          req_o.penable <= 1'b0;
          req_o.pwrite <= call_write;
          req_o.pwdata <= call_write ? call_wdata : 32'd0;
          req_o.pstrb <= call_write ? call_strb : 4'b0000;
          phase <= PhaseSetup;
        end
      end
      PhaseSetup: begin
        req_o.penable <= 1'b1;
        waited <= 0;
        phase <= PhaseAccess;
      end
      default: begin
        if (rsp_i.pready || waited >= ReadyTimeout) begin
          call_timed_out = !rsp_i.pready;
          call_rdata = rsp_i.pready ? rsp_i.prdata : 32'hDEAD_BEEF;
          call_slverr = rsp_i.pslverr;
          req_o.psel <= 1'b0;
          req_o.penable <= 1'b0;
          req_o.pwrite <= 1'b0;
          idle_left = idle_cycles;
          phase <= PhaseIdle;
          call_pending = 1'b0;
        end else begin
          waited <= waited + 1;
        end
      end
    endcase
  end

  task automatic transfer(input logic [31:0] addr, input bit write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                          output bit timed_out);
    call_addr = addr;
    call_write = write;
    call_wdata = wdata;
    call_strb = strb;
    call_pending = 1'b1;
    wait (!call_pending);
    rdata = call_rdata;
    slverr = call_slverr;
    timed_out = call_timed_out;
  endtask

  // REGISTER ACCESS
  task automatic write(input logic [31:0] addr, input logic [31:0] data,
                       input bit expect_error = 1'b0, input logic [3:0] strb = 4'b1111);
    logic [31:0] rdata;
    logic slverr;
    bit timed_out;
    transfer(addr, 1'b1, data, strb, rdata, slverr, timed_out);
    judge_apb(1'b1, addr, data, strb, expect_error, slverr, timed_out, 1'b1);
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data,
                      input bit expect_error = 1'b0);
    logic slverr;
    bit   timed_out;
    transfer(addr, 1'b0, 32'd0, 4'b0000, data, slverr, timed_out);
    judge_apb(1'b0, addr, 32'd0, 4'b0000, expect_error, slverr, timed_out, 1'b0);
  endtask

  // Polling reads count no check, so a long wait does not inflate the pass count.
  task automatic peek(input logic [31:0] addr, output logic [31:0] data);
    logic slverr;
    bit   timed_out;
    transfer(addr, 1'b0, 32'd0, 4'b0000, data, slverr, timed_out);
    judge_apb(1'b0, addr, 32'd0, 4'b0000, 1'b0, slverr, timed_out, 1'b0);
  endtask

  task automatic read_check(input logic [31:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    logic slverr;
    bit timed_out;
    transfer(addr, 1'b0, 32'd0, 4'b0000, data, slverr, timed_out);
    judge_apb(1'b0, addr, 32'd0, 4'b0000, 1'b0, slverr, timed_out, 1'b0);
    judge_read(addr, data, expected, mask, what);
  endtask

  always @(posedge clk_i)
    if (trace && (req_o.psel || rsp_i.pready))
      $display(
          "APB %0t: psel %b penable %b pwrite %b paddr 0x%03h pwdata 0x%08h pstrb %b | pready %b prdata 0x%08h pslverr %b",
          $time,
          req_o.psel,
          req_o.penable,
          req_o.pwrite,
          req_o.paddr,
          req_o.pwdata,
          req_o.pstrb,
          rsp_i.pready,
          rsp_i.prdata,
          rsp_i.pslverr
      );

  // PROTOCOL
`ifndef SYNTHESIS
  a_pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_i.pready)
  else fail("PREADY high while rst_ni is low");

  a_no_x_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_o.psel && req_o.penable && rsp_i.pready |-> !$isunknown(
      {rsp_i.prdata, rsp_i.pslverr}
  ))
  else fail("APB response carries X");
`endif

endmodule
