// Q store: one row of LANES SECDED words per column and fold.
module omp_qstore
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          rd_i,
    input  logic          [       KW-1:0] rd_col_i,
    input  logic          [    FoldW-1:0] rd_fold_i,
    input  ring_idx_t                     rd_ring_idx_i,
    input  logic                          wr_i,
    input  logic          [       KW-1:0] wr_col_i,
    input  logic          [    FoldW-1:0] wr_fold_i,
    input  cplx16_t       [Cfg.lanes-1:0] wr_data_i,
    output cplx16_t       [Cfg.lanes-1:0] rd_data_o,      // two cycles after rd_i
    output logic                          ecc_valid_o,    // with rd_data_o
    output omp_ecc_flag_t                 ecc_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Folds = (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
  localparam int unsigned Depth = Cfg.k_max * Folds;
  localparam int unsigned RamAddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned WordW = 39;
  localparam int unsigned Width = Lanes * WordW;

  typedef logic [RamAddrW-1:0] addr_t;

  function automatic addr_t row_addr(logic [KW-1:0] col, logic [FoldW-1:0] fold);
    return addr_t'(32'(col) * Folds + 32'(fold));
  endfunction

  // ENCODE
  logic [Width-1:0] wdata;

  for (genvar l = 0; l < Lanes; l++) begin : g_enc
    omp_secded_enc u_enc (
        .data_i(wr_data_i[l]),
        .code_o(wdata[WordW*l+:WordW])
    );
  end

  // RAM
  logic [Width-1:0] rdata;

  omp_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (rd_i || wr_i),
      .we_i   (wr_i),
      .addr_i (wr_i ? row_addr(wr_col_i, wr_fold_i) : row_addr(rd_col_i, rd_fold_i)),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic      rd_1q;
  ring_idx_t ring_idx_1q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_1q       <= 1'b0;
      ring_idx_1q <= '0;
    end else begin
      rd_1q       <= rd_i && !wr_i;
      ring_idx_1q <= rd_ring_idx_i;
    end
  end

  // DECODE
  cplx16_t [Lanes-1:0] dec_data;
  logic    [Lanes-1:0] dec_corrected;
  logic    [Lanes-1:0] dec_fatal;

  for (genvar l = 0; l < Lanes; l++) begin : g_dec
    omp_secded_dec u_dec (
        .code_i         (rdata[WordW*l+:WordW]),
        .data_o         (dec_data[l]),
        .corrected_o    (dec_corrected[l]),
        .uncorrectable_o(dec_fatal[l])
    );
  end

  always_ff @(posedge clk_i) begin
    if (rd_1q) begin
      rd_data_o <= dec_data;
    end
  end

  // one flag per row read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      ecc_valid_o         <= rd_1q && (|dec_corrected || |dec_fatal);
      ecc_o.corrected     <= |dec_corrected;
      ecc_o.uncorrectable <= |dec_fatal;
      ecc_o.ring_idx      <= ring_idx_1q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_i && wr_i))
  else $error("Q store read and write in one cycle");

  a_rd_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_i |-> 32'(rd_col_i) < Cfg.k_max && 32'(rd_fold_i) < Folds);

  a_wr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i |-> 32'(wr_col_i) < Cfg.k_max && 32'(wr_fold_i) < Folds);

  a_ecc_flag_names_a_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_o |-> ecc_o.corrected || ecc_o.uncorrectable);
`endif

endmodule
