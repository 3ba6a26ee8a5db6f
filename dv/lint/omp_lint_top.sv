module omp_lint_top
  import omp_pkg::*;
#(
    parameter int unsigned BUILD = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  omp_top #(
      .Cfg(build_cfg(BUILD))
  ) u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .irq_o    (irq_o)
  );

endmodule
