// Lane slices of the residual and working column with their shared write-back control.
module omp_orth_lanes
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // broadcast row select, four cycles ahead of the op
    input  logic                                          row_sel_i,
    input  logic         [                      RowW-1:0] row_i,
    // operands and write-back, two cycles ahead
    input  omp_orth_a_e                                   a_sel_i,
    input  omp_orth_b_e                                   b_sel_i,
    input  logic         [                     FoldW-1:0] fold_i,
    input  omp_orth_wb_e                                  wb_i,
    input  logic         [                        KW-1:0] wb_col_i,
    input  logic                                          squash_i,         // slot pipe squash
    // operand sources
    input  cplx16_t      [                 Cfg.lanes-1:0] dict_data_i,
    input  cplx16_t      [                 Cfg.lanes-1:0] q_data_i,
    input  logic                                          pilot_valid_i,
    input  logic         [                 PilotRowW-1:0] pilot_row_i,
    input  logic                                          pilot_first_i,
    input  cplx16_t      [              PilotsPerRow-1:0] pilot_data_i,
    input  logic         [                        MW-1:0] m_i,
    // coefficients and scale, one copy per group of slices
    input  cplx_op_t     [    orth_groups(Cfg.lanes)-1:0] coef_i,
    input  cplx_op_t     [    orth_groups(Cfg.lanes)-1:0] c2_i,
    input  logic         [    orth_groups(Cfg.lanes)-1:0][   OpW-1:0] scale_i,
    input  logic         [    orth_groups(Cfg.lanes)-1:0][ShiftW-1:0] group_scale_shift_i,
    input  logic         [                    ShiftW-1:0] scale_shift_i,    // shared copy
    // lane results
    input  cplx_prod_t   [                 Cfg.lanes-1:0] prod_i,
    input  cplx_acc_t    [                 Cfg.lanes-1:0] acc_i,
    // renormalization, one copy per group of slices
    input  logic         [orth_groups(Cfg.lanes)-1:0]              renorm_i,
    input  logic         [orth_groups(Cfg.lanes)-1:0][KShiftW-1:0] k_i,  // two's complement
    // lane operands
    output cplx_op_t     [                 Cfg.lanes-1:0] lane_a_o,
    output cplx_op_t     [                 Cfg.lanes-1:0] lane_b_o,
    // scaled Q column
    output logic                                          q_wr_o,
    output logic         [                        KW-1:0] q_wr_col_o,
    output logic         [                     FoldW-1:0] q_wr_fold_o,
    output cplx16_t      [                 Cfg.lanes-1:0] q_wr_data_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = orth_groups(Lanes);
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned GroupLaneW = $clog2(OrthGroupLanes);
  localparam int unsigned Folds = (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
  localparam int unsigned ProdStage = LaneMulLatency + 1;  // operand cycle to product
  localparam int unsigned AccStage = LaneAccLatency + 1;  // operand cycle to accumulator
  localparam int unsigned WideW = OpW + 2;
  localparam int unsigned QW = 16;

  typedef logic signed [OpW-1:0] op_t;
  typedef logic signed [WideW-1:0] wide_t;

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

  // OPERAND STAGE
  // The operands and write-back come one slot stage early and are registered here, the shared
  // copy for the write-back pipeline and the assertions and one copy per group for the slices.
  // A squash drops the slot entering the operand stage, and the result write-back of the op in
  // it. The column write-back needs no lane result and is left alone, to keep the squash off
  // the select of every working-column register.
  typedef struct packed {
    omp_orth_a_e      a_sel;
    omp_orth_b_e      b_sel;
    logic [FoldW-1:0] fold;
    omp_orth_wb_e     wb;
  } opnd_t;

  opnd_t            opnd_d;
  opnd_t            opnd_q;
  logic  [KW-1:0]   opnd_col_q;
  logic             opnd_result_wb;
  omp_orth_wb_e     opnd_wb_live;

  assign opnd_d = squash_i ? '{a_sel: OrthANone, b_sel: OrthBNone, fold: fold_i, wb: OrthWbNone} :
      '{a_sel: a_sel_i, b_sel: b_sel_i, fold: fold_i, wb: wb_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_q     <= '{a_sel: OrthANone, b_sel: OrthBNone, fold: '0, wb: OrthWbNone};
      opnd_col_q <= '0;
    end else begin
      opnd_q     <= opnd_d;
      opnd_col_q <= wb_col_i;
    end
  end

  assign opnd_result_wb = opnd_q.wb inside {OrthWbXiMul, OrthWbXiAcc, OrthWbRmMul, OrthWbScale};
  assign opnd_wb_live = (squash_i && opnd_result_wb) ? OrthWbNone : opnd_q.wb;

  // PILOTS AND SHAPE
  // The pilot row reaches the slices one cycle after the buffer presents it. The energy DOT that
  // follows the last row takes the residual's next state, so it meets the row in time.
  logic                             pilot_valid_q;
  logic          [   PilotRowW-1:0] pilot_row_q;
  logic                             pilot_first_q;
  logic          [          MW-1:0] m_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_valid_q <= 1'b0;
      pilot_row_q   <= '0;
      pilot_first_q <= 1'b0;
      m_q           <= '0;
    end else begin
      pilot_valid_q <= pilot_valid_i;
      pilot_row_q   <= pilot_row_i;
      pilot_first_q <= pilot_first_i;
      m_q           <= m_i;
    end
  end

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
      wb_q[1] <= '{wb: opnd_wb_live, fold: opnd_q.fold, col: opnd_col_q};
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

  // BROADCAST ROW SELECT
  // Fold and lane of the row, for the read in the next cycle. The shared copy serves the
  // assertions only.
  logic                 row_read_q;
  logic [     RowW-1:0] row_read_q_row;
  logic [    FoldW-1:0] row_read_fold;
  logic [GroupLaneW-1:0] row_read_lane;
  logic [   GroupW-1:0] row_read_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_read_q     <= 1'b0;
      row_read_q_row <= '0;
    end else begin
      row_read_q     <= row_sel_i;
      row_read_q_row <= row_i;
    end
  end

  assign row_read_fold  = FoldW'(row_read_q_row >> LaneW);
  assign row_read_lane  = row_read_q_row[GroupLaneW-1:0];
  assign row_read_group = GroupW'(32'(row_read_q_row[LaneW-1:0]) >> GroupLaneW);

  // BROADCAST ROW
  // Group select and rounding, registered once per group of slices.
  cplx_op_t [ Lanes-1:0] slice_row;
  cplx_op_t [Groups-1:0] group_row_element;
  cplx_op_t              row_element;
  cplx_op_t              row_rounded;

  always_comb begin
    row_element = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      row_element |= group_row_element[g];
    end
  end

  assign row_rounded = crb(row_element);

  // GROUP COPIES
  // The slices take the operand selects, the write-back, the renormalization flag and fold, the
  // shift, the pilot row and the row select in the cycle they are used, deep in their
  // datapaths, so each group of OrthGroupLanes slices takes them from flops of its own. The
  // flops carry keep, because synthesis would otherwise merge them back into one. The shared
  // registers above drive only the write-back pipeline, the Q write control and the
  // assertions.
  typedef struct packed {
    opnd_t                         opnd;
    wb_t                           prod;
    wb_t                           acc;
    logic                          renorm;
    logic [FoldW-1:0]              renorm_fold;
    logic                          pilot_valid;
    logic [PilotRowW-1:0]          pilot_row;
    logic                          pilot_first;
    logic [MW-1:0]                 m;
    logic [FoldW-1:0]              row_fold;
    logic [GroupLaneW-1:0]         row_lane;
  } group_t;

  group_t   [      Groups-1:0] group;
  logic     [      Groups-1:0] group_row_hit;
  cplx16_t  [      Groups-1:0][PilotsPerRow-1:0] group_pilot_data;
  cplx_op_t [      Groups-1:0] group_row;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    opnd_t                        opnd_copy_q;
    wb_t      [AccStage:ProdStage] wb_copy_q;
    logic                         sweep_busy_q;
    logic     [      FoldW-1:0]   sweep_fold_q;
    logic                         pilot_valid_copy_q;
    logic     [  PilotRowW-1:0]   pilot_row_copy_q;
    logic                         pilot_first_copy_q;
    logic     [         MW-1:0]   m_copy_q;
    cplx16_t  [PilotsPerRow-1:0]  pilot_data_copy_q;
    logic                         row_hit_q;
    logic     [      FoldW-1:0]   row_fold_q;
    logic     [ GroupLaneW-1:0]   row_lane_q;
    cplx_op_t                     row_element_q;
    cplx_op_t                     row_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opnd_copy_q   <= '{a_sel: OrthANone, b_sel: OrthBNone, fold: '0, wb: OrthWbNone};
        wb_copy_q     <= '0;
        sweep_busy_q  <= 1'b0;
        sweep_fold_q  <= '0;
        pilot_valid_copy_q <= 1'b0;
        pilot_row_copy_q   <= '0;
        pilot_first_copy_q <= 1'b0;
        m_copy_q      <= '0;
        row_hit_q     <= 1'b0;
        row_fold_q    <= '0;
        row_lane_q    <= '0;
      end else begin
        opnd_copy_q          <= opnd_d;
        wb_copy_q[ProdStage] <= wb_q[ProdStage-1];
        for (int unsigned s = ProdStage + 1; s <= AccStage; s++) begin
          wb_copy_q[s] <= wb_copy_q[s-1];
        end
        if (renorm_i[g]) begin
          sweep_busy_q <= Folds > 1;
          sweep_fold_q <= FoldW'(1);
        end else if (sweep_busy_q) begin
          sweep_fold_q <= sweep_fold_q + 1'b1;
          if (32'(sweep_fold_q) == Folds - 1) begin
            sweep_busy_q <= 1'b0;
          end
        end
        pilot_valid_copy_q <= pilot_valid_i;
        pilot_row_copy_q   <= pilot_row_i;
        pilot_first_copy_q <= pilot_first_i;
        m_copy_q      <= m_i;
        row_hit_q     <= row_sel_i && (32'(row_i[LaneW-1:0]) >> GroupLaneW) == g;
        row_fold_q    <= FoldW'(row_i >> LaneW);
        row_lane_q    <= row_i[GroupLaneW-1:0];
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (pilot_valid_i) begin
        pilot_data_copy_q <= pilot_data_i;
      end
    end

    // Only the group that holds the row passes its element on, so the next stage is an OR.
    cplx_op_t [OrthGroupLanes-1:0] lane_rows;

    assign lane_rows = slice_row[g*OrthGroupLanes+:OrthGroupLanes];

    always_ff @(posedge clk_i) begin
      row_element_q <= row_hit_q ? lane_rows[row_lane_q] : '0;
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      row_q <= row_rounded;
    end

    assign group[g] = '{
            opnd: opnd_copy_q,
            prod: wb_copy_q[ProdStage],
            acc: wb_copy_q[AccStage],
            renorm: renorm_i[g] || sweep_busy_q,
            renorm_fold: renorm_i[g] ? '0 : sweep_fold_q,
            pilot_valid: pilot_valid_copy_q,
            pilot_row: pilot_row_copy_q,
            pilot_first: pilot_first_copy_q,
            m: m_copy_q,
            row_fold: row_fold_q,
            row_lane: row_lane_q
        };
    assign group_row_hit[g]     = row_hit_q;
    assign group_pilot_data[g]  = pilot_data_copy_q;
    assign group_row_element[g] = row_element_q;
    assign group_row[g]         = row_q;
  end

  // RENORMALIZATION SWEEP
  // Fold 0 is shifted in the cycle of renorm_i and each later fold one cycle after the one before,
  // the order and rate at which a search reads them. The first search row may read fold 0 in the
  // next cycle, so the sweep must not start any later.
  logic             renorm_busy_q;
  logic [FoldW-1:0] renorm_fold_q;
  logic             renorm;
  logic [FoldW-1:0] renorm_fold;

  assign renorm      = renorm_i[0] || renorm_busy_q;
  assign renorm_fold = renorm_i[0] ? '0 : renorm_fold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renorm_busy_q <= 1'b0;
      renorm_fold_q <= '0;
    end else if (renorm_i[0]) begin
      renorm_busy_q <= Folds > 1;
      renorm_fold_q <= FoldW'(1);
    end else if (renorm_busy_q) begin
      renorm_fold_q <= renorm_fold_q + 1'b1;
      if (32'(renorm_fold_q) == Folds - 1) begin
        renorm_busy_q <= 1'b0;
      end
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

  // SLICES
  // A fold starts on a pilot row boundary, so a lane always takes the same word of a pilot row.
  for (genvar l = 0; l < Lanes; l++) begin : g_slice
    localparam int unsigned G = l / OrthGroupLanes;

    omp_orth_slice #(
        .Cfg(Cfg)
    ) u_slice (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .lane_i       (LaneW'(l)),
        .row_fold_i   (group[G].row_fold),
        .row_o        (slice_row[l]),
        .row_data_i   (group_row[G]),
        .a_sel_i      (group[G].opnd.a_sel),
        .b_sel_i      (group[G].opnd.b_sel),
        .fold_i       (group[G].opnd.fold),
        .wb_i         (group[G].opnd.wb),
        .prod_wb_i    (group[G].prod.wb),
        .prod_fold_i  (group[G].prod.fold),
        .acc_wb_i     (group[G].acc.wb),
        .acc_fold_i   (group[G].acc.fold),
        .dict_data_i  (dict_data_i[l]),
        .q_data_i     (q_data_i[l]),
        .pilot_valid_i(group[G].pilot_valid),
        .pilot_row_i  (group[G].pilot_row),
        .pilot_first_i(group[G].pilot_first),
        .pilot_data_i (group_pilot_data[G][l%PilotsPerRow]),
        .m_i          (group[G].m),
        .coef_i       (coef_i[G]),
        .c2_i         (c2_i[G]),
        .scale_i      (scale_i[G]),
        .scale_shift_i(group_scale_shift_i[G]),
        .prod_i       (prod_i[l]),
        .acc_i        (acc_i[l]),
        .renorm_i     (group[G].renorm),
        .renorm_fold_i(group[G].renorm_fold),
        .k_i          (k_i[G]),
        .lane_a_o     (lane_a_o[l]),
        .lane_b_o     (lane_b_o[l]),
        .q_wr_data_o  (q_wr_data_o[l])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Lanes % PilotsPerRow != 0) begin : g_lanes_check
    $error("lane count must be a multiple of the pilot row");
  end

  if (Lanes % OrthGroupLanes != 0 || OrthGroupLanes % PilotsPerRow != 0) begin : g_group_size_check
    $error("a group of slices must hold whole pilot rows and the lanes whole groups");
  end

  a_one_residual_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pilot_valid_q, prod_wb.wb == OrthWbRmMul, renorm_i[0]}
  ))
  else $error("two writers of the residual in one cycle");

  a_one_column_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {opnd_q.wb == OrthWbXiCol, prod_wb.wb == OrthWbXiMul, acc_wb.wb == OrthWbXiAcc}
  ))
  else $error("two writers of the working column in one cycle");

  a_pilot_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_valid_q |-> !renorm_busy_q)
  else $error("pilot load during a renormalization sweep");

  a_renorm_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) renorm_i[0] |-> !renorm_busy_q)
  else $error("renormalization restarted during a sweep");

  // A fold at or past the sweep's fold still holds the residual before this renormalization.
  a_row_renormalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_read_q && renorm |-> row_read_fold < renorm_fold)
  else $error("broadcast row read from a fold not yet renormalized");

  a_operand_renormalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      renorm |-> (opnd_q.b_sel != OrthBRbFold || opnd_q.fold < renorm_fold) &&
      (!(opnd_q.a_sel == OrthARm || opnd_q.b_sel == OrthBRm) || opnd_q.fold <= renorm_fold))
  else $error("residual operand read from a fold not yet renormalized");

  a_write_back_renormalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      renorm && prod_wb.wb == OrthWbRmMul |-> prod_wb.fold < renorm_fold)
  else $error("residual write-back on a fold not yet renormalized");

  a_fold_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (opnd_q.a_sel inside {OrthARm, OrthAXi} || opnd_q.b_sel inside {OrthBRbFold, OrthBRm, OrthBXi} ||
       opnd_q.wb != OrthWbNone) |-> 32'(opnd_q.fold) < Folds);

  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_sel_i |-> 32'(row_i) < Cfg.m_max);

  // Every group's copies follow the shared registers, pipeline and sweep, and the shift is one
  // value.
  for (genvar g = 0; g < Groups; g++) begin : g_group_check
    a_group_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        group[g] == group_t'{
            opnd: opnd_q,
            prod: prod_wb,
            acc: acc_wb,
            renorm: renorm,
            renorm_fold: renorm_fold,
            pilot_valid: pilot_valid_q,
            pilot_row: pilot_row_q,
            pilot_first: pilot_first_q,
            m: m_q,
            row_fold: row_read_fold,
            row_lane: row_read_lane
        } &&
        group_row_hit[g] == (row_read_q && 32'(row_read_group) == g) &&
        renorm_i[g] == renorm_i[0] && k_i[g] == k_i[0])
    else $error("group %0d copy of the slice controls differs from the shared one", g);

    a_group_pilot_data_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pilot_valid_q |-> group_pilot_data[g] == $past(pilot_data_i))
    else $error("group %0d copy of the pilot row differs from the buffer's", g);
  end

  a_pilot_shape_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_valid_q |-> m_q == m_i)
  else $error("job shape changed during its pilot load");

  // BROADCAST ROW SHADOW
  // Every group's row register must hold the rounded element of the row selected three cycles
  // before, as the residual held it in the read cycle.
  cplx_op_t [Lanes-1:0][Folds-1:0] residual_view;
  cplx_op_t                        shadow_row_q;
  cplx_op_t                        shadow_row_2q;
  logic                            shadow_valid_q;
  logic                            shadow_valid_2q;

  for (genvar l = 0; l < Lanes; l++) begin : g_residual_view
    assign residual_view[l] = g_slice[l].u_slice.rm_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q  <= 1'b0;
      shadow_valid_2q <= 1'b0;
    end else begin
      shadow_valid_q  <= row_read_q;
      shadow_valid_2q <= shadow_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_row_q  <= crb(residual_view[row_read_q_row[LaneW-1:0]][row_read_fold]);
    shadow_row_2q <= shadow_row_q;
  end

  for (genvar g = 0; g < Groups; g++) begin : g_row_check
    a_row_broadcast :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shadow_valid_2q |-> group_row[g] == shadow_row_2q)
    else $error("group %0d broadcast row differs from the residual's row", g);
  end

  a_scale_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_wb.wb == OrthWbScale |-> scale_shift_i >= 1 && scale_shift_i <= 23);
`endif

endmodule
