// Orthogonalizer and residual: lane register files, Q store, pilots and stop tests.
module omp_orth
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  omp_orth_cmd_t                  cmd_i,
    output omp_orth_stat_t                 stat_o,
    input  omp_tune_t                      tune_i,
    input  logic                           pilot_beat_valid_i,
    input  logic           [        127:0] pilot_beat_data_i,
    input  logic                           pilot_beat_last_i,
    input  logic                           dict_valid_i,
    input  cplx16_t        [Cfg.lanes-1:0] dict_data_i,
    output cplx_op_t       [Cfg.lanes-1:0] lane_a_o,
    output cplx_op_t       [Cfg.lanes-1:0] lane_b_o,
    input  logic                           prod_valid_i,
    input  cplx_prod_t     [Cfg.lanes-1:0] prod_i,
    input  cplx_acc_t      [Cfg.lanes-1:0] acc_i,
    input  logic                           sum_valid_i,
    input  cplx_sum_t                      sum_i,
    input  logic           [         15:0] sum_tag_i,
    input  logic                           pivot_valid_i,
    input  omp_pivot_t                     pivot_i
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned WideW = SumW + 1;
  localparam int unsigned RoundShift = 15;

  typedef logic signed [WideW-1:0] wide_t;

  // sat(rhu(x, 15), 18)
  function automatic logic signed [OpW-1:0] coef_round(logic signed [SumW-1:0] x);
    wide_t rounded;
    rounded = (wide_t'(x) + wide_t'(1 << (RoundShift - 1))) >>> RoundShift;
    if (rounded > wide_t'((1 << (OpW - 1)) - 1)) begin
      return OpW'((1 << (OpW - 1)) - 1);
    end else if (rounded < -wide_t'(1 << (OpW - 1))) begin
      return OpW'(-(1 << (OpW - 1)));
    end
    return OpW'(rounded);
  endfunction

  // inputs that only the sequencer or the LS unit use
  logic unused_fields;
  assign unused_fields = ^{tune_i.pivot_threshold, tune_i.reject_limit, sum_tag_i[11:KW],
                           pivot_i.s, pivot_i.rsqrt};

  // SUM DECODE
  omp_sum_tag_e          sum_kind;
  logic         [KW-1:0] sum_col;
  cplx_op_t              sum_coef;

  assign sum_kind    = omp_sum_tag_e'(sum_tag_i[15:12]);
  assign sum_col     = sum_tag_i[KW-1:0];
  assign sum_coef.re = coef_round(sum_i.re);
  assign sum_coef.im = coef_round(sum_i.im);

  // COEFFICIENTS
  // The shared registers serve the assertions. Each group of slices takes the coefficient and
  // the scale from copies of its own, written under the same enables and kept apart from
  // synthesis merging, because every slice selects them in its B operand. The reorthogonalization
  // coefficient is selected by the column issued one stage early and registered per group, and
  // a coefficient written in that cycle is passed on at once.
  localparam int unsigned Groups = orth_groups(Lanes);

  cplx_op_t                 coef_q;
  cplx_op_t [Cfg.k_max-1:0] c2_q;
  cplx_op_t                 c2_sel_q;
  logic     [      OpW-1:0] scale_q;
  logic     [   ShiftW-1:0] scale_shift_q;
  logic                     coef_load;
  logic                     c2_load;
  logic                     scale_load;
  cplx_op_t                 c2_next;

  assign coef_load  = sum_valid_i && (sum_kind == SumTagC1 || sum_kind == SumTagZ);
  assign c2_load    = cmd_i.b_sel == OrthBC2;
  assign scale_load = pivot_valid_i && pivot_i.accept;
  assign c2_next = (sum_valid_i && sum_kind == SumTagC2 && sum_col == cmd_i.coef_idx) ? sum_coef :
      c2_q[cmd_i.coef_idx];

  always_ff @(posedge clk_i) begin
    if (sum_valid_i && (sum_kind == SumTagC1 || sum_kind == SumTagZ)) begin
      coef_q <= sum_coef;
    end
    if (sum_valid_i && sum_kind == SumTagC2) begin
      c2_q[sum_col] <= sum_coef;
    end
    if (c2_load) begin
      c2_sel_q <= c2_next;
    end
    if (scale_load) begin
      scale_q       <= pivot_i.rs_mant;
      scale_shift_q <= pivot_i.rs_shift;
    end
  end

  cplx_op_t [Groups-1:0]             group_coef;
  cplx_op_t [Groups-1:0]             group_c2;
  logic     [Groups-1:0][   OpW-1:0] group_scale;
  logic     [Groups-1:0][ShiftW-1:0] group_scale_shift;

  for (genvar g = 0; g < Groups; g++) begin : g_coef_copy
    cplx_op_t              coef_copy_q;
    cplx_op_t              c2_copy_q;
    logic     [   OpW-1:0] scale_copy_q;
    logic     [ShiftW-1:0] scale_shift_copy_q;

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (coef_load) begin
        coef_copy_q <= sum_coef;
      end
      if (c2_load) begin
        c2_copy_q <= c2_next;
      end
      if (scale_load) begin
        scale_copy_q       <= pivot_i.rs_mant;
        scale_shift_copy_q <= pivot_i.rs_shift;
      end
    end

    assign group_coef[g]        = coef_copy_q;
    assign group_c2[g]          = c2_copy_q;
    assign group_scale[g]       = scale_copy_q;
    assign group_scale_shift[g] = scale_shift_copy_q;
  end

  // PILOT BUFFER
  logic                             pilot_valid;
  logic          [   PilotRowW-1:0] pilot_row;
  logic                             pilot_first;
  cplx16_t       [PilotsPerRow-1:0] pilot_data;
  logic                             pilot_ecc_valid;
  omp_ecc_flag_t                    pilot_ecc;

  omp_pilot_buf #(
      .Cfg(Cfg)
  ) u_pilot_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (pilot_beat_valid_i),
      .beat_data_i  (pilot_beat_data_i),
      .beat_last_i  (pilot_beat_last_i),
      .rd_i         (cmd_i.pilot_rd),
      .rd_row_i     (cmd_i.pilot_row),
      .rd_first_i   (cmd_i.pilot_first),
      .rd_ring_idx_i(cmd_i.ring_idx),
      .valid_o      (pilot_valid),
      .row_o        (pilot_row),
      .first_o      (pilot_first),
      .data_o       (pilot_data),
      .ecc_valid_o  (pilot_ecc_valid),
      .ecc_o        (pilot_ecc)
  );

  // Q STORE
  logic                      q_wr;
  logic          [   KW-1:0] q_wr_col;
  logic          [FoldW-1:0] q_wr_fold;
  cplx16_t       [Lanes-1:0] q_wr_data;
  cplx16_t       [Lanes-1:0] q_rd_data;
  logic                      q_ecc_valid;
  omp_ecc_flag_t             q_ecc;

  omp_qstore #(
      .Cfg(Cfg)
  ) u_qstore (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_i         (cmd_i.q_rd),
      .rd_col_i     (cmd_i.q_col),
      .rd_fold_i    (cmd_i.q_fold),
      .rd_ring_idx_i(cmd_i.ring_idx),
      .wr_i         (q_wr),
      .wr_col_i     (q_wr_col),
      .wr_fold_i    (q_wr_fold),
      .wr_data_i    (q_wr_data),
      .rd_data_o    (q_rd_data),
      .ecc_valid_o  (q_ecc_valid),
      .ecc_o        (q_ecc)
  );

  // STOP TESTS
  logic        [ Groups-1:0]              renorm;
  logic        [ Groups-1:0][KShiftW-1:0] renorm_k;
  logic                      verdict_valid;
  logic                      rise;
  logic                      below;
  logic                      stall;
  logic        [       31:0] energy;
  logic signed [    ErW-1:0] er;
  logic        [ ShiftW-1:0] search_shift;

  omp_orth_stop #(
      .Copies(Groups)
  ) u_stop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (pilot_valid && pilot_first),
      .sum_valid_i    (sum_valid_i && (sum_kind == SumTagEnergy || sum_kind == SumTagE0)),
      .e0_i           (sum_kind == SumTagE0),
      .emant_i        (sum_i.re),
      .threshold_i    (cmd_i.threshold),
      .rho_i          (tune_i.stall_ratio),
      .renorm_o       (renorm),
      .k_o            (renorm_k),
      .er_o           (er),
      .shift_o        (search_shift),
      .verdict_valid_o(verdict_valid),
      .rise_o         (rise),
      .below_o        (below),
      .stall_o        (stall),
      .energy_o       (energy)
  );

  // LANES
  omp_orth_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_sel_i    (cmd_i.row_sel),
      .row_i        (cmd_i.row),
      .a_sel_i      (cmd_i.a_sel),
      .b_sel_i      (cmd_i.b_sel),
      .fold_i       (cmd_i.fold),
      .wb_i         (cmd_i.wb),
      .wb_col_i     (cmd_i.wb_col),
      .squash_i     (cmd_i.squash),
      .dict_data_i  (dict_data_i),
      .q_data_i     (q_rd_data),
      .pilot_valid_i(pilot_valid),
      .pilot_row_i  (pilot_row),
      .pilot_first_i(pilot_first),
      .pilot_data_i (pilot_data),
      .m_i          (cmd_i.m),
      .coef_i       (group_coef),
      .c2_i         (group_c2),
      .scale_i      (group_scale),
      .group_scale_shift_i(group_scale_shift),
      .scale_shift_i(scale_shift_q),
      .prod_i       (prod_i),
      .acc_i        (acc_i),
      .renorm_i     (renorm),
      .k_i          (renorm_k),
      .lane_a_o     (lane_a_o),
      .lane_b_o     (lane_b_o),
      .q_wr_o       (q_wr),
      .q_wr_col_o   (q_wr_col),
      .q_wr_fold_o  (q_wr_fold),
      .q_wr_data_o  (q_wr_data)
  );

  // STATUS
  logic          fatal_q;
  logic          q_ecc_valid_q;
  omp_ecc_flag_t q_ecc_q;
  logic          pilot_ecc_valid_q;
  omp_ecc_flag_t pilot_ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q           <= 1'b0;
      q_ecc_valid_q     <= 1'b0;
      q_ecc_q           <= '0;
      pilot_ecc_valid_q <= 1'b0;
      pilot_ecc_q       <= '0;
    end else begin
      fatal_q           <= (q_ecc_valid && q_ecc.uncorrectable) ||
                           (pilot_ecc_valid && pilot_ecc.uncorrectable);
      q_ecc_valid_q <= q_ecc_valid;
      q_ecc_q <= q_ecc;
      pilot_ecc_valid_q <= pilot_ecc_valid;
      pilot_ecc_q <= pilot_ecc;
    end
  end

  assign stat_o = '{
          verdict_valid: verdict_valid,
          rise: rise,
          below: below,
          stall: stall,
          energy: energy,
          er: er,
          shift: search_shift,
          ecc_fatal: fatal_q,
          qstore_ecc_valid: q_ecc_valid_q,
          qstore_ecc: q_ecc_q,
          pilot_ecc_valid: pilot_ecc_valid_q,
          pilot_ecc: pilot_ecc_q
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dict_with_dict_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_lanes.opnd_q.a_sel == OrthADict || u_lanes.opnd_q.wb == OrthWbXiCol) |-> dict_valid_i)
  else $error("dictionary operand without dictionary data");

  a_prod_with_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_lanes.prod_wb.wb inside {OrthWbXiMul, OrthWbRmMul, OrthWbScale} |-> prod_valid_i)
  else $error("product write-back without a product");

  a_acc_with_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_lanes.acc_wb.wb == OrthWbXiAcc |-> $past(
      prod_valid_i
  ))
  else $error("accumulator write-back without a MAC");

  a_coef_column_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_valid_i && sum_kind == SumTagC2 |-> 32'(sum_col) < Cfg.k_max);

  // The selected reorthogonalization coefficient is registered a cycle ahead of its operand,
  // and must be what its column holds in the operand cycle.
  a_c2_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_lanes.opnd_q.b_sel == OrthBC2 |-> c2_sel_q == c2_q[$past(cmd_i.coef_idx)])
  else $error("reorthogonalization coefficient differs from its column");

  // The copies hold data with no reset, so they are compared in the cycles the slices use them.
  for (genvar g = 0; g < Groups; g++) begin : g_coef_check
    a_coef_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (u_lanes.opnd_q.b_sel != OrthBCoef || group_coef[g] == coef_q) &&
        (u_lanes.opnd_q.b_sel != OrthBC2 || group_c2[g] == c2_sel_q) &&
        (u_lanes.opnd_q.b_sel != OrthBScale || group_scale[g] == scale_q) &&
        (u_lanes.prod_wb.wb != OrthWbScale || group_scale_shift[g] == scale_shift_q))
    else $error("group %0d copy of the coefficients differs from the shared one", g);
  end

  a_c2_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.b_sel == OrthBC2 |-> 32'(cmd_i.coef_idx) < Cfg.k_max);

  a_pilot_idle_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_beat_valid_i |-> !cmd_i.pilot_rd);
`endif

endmodule
