// Synthesized omp_top netlist behind the RTL top's parameters, for the testbench.
module omp_top
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = omp_pkg::apb_req_t,
    parameter type apb_rsp_t = omp_pkg::apb_rsp_t,
    parameter type axi_req_t = omp_pkg::axi_req_t,
    parameter type axi_rsp_t = omp_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  `include "omp_netlist_ports.svh"

  // NETLIST
  omp_top_netlist u_netlist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .irq_o    (irq_o)
  );

  // PORT LAYOUT CHECK
  // The Icarus reset test finds the handshake signals by bit position only.
  function automatic int unsigned layout_errors();
    apb_req_t apb_req;
    apb_rsp_t apb_rsp;
    axi_req_t axi_req;
    axi_rsp_t axi_rsp;
    logic [ApbRspW-1:0] apb_bits;
    logic [AxiReqW-1:0] axi_bits;
    int unsigned errors = 0;

    if ($bits(apb_req) != ApbReqW || $bits(apb_rsp) != ApbRspW) errors++;
    if ($bits(axi_req) != AxiReqW || $bits(axi_rsp) != AxiRspW) errors++;

    apb_rsp = '0;
    apb_rsp.pready = 1'b1;
    apb_rsp.pslverr = 1'b1;
    apb_bits = apb_rsp;
    if (apb_bits != (ApbRspW'(1) << ApbPreadyBit | ApbRspW'(1) << ApbPslverrBit)) errors++;

    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    axi_req.w_valid = 1'b1;
    axi_req.b_ready = 1'b1;
    axi_req.ar_valid = 1'b1;
    axi_req.r_ready = 1'b1;
    axi_bits = axi_req;
    if (axi_bits != (AxiReqW'(1) << AxiAwValidBit | AxiReqW'(1) << AxiWValidBit |
                     AxiReqW'(1) << AxiBReadyBit | AxiReqW'(1) << AxiArValidBit |
                     AxiReqW'(1) << AxiRReadyBit))
      errors++;
    return errors;
  endfunction

  // The netlist was synthesized for one build only.
  initial begin
    if (Cfg != build_cfg(`OMP_NETLIST_BUILD))
      $fatal(1, "testbench build differs from the netlist's build %0d", `OMP_NETLIST_BUILD);
    if (layout_errors() != 0) $fatal(1, "bus struct layout differs from omp_netlist_ports.svh");
  end

endmodule
