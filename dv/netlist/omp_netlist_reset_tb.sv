`timescale 1ps / 1ps

// Reset of the synthesized omp_top from unknown state in Icarus, with every bus input idle.
module omp_netlist_reset_tb;

  `include "omp_netlist_ports.svh"

  localparam int unsigned ClockPeriod = 2500;  // ps, 400 MHz
  localparam int unsigned PowerUpCycles = 16;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned Controls = 8;
  localparam int unsigned FailPrintLimit = 20;

  // CLOCK, RESET AND IDLE INPUTS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [ApbReqW-1:0] apb_req = '0;
  logic [AxiRspW-1:0] axi_rsp = '0;
  wire [ApbRspW-1:0] apb_rsp;
  wire [AxiReqW-1:0] axi_req;
  wire irq;

  always #(ClockPeriod / 2) clk = ~clk;

  omp_top u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  // CONTROL OUTPUTS
  wire [Controls-1:0] control = {
    apb_rsp[ApbPslverrBit],
    irq,
    apb_rsp[ApbPreadyBit],
    axi_req[AxiAwValidBit],
    axi_req[AxiWValidBit],
    axi_req[AxiBReadyBit],
    axi_req[AxiArValidBit],
    axi_req[AxiRReadyBit]
  };

  // PSLVERR has no stated value in reset, so it is only required to be known.
  localparam logic [Controls-1:0] LowInReset = 8'b0111_1111;

  function automatic string control_name(int unsigned index);
    case (index)
      0: return "axi RREADY";
      1: return "axi ARVALID";
      2: return "axi BREADY";
      3: return "axi WVALID";
      4: return "axi AWVALID";
      5: return "apb PREADY";
      6: return "irq_o";
      default: return "apb PSLVERR";
    endcase
  endfunction

  // CHECKS
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  task automatic fail(string what);
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check_controls(bit in_reset);
    for (int unsigned i = 0; i < Controls; i++) begin
      if (control[i] !== 1'b0 && control[i] !== 1'b1)
        fail($sformatf(
             "%s is %b %s", control_name(i), control[i], in_reset ? "in reset" : "after the release"
             ));
      else if (in_reset && LowInReset[i] && control[i] !== 1'b0)
        fail($sformatf("%s is high in reset", control_name(i)));
      else passed++;
    end
  endtask

  // SEQUENCE
  // Reset is asserted and released a quarter period after a rising edge, because the cell
  // models have no delays and an edge at the clock edge would race the flops.
  initial begin
    int unsigned run_cycles;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 200;

    repeat (PowerUpCycles) @(posedge clk);
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls(1'b1);
    end

    @(posedge clk);
    #(ClockPeriod / 4) rst_n = 1'b1;
    for (cycle = 1; cycle <= run_cycles; cycle++) begin
      @(negedge clk);
      check_controls(1'b0);
    end

    $display("control outputs checked for %0d cycles in reset and %0d after the release",
             ResetCycles, run_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
