// Sequencer slot pipe: dictionary reads, orthogonalizer commands and the lane op register.
module omp_seq_pipe
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  omp_seq_slot_t                 inj_i,              // enters stage 0
    input  omp_seq_slot_t                 inj_late_i,         // enters the late stage
    input  logic                          squash_i,           // drop every slot in the pipe
    input  omp_job_t                      job_i,
    input  logic          [Cfg.n_max-1:0] mask_i,
    input  logic          [   ShiftW-1:0] shift_i,
    output logic                          dict_rd_valid_o,
    output omp_dict_rd_t                  dict_rd_o,
    output omp_orth_cmd_t                 orth_cmd_o,
    output logic                          lane_op_valid_o,
    output omp_lane_op_t                  lane_op_o,
    output logic          [Cfg.lanes-1:0] lane_mask_o,
    output logic                          pilot_read_last_o,  // last pilot row is read
    output logic                          spec_read_o         // read of a speculative search
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = Cfg.n_max / Cfg.lanes;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Stages = 6;  // ahead of the lane op register
  localparam int unsigned RowStage = 2;  // broadcast row select
  localparam int unsigned ReadStage = 3;  // Q store and pilot reads
  localparam int unsigned LateStage = 4;
  localparam int unsigned OperandStage = 5;
  localparam int unsigned GroupStage = OperandStage - 1;  // operands to the group copies

  // PIPE
  omp_seq_slot_t [Stages-1:0] slot_q;
  logic          [Stages-1:0] slot_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q[0] <= inj_i.valid && !squash_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        slot_valid_q[s] <= slot_valid_q[s-1] && !squash_i;
      end
      if (inj_late_i.valid && !squash_i) begin
        slot_valid_q[LateStage] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[0] <= inj_i;
    for (int unsigned s = 1; s < Stages; s++) begin
      slot_q[s] <= slot_q[s-1];
    end
    if (inj_late_i.valid) begin
      slot_q[LateStage] <= inj_late_i;
    end
  end

  omp_seq_slot_t st_dict;
  omp_seq_slot_t st_row;
  omp_seq_slot_t st_read;
  omp_seq_slot_t st_group;
  omp_seq_slot_t st_opnd;

  assign st_dict = slot_q[0];
  assign st_row = slot_q[RowStage];
  assign st_read = slot_q[ReadStage];
  assign st_group = slot_q[GroupStage];
  assign st_opnd = slot_q[OperandStage];

  // DICTIONARY READ
  assign dict_rd_valid_o = slot_valid_q[0] && st_dict.dict_rd;
  assign dict_rd_o = '{
          kind: st_dict.dict_kind,
          slot: job_i.slot,
          row: st_dict.dict_row,
          atom: st_dict.dict_atom,
          fold: st_dict.dict_fold,
          m: job_i.m,
          n: job_i.n,
          ring_idx: job_i.ring_idx
      };
  assign spec_read_o = dict_rd_valid_o && st_dict.spec;

  // ORTHOGONALIZER COMMAND
  // The operands and write-back leave one stage ahead of the operand stage, and the
  // orthogonalizer registers them once per group of slices. The squash goes with them, so that
  // it drops there exactly what it drops in the pipe: the slot entering the operand stage and
  // the result write-back of the lane op it drops at the lane op register.
  assign pilot_read_last_o = slot_valid_q[ReadStage] && st_read.pilot_rd && st_read.pilot_last;

  always_comb begin
    orth_cmd_o             = '0;
    orth_cmd_o.row_sel     = slot_valid_q[RowStage] && st_row.row_sel;
    orth_cmd_o.row         = st_row.row;
    orth_cmd_o.q_rd        = slot_valid_q[ReadStage] && st_read.q_rd;
    orth_cmd_o.q_col       = st_read.q_col;
    orth_cmd_o.q_fold      = st_read.q_fold;
    orth_cmd_o.pilot_rd    = slot_valid_q[ReadStage] && st_read.pilot_rd;
    orth_cmd_o.pilot_first = st_read.pilot_first;
    orth_cmd_o.pilot_row   = st_read.pilot_row;
    orth_cmd_o.a_sel       = slot_valid_q[GroupStage] ? st_group.a_sel : OrthANone;
    orth_cmd_o.b_sel       = slot_valid_q[GroupStage] ? st_group.b_sel : OrthBNone;
    orth_cmd_o.fold        = st_group.fold;
    orth_cmd_o.coef_idx    = st_group.coef_idx;
    orth_cmd_o.wb          = slot_valid_q[GroupStage] ? st_group.wb : OrthWbNone;
    orth_cmd_o.wb_col      = st_group.wb_col;
    orth_cmd_o.squash      = squash_i;
    orth_cmd_o.m           = job_i.m;
    orth_cmd_o.threshold   = job_i.threshold;
    orth_cmd_o.ring_idx    = job_i.ring_idx;
  end

  // LANE OP REGISTER
  // The search shift is taken from the orthogonalizer here, after the energy that sets it.
  logic [GroupW-1:0] mask_group;

  assign mask_group = GroupW'(32'(st_opnd.op.atom) >> LaneW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_op_valid_o <= 1'b0;
      lane_op_o       <= '0;
      lane_mask_o     <= '0;
    end else begin
      lane_op_valid_o <= slot_valid_q[OperandStage] && st_opnd.op_valid && !squash_i;
      lane_op_o       <= st_opnd.op;
      lane_op_o.shift <= shift_i;
      lane_mask_o     <= '0;
      if (st_opnd.op.kind == LaneSquare) begin
        lane_mask_o <= ~mask_i[32'(mask_group)*Lanes+:Lanes];
      end
    end
  end

  // fields that leave the pipe at an earlier stage
  logic unused_fields;
  assign unused_fields = ^{st_dict, st_row, st_read, st_group, st_opnd, job_i.k, job_i.rset};

  // ASSERTIONS
`ifndef SYNTHESIS
  // operand stage as the orthogonalizer's group copies hold it
  omp_orth_a_e  opnd_a_sel;
  omp_orth_b_e  opnd_b_sel;
  omp_orth_wb_e opnd_wb;

  assign opnd_a_sel = slot_valid_q[OperandStage] ? st_opnd.a_sel : OrthANone;
  assign opnd_b_sel = slot_valid_q[OperandStage] ? st_opnd.b_sel : OrthBNone;
  assign opnd_wb = (!slot_valid_q[OperandStage] || (squash_i && st_opnd.wb inside
      {OrthWbXiMul, OrthWbXiAcc, OrthWbRmMul, OrthWbScale})) ? OrthWbNone : st_opnd.wb;

  a_late_inject_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inj_late_i.valid && !squash_i |-> !slot_valid_q[LateStage-1])
  else $error("late injection meets a slot in the pipe");

  a_operands_with_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_op_valid_o && lane_op_o.kind inside {LaneMul, LaneMac, LaneDot, LaneDotSearch} |->
      $past(
      opnd_a_sel != OrthANone && opnd_b_sel != OrthBNone
  ))
  else $error("lane op without operands one cycle ahead");

  a_result_wb_with_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opnd_wb inside {OrthWbXiMul, OrthWbXiAcc, OrthWbRmMul, OrthWbScale} |=>
      lane_op_valid_o && lane_op_o.kind inside {LaneMul, LaneMac})
  else $error("result write-back without its lane op");

  a_dict_operand_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opnd_a_sel == OrthADict || opnd_wb == OrthWbXiCol |->
      $past(
      dict_rd_valid_o, DictReadLatency
  ))
  else $error("dictionary operand without its read");

  a_square_in_full_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_op_valid_o && lane_op_o.kind == LaneSquare |-> (32'(lane_op_o.atom) & (Lanes - 1)) == 0 &&
      32'(lane_op_o.atom) + Lanes <= 32'(job_i.n));
`endif

endmodule
