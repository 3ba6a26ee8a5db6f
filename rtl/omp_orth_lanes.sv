// Per-lane residual and working-column register files, lane operands and write-back.
module omp_orth_lanes
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // broadcast row, two cycles ahead of the op
    input  logic                            row_sel_i,
    input  logic         [        RowW-1:0] row_i,
    // operands and write-back, one cycle ahead
    input  omp_orth_a_e                     a_sel_i,
    input  omp_orth_b_e                     b_sel_i,
    input  logic         [       FoldW-1:0] fold_i,
    input  omp_orth_wb_e                    wb_i,
    input  logic         [          KW-1:0] wb_col_i,
    // operand sources
    input  cplx16_t      [   Cfg.lanes-1:0] dict_data_i,
    input  cplx16_t      [   Cfg.lanes-1:0] q_data_i,
    input  logic                            pilot_valid_i,
    input  logic         [   PilotRowW-1:0] pilot_row_i,
    input  logic                            pilot_first_i,
    input  cplx16_t      [PilotsPerRow-1:0] pilot_data_i,
    input  logic         [          MW-1:0] m_i,
    input  cplx_op_t                        coef_i,
    input  cplx_op_t                        c2_i,
    input  logic         [         OpW-1:0] scale_i,
    input  logic         [      ShiftW-1:0] scale_shift_i,
    // lane results
    input  cplx_prod_t   [   Cfg.lanes-1:0] prod_i,
    input  cplx_acc_t    [   Cfg.lanes-1:0] acc_i,
    // renormalization
    input  logic                            renorm_i,
    input  logic signed  [     KShiftW-1:0] k_i,
    // lane operands
    output cplx_op_t     [   Cfg.lanes-1:0] lane_a_o,
    output cplx_op_t     [   Cfg.lanes-1:0] lane_b_o,
    // scaled Q column
    output logic                            q_wr_o,
    output logic         [          KW-1:0] q_wr_col_o,
    output logic         [       FoldW-1:0] q_wr_fold_o,
    output cplx16_t      [   Cfg.lanes-1:0] q_wr_data_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Folds = (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
  localparam int unsigned ProdStage = LaneMulLatency + 1;  // operand cycle to product
  localparam int unsigned AccStage = LaneAccLatency + 1;  // operand cycle to accumulator
  localparam int unsigned WideW = AccW + 2;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned QW = 16;

  typedef logic signed [OpW-1:0] op_t;
  typedef logic signed [WideW-1:0] wide_t;

  // ARITHMETIC
  function automatic op_t sat_op(wide_t x);
    if (x > wide_t'((1 << (OpW - 1)) - 1)) begin
      return op_t'((1 << (OpW - 1)) - 1);
    end else if (x < -wide_t'(1 << (OpW - 1))) begin
      return op_t'(-(1 << (OpW - 1)));
    end
    return op_t'(x);
  endfunction

  // sat(x - rhu(p, 15), 18)
  function automatic op_t sub_round(op_t x, logic signed [AccW-1:0] p);
    wide_t rounded;
    rounded = (wide_t'(p) + wide_t'(1 << (RoundShift - 1))) >>> RoundShift;
    return sat_op(wide_t'(x) - rounded);
  endfunction

  function automatic cplx_op_t csub_round(cplx_op_t x, logic signed [AccW-1:0] p_re,
                                          logic signed [AccW-1:0] p_im);
    cplx_op_t r;
    r.re = sub_round(x.re, p_re);
    r.im = sub_round(x.im, p_im);
    return r;
  endfunction

  // sat(rhu(x, 2), 16), sign-extended to the operand width
  function automatic op_t rb_round(op_t x);
    wide_t rounded;
    rounded = (wide_t'(x) + wide_t'(2)) >>> 2;
    if (rounded > wide_t'((1 << (QW - 1)) - 1)) begin
      return op_t'((1 << (QW - 1)) - 1);
    end
    return op_t'(rounded);
  endfunction

  function automatic cplx_op_t crb(cplx_op_t x);
    cplx_op_t r;
    r.re = rb_round(x.re);
    r.im = rb_round(x.im);
    return r;
  endfunction

  function automatic cplx_op_t ext16(cplx16_t x);
    cplx_op_t r;
    r.re = op_t'(x.re);
    r.im = op_t'(x.im);
    return r;
  endfunction

  // Left shifts never overflow because renormalization keeps the energy below 2^34.
  function automatic op_t renorm_one(op_t x, logic signed [KShiftW-1:0] k);
    wide_t wide;
    int    right;
    if (k >= 0) begin
      return op_t'(wide_t'(x) <<< k);
    end
    right = -int'(k);
    wide  = (wide_t'(x) + (wide_t'(1) <<< (right - 1))) >>> right;
    return sat_op(wide);
  endfunction

  // sat(rhu(p, t), 16)
  function automatic logic signed [QW-1:0] scale_one(logic signed [ProdW-1:0] p,
                                                     logic [ShiftW-1:0] t);
    wide_t wide;
    wide = (wide_t'(p) + (wide_t'(1) <<< (t - 1'b1))) >>> t;
    if (wide > wide_t'((1 << (QW - 1)) - 1)) begin
      return QW'((1 << (QW - 1)) - 1);
    end else if (wide < -wide_t'(1 << (QW - 1))) begin
      return QW'(-(1 << (QW - 1)));
    end
    return QW'(wide);
  endfunction

  // WRITE-BACK PIPELINE
  typedef struct packed {
    omp_orth_wb_e     wb;
    logic [FoldW-1:0] fold;
    logic [KW-1:0]    col;
  } wb_t;

  wb_t [AccStage:1] wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q <= '0;
    end else begin
      wb_q[1] <= '{wb: wb_i, fold: fold_i, col: wb_col_i};
      for (int unsigned s = 2; s <= AccStage; s++) begin
        wb_q[s] <= wb_q[s-1];
      end
    end
  end

  wb_t prod_wb;
  wb_t acc_wb;

  assign prod_wb = wb_q[ProdStage];
  assign acc_wb  = wb_q[AccStage];

  logic unused_acc_col;
  assign unused_acc_col = ^acc_wb.col;

  // LANE WRITE-BACK VALUES
  // One subtractor per lane and source; the fold only steers which register takes the result.
  cplx_op_t [Lanes-1:0] rm_axpy;
  cplx_op_t [Lanes-1:0] xi_mul;
  cplx_op_t [Lanes-1:0] xi_acc;
  cplx_op_t [Folds-1:0][Lanes-1:0] rm_q;
  cplx_op_t [Folds-1:0][Lanes-1:0] rm_d;
  cplx_op_t [Folds-1:0][Lanes-1:0] xi_q;
  cplx_op_t [Folds-1:0][Lanes-1:0] xi_d;

  // LANE VIEWS
  // Every fold select below picks from one lane's own registers. Indexed fold first, the
  // select would copy a whole row of the register file for each lane, which took
  // synthesis several gigabytes at 128 lanes.
  cplx_op_t [Lanes-1:0][Folds-1:0] rm_q_lane;
  cplx_op_t [Lanes-1:0][Folds-1:0] rm_d_lane;
  cplx_op_t [Lanes-1:0][Folds-1:0] xi_q_lane;
  cplx_op_t [Lanes-1:0][Folds-1:0] xi_d_lane;

  for (genvar l = 0; l < Lanes; l++) begin : g_view
    for (genvar f = 0; f < Folds; f++) begin : g_fold
      assign rm_q_lane[l][f] = rm_q[f][l];
      assign rm_d_lane[l][f] = rm_d[f][l];
      assign xi_q_lane[l][f] = xi_q[f][l];
      assign xi_d_lane[l][f] = xi_d[f][l];
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_wb
    assign rm_axpy[l] = csub_round(
        rm_q_lane[l][prod_wb.fold], AccW'(prod_i[l].re), AccW'(prod_i[l].im)
    );
    assign xi_mul[l] = csub_round(
        xi_q_lane[l][prod_wb.fold], AccW'(prod_i[l].re), AccW'(prod_i[l].im)
    );
    assign xi_acc[l] = csub_round(xi_q_lane[l][acc_wb.fold], acc_i[l].re, acc_i[l].im);
  end

  // RESIDUAL AND WORKING COLUMN
  for (genvar f = 0; f < Folds; f++) begin : g_fold
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      localparam int unsigned Row = f * Lanes + l;
      localparam int unsigned PilotRow = Row / PilotsPerRow;
      localparam int unsigned PilotWord = Row % PilotsPerRow;

      logic pilot_hit;

      assign pilot_hit = pilot_valid_i && 32'(pilot_row_i) == PilotRow;

      always_comb begin
        if (pilot_hit) begin
          rm_d[f][l] = (32'(m_i) > Row) ? ext16(pilot_data_i[PilotWord]) : '0;
        end else if (pilot_valid_i && pilot_first_i) begin
          rm_d[f][l] = '0;
        end else if (prod_wb.wb == OrthWbRmMul && 32'(prod_wb.fold) == f) begin
          rm_d[f][l] = rm_axpy[l];
        end else if (renorm_i) begin
          rm_d[f][l].re = renorm_one(rm_q[f][l].re, k_i);
          rm_d[f][l].im = renorm_one(rm_q[f][l].im, k_i);
        end else begin
          rm_d[f][l] = rm_q[f][l];
        end
      end

      always_comb begin
        if (wb_i == OrthWbXiCol && 32'(fold_i) == f) begin
          xi_d[f][l].re = op_t'(dict_data_i[l].re) <<< 1;
          xi_d[f][l].im = op_t'(dict_data_i[l].im) <<< 1;
        end else if (prod_wb.wb == OrthWbXiMul && 32'(prod_wb.fold) == f) begin
          xi_d[f][l] = xi_mul[l];
        end else if (acc_wb.wb == OrthWbXiAcc && 32'(acc_wb.fold) == f) begin
          xi_d[f][l] = xi_acc[l];
        end else begin
          xi_d[f][l] = xi_q[f][l];
        end
      end
    end
  end

  // The register files hold data only; every reader is steered by the sequencer.
  always_ff @(posedge clk_i) begin
    rm_q <= rm_d;
    xi_q <= xi_d;
  end

  // BROADCAST ROW
  cplx_op_t row_q;

  always_ff @(posedge clk_i) begin
    if (row_sel_i) begin
      row_q <= crb(rm_q[row_i>>LaneW][row_i[LaneW-1:0]]);
    end
  end

  // SCALED Q COLUMN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_o      <= 1'b0;
      q_wr_col_o  <= '0;
      q_wr_fold_o <= '0;
    end else begin
      q_wr_o      <= prod_wb.wb == OrthWbScale;
      q_wr_col_o  <= prod_wb.col;
      q_wr_fold_o <= prod_wb.fold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_wb.wb == OrthWbScale) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        q_wr_data_o[l].re <= scale_one(prod_i[l].re, scale_shift_i);
        q_wr_data_o[l].im <= scale_one(prod_i[l].im, scale_shift_i);
      end
    end
  end

  // OPERANDS
  cplx_op_t [Lanes-1:0] a_d;
  cplx_op_t [Lanes-1:0] b_d;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      unique case (a_sel_i)
        OrthADict: a_d[l] = ext16(dict_data_i[l]);
        OrthAQ:    a_d[l] = ext16(q_data_i[l]);
        OrthAQNew: a_d[l] = ext16(q_wr_data_o[l]);
        OrthARm:   a_d[l] = rm_d_lane[l][fold_i];
        OrthAXi:   a_d[l] = xi_d_lane[l][fold_i];
        default:   a_d[l] = '0;
      endcase

      unique case (b_sel_i)
        OrthBRbRow:  b_d[l] = row_q;
        OrthBRbFold: b_d[l] = crb(rm_q_lane[l][fold_i]);
        OrthBRm:     b_d[l] = rm_d_lane[l][fold_i];
        OrthBXi:     b_d[l] = xi_d_lane[l][fold_i];
        OrthBCoef:   b_d[l] = coef_i;
        OrthBC2:     b_d[l] = c2_i;
        OrthBScale:  b_d[l] = '{re: scale_i, im: '0};
        default:     b_d[l] = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    lane_a_o <= a_d;
    lane_b_o <= b_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_residual_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pilot_valid_i, prod_wb.wb == OrthWbRmMul, renorm_i}
  ))
  else $error("two writers of the residual in one cycle");

  a_one_column_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wb_i == OrthWbXiCol, prod_wb.wb == OrthWbXiMul, acc_wb.wb == OrthWbXiAcc}
  ))
  else $error("two writers of the working column in one cycle");

  a_fold_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (a_sel_i inside {OrthARm, OrthAXi} || b_sel_i inside {OrthBRbFold, OrthBRm, OrthBXi} ||
       wb_i != OrthWbNone) |-> 32'(fold_i) < Folds);

  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_sel_i |-> 32'(row_i) < Cfg.m_max);

  a_scale_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_wb.wb == OrthWbScale |-> scale_shift_i >= 1 && scale_shift_i <= 18);
`endif

endmodule
