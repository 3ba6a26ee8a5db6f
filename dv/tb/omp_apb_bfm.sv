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
  // One process drives the port and the tasks below only post a request to it. This keeps
  // the code behind each call site small, since the simulator inlines every task.
  // The engine acts twice in every cycle, shortly after the edge: first it finishes the
  // access phase on the response sampled at the edge, then it starts the next setup phase.
  // A caller released by the first step can post its next request before the second, so
  // that transfer follows back to back.
  typedef enum int {
    PhaseIdle,
    PhaseSetup,
    PhaseAccess
  } phase_e;

  localparam int unsigned DriveDelay = 1;  // ps after the edge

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
  apb_rsp_t           sampled;
  bit                 trace = 1'b0;

  // Idle cycles between transfers, drawn from gap_min to gap_max. A gap of zero gives a
  // back-to-back transfer when the next request is posted in time.
  int unsigned        gap_min = 0;
  int unsigned        gap_max = 3;
  int unsigned        gap_left = 0;
  int unsigned        transfers = 0;
  int unsigned        back_to_back = 0;
  logic        [31:0] gap_state = 32'h1;  // xorshift, kept apart from the test's random stream

  function automatic int unsigned next_gap();
    gap_state ^= gap_state << 13;
    gap_state ^= gap_state >> 17;
    gap_state ^= gap_state << 5;
    if (gap_max <= gap_min) return gap_min;
    return gap_min + gap_state % (gap_max - gap_min + 1);
  endfunction

  function automatic void set_gaps(int unsigned low, int unsigned high);
    gap_min  = low;
    gap_max  = high;
    gap_left = 0;
  endfunction

  always @(posedge clk_i) sampled <= rsp_i;

  initial begin
    int unsigned seed;
    req_o = '0;
    if ($value$plusargs("APB_GAP=%d", gap_min)) gap_max = gap_min;
    void'($value$plusargs("APB_GAP_MIN=%d", gap_min));
    void'($value$plusargs("APB_GAP_MAX=%d", gap_max));
    if ($value$plusargs("SEED=%d", seed)) gap_state = 32'h9E37_79B9 ^ seed;
    if (gap_state == 0) gap_state = 32'h1;
    trace = $test$plusargs("APB_TRACE");

    forever begin
      @(posedge clk_i);
      #(DriveDelay);

      // access phase
      if (phase == PhaseAccess) begin
        if (sampled.pready || waited >= ReadyTimeout) begin
          call_timed_out = !sampled.pready;
          call_rdata = sampled.pready ? sampled.prdata : 32'hDEAD_BEEF;
          call_slverr = sampled.pslverr;
          gap_left = next_gap();
          phase = PhaseIdle;
          call_pending = 1'b0;
        end else begin
          waited++;
        end
      end else if (phase == PhaseSetup) begin
        req_o.penable = 1'b1;
        waited = 0;
        phase = PhaseAccess;
      end
      #(DriveDelay);

      // setup phase or idle
      if (phase == PhaseIdle) begin
        if (!rst_ni) gap_left = 0;
        if (call_pending && gap_left == 0) begin
          if (req_o.psel) back_to_back++;
          transfers++;
          req_o.paddr = call_addr;
          req_o.pprot = 3'b000;
          req_o.psel = 1'b1;
          req_o.penable = 1'b0;
          req_o.pwrite = call_write;
          req_o.pwdata = call_write ? call_wdata : 32'd0;
          req_o.pstrb = call_write ? call_strb : 4'b0000;
          phase = PhaseSetup;
        end else begin
          if (gap_left > 0) gap_left--;
          req_o.psel = 1'b0;
          req_o.penable = 1'b0;
          req_o.pwrite = 1'b0;
        end
      end
    end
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
  assert property (@(posedge clk_i) reset_armed && !rst_ni |-> !rsp_i.pready)
  else fail("PREADY high while rst_ni is low");

  a_no_x_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_o.psel && req_o.penable && rsp_i.pready |-> !$isunknown(
      {rsp_i.prdata, rsp_i.pslverr}
  ))
  else fail("APB response carries X");
`endif

endmodule
