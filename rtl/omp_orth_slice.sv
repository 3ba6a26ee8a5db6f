// One lane's residual and working-column folds with their write-back and operand selects.
module omp_orth_slice
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic         [$clog2(Cfg.lanes)-1:0] lane_i,         // this slice's lane
    // broadcast row: fold in the read cycle, rounded row one cycle ahead of the op
    input  logic         [            FoldW-1:0] row_fold_i,
    output cplx_op_t                             row_o,
    input  cplx_op_t                             row_data_i,     // selected row, rounded
    // operands and write-back, one cycle ahead
    input  omp_orth_a_e                          a_sel_i,
    input  omp_orth_b_e                          b_sel_i,
    input  logic         [            FoldW-1:0] fold_i,
    input  omp_orth_wb_e                         wb_i,
    // delayed write-backs
    input  omp_orth_wb_e                         prod_wb_i,
    input  logic         [            FoldW-1:0] prod_fold_i,
    input  omp_orth_wb_e                         acc_wb_i,
    input  logic         [            FoldW-1:0] acc_fold_i,
    // operand sources
    input  cplx16_t                              dict_data_i,
    input  cplx16_t                              q_data_i,
    input  logic                                 pilot_valid_i,
    input  logic         [        PilotRowW-1:0] pilot_row_i,
    input  logic                                 pilot_first_i,
    input  cplx16_t                              pilot_data_i,   // this lane's word of the row
    input  logic         [               MW-1:0] m_i,
    input  cplx_op_t                             coef_i,
    input  cplx_op_t                             c2_i,
    input  logic         [              OpW-1:0] scale_i,
    input  logic         [           ShiftW-1:0] scale_shift_i,
    // lane results
    input  cplx_prod_t                           prod_i,
    input  cplx_acc_t                            acc_i,
    // renormalization, one fold a cycle
    input  logic                                 renorm_i,
    input  logic         [            FoldW-1:0] renorm_fold_i,
    input  logic signed  [          KShiftW-1:0] k_i,
    // lane operands and scaled Q word
    output cplx_op_t                             lane_a_o,
    output cplx_op_t                             lane_b_o,
    output cplx16_t                              q_wr_data_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Folds = (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
  localparam int unsigned WideW = AccW + 2;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned QW = 16;
  localparam int unsigned PilotWordW = $clog2(PilotsPerRow);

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

  // REGISTERS
  cplx_op_t [Folds-1:0] rm_q;
  cplx_op_t [Folds-1:0] rm_d;
  cplx_op_t [Folds-1:0] xi_q;
  cplx_op_t [Folds-1:0] xi_d;

  // SHARED DATAPATH
  // One subtractor per source and one shifter pair serve every fold of the lane.
  cplx_op_t rm_axpy;
  cplx_op_t xi_mul;
  cplx_op_t xi_acc;
  cplx_op_t rm_renorm;

  assign rm_axpy = csub_round(rm_q[prod_fold_i], AccW'(prod_i.re), AccW'(prod_i.im));
  assign xi_mul = csub_round(xi_q[prod_fold_i], AccW'(prod_i.re), AccW'(prod_i.im));
  assign xi_acc = csub_round(xi_q[acc_fold_i], acc_i.re, acc_i.im);
  assign rm_renorm.re = renorm_one(rm_q[renorm_fold_i].re, k_i);
  assign rm_renorm.im = renorm_one(rm_q[renorm_fold_i].im, k_i);

  // FOLD WRITE-BACK
  for (genvar f = 0; f < Folds; f++) begin : g_fold
    logic [RowW-1:0] row;
    logic            pilot_hit;

    assign row = RowW'(f * Lanes) + RowW'(lane_i);
    assign pilot_hit = pilot_valid_i && pilot_row_i == row[RowW-1:PilotWordW];

    always_comb begin
      if (pilot_hit) begin
        rm_d[f] = (m_i > MW'(row)) ? ext16(pilot_data_i) : '0;
      end else if (pilot_valid_i && pilot_first_i) begin
        rm_d[f] = '0;
      end else if (prod_wb_i == OrthWbRmMul && 32'(prod_fold_i) == f) begin
        rm_d[f] = rm_axpy;
      end else if (renorm_i && 32'(renorm_fold_i) == f) begin
        rm_d[f] = rm_renorm;
      end else begin
        rm_d[f] = rm_q[f];
      end
    end

    always_comb begin
      if (wb_i == OrthWbXiCol && 32'(fold_i) == f) begin
        xi_d[f].re = op_t'(dict_data_i.re) <<< 1;
        xi_d[f].im = op_t'(dict_data_i.im) <<< 1;
      end else if (prod_wb_i == OrthWbXiMul && 32'(prod_fold_i) == f) begin
        xi_d[f] = xi_mul;
      end else if (acc_wb_i == OrthWbXiAcc && 32'(acc_fold_i) == f) begin
        xi_d[f] = xi_acc;
      end else begin
        xi_d[f] = xi_q[f];
      end
    end
  end

  // The folds hold data only; every reader is steered by the sequencer.
  always_ff @(posedge clk_i) begin
    rm_q <= rm_d;
    xi_q <= xi_d;
  end

  // BROADCAST ROW
  assign row_o = rm_q[row_fold_i];

  // SCALED Q WORD
  always_ff @(posedge clk_i) begin
    if (prod_wb_i == OrthWbScale) begin
      q_wr_data_o.re <= scale_one(prod_i.re, scale_shift_i);
      q_wr_data_o.im <= scale_one(prod_i.im, scale_shift_i);
    end
  end

  // OPERANDS
  cplx_op_t a_d;
  cplx_op_t b_d;

  always_comb begin
    case (a_sel_i)
      OrthADict: a_d = ext16(dict_data_i);
      OrthAQ:    a_d = ext16(q_data_i);
      OrthAQNew: a_d = ext16(q_wr_data_o);
      OrthARm:   a_d = rm_d[fold_i];
      OrthAXi:   a_d = xi_d[fold_i];
      default:   a_d = '0;
    endcase

    case (b_sel_i)
      OrthBRbRow:  b_d = row_data_i;
      OrthBRbFold: b_d = crb(rm_q[fold_i]);
      OrthBRm:     b_d = rm_d[fold_i];
      OrthBXi:     b_d = xi_d[fold_i];
      OrthBCoef:   b_d = coef_i;
      OrthBC2:     b_d = c2_i;
      OrthBScale:  b_d = '{re: scale_i, im: '0};
      default:     b_d = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    lane_a_o <= a_d;
    lane_b_o <= b_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_fold_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_wb_i == OrthWbRmMul && renorm_i |-> prod_fold_i != renorm_fold_i)
  else $error("residual write-back and renormalization on one fold");

  a_renorm_fold_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) renorm_i |-> 32'(renorm_fold_i) < Folds);

  a_write_back_fold_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prod_wb_i != OrthWbNone |-> 32'(prod_fold_i) < Folds) and
      (acc_wb_i != OrthWbNone |-> 32'(acc_fold_i) < Folds));
`endif

endmodule
