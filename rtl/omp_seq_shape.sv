// Job shape of the sequencer: fold and group counts and the step timings of one job.
module omp_seq_shape
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    localparam int unsigned LaneW = $clog2(Cfg.lanes),
    localparam int unsigned GroupW = (Cfg.n_max / Cfg.lanes > 1) ? $clog2(Cfg.n_max / Cfg.lanes) : 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              load_i,         // job accepted
    input  omp_job_t                          job_i,
    output logic          [SeqFoldCountW-1:0] folds_o,
    output logic          [        FoldW-1:0] fold_last_o,
    output logic          [         GroupW:0] groups_o,       // full atom groups
    output logic          [        LaneW-1:0] rest_o,         // atoms of the packed group
    output logic          [      PilotRowW:0] pilot_rows_o,
    output omp_seq_time_t                     mgs_mul_o,      // MGS step: first MUL
    output omp_seq_time_t                     mgs_period_o,
    output omp_seq_time_t                     norm_wait_o,
    output omp_seq_time_t                     prog_z_o,       // update program: inject times
    output omp_seq_time_t                     prog_axpy_o,
    output omp_seq_time_t                     prog_energy_o,
    output omp_seq_time_t                     prog_search_o,
    output logic                              q_bypass_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned QBypassFolds = 4;  // folds whose scaled Q reaches the Z DOT directly

  typedef omp_seq_time_t time_t;

  // JOB SHAPE
  logic  [SeqFoldCountW-1:0] shape_folds;
  time_t                     shape_zgap;
  time_t                     shape_energy;

  assign shape_folds = SeqFoldCountW'((32'(job_i.m) + (Lanes - 1)) >> LaneW);
  assign shape_zgap = (32'(shape_folds) <= QBypassFolds) ? time_t'(4) :
      time_t'(shape_folds) + time_t'(6);
  // energy DOT after the last AXPY product: max(F + 10, 2F + 7) after the Z gap
  assign shape_energy = shape_zgap + ((shape_folds >= 3) ?
      time_t'(2) * time_t'(shape_folds) + time_t'(7) : time_t'(shape_folds) + time_t'(10)) -
      time_t'(4);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      folds_o       <= SeqFoldCountW'(1);
      fold_last_o   <= '0;
      groups_o      <= '0;
      rest_o        <= '0;
      pilot_rows_o  <= '0;
      mgs_mul_o     <= '0;
      mgs_period_o  <= '0;
      norm_wait_o   <= '0;
      prog_z_o      <= '0;
      prog_axpy_o   <= '0;
      prog_energy_o <= '0;
      prog_search_o <= '0;
      q_bypass_o    <= 1'b0;
    end else if (load_i) begin
      folds_o <= shape_folds;
      fold_last_o <= FoldW'(shape_folds - 1'b1);
      groups_o <= (GroupW + 1)'(32'(job_i.n) >> LaneW);
      rest_o <= job_i.n[LaneW-1:0];
      pilot_rows_o <= (PilotRowW + 1)'((32'(job_i.m) + (PilotsPerRow - 1)) >> 2);
      mgs_mul_o <= time_t'(shape_folds) + time_t'(7);
      mgs_period_o <= (shape_folds >= 3) ?
          time_t'(2) * time_t'(shape_folds) + time_t'(7) : time_t'(shape_folds) + time_t'(10);
      norm_wait_o <= (shape_folds >= 4) ? '0 : time_t'(4) - time_t'(shape_folds);
      prog_z_o <= shape_zgap - time_t'(4);
      prog_axpy_o <= shape_zgap + time_t'(shape_folds) + time_t'(3);
      prog_energy_o <= shape_energy;
      prog_search_o <= shape_energy + time_t'(shape_folds) + time_t'(10);
      q_bypass_o <= 32'(shape_folds) <= QBypassFolds;
    end
  end

  // fields that other units use
  logic unused_fields;
  assign unused_fields = ^{job_i.k, job_i.rset, job_i.ring_idx, job_i.slot, job_i.threshold};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_folds_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> shape_folds != '0 && 32'(shape_folds) <= (Cfg.m_max + Lanes - 1) / Lanes);

  a_program_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> 32'(shape_energy) + 32'(shape_folds) + 10 < (1 << SeqTimeW))
  else $error("update program longer than its step counter");
`endif

endmodule
