// Sequencer: job and iteration schedule over the array, the orthogonalizer and the LS unit.
module omp_seq
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // job manager
    input logic job_valid_i,
    output logic job_ready_o,
    input omp_job_t job_i,
    input logic pilot_ready_i,
    output logic pilot_free_o,
    output logic done_valid_o,
    input logic done_ready_i,
    output omp_done_t done_o,
    input logic kill_valid_i,
    input ring_idx_t kill_ring_idx_i,
    output logic kill_ack_o,
    input omp_tune_t tune_i,
    // dictionary store
    output logic dict_rd_valid_o,
    output omp_dict_rd_t dict_rd_o,
    input logic dict_ecc_valid_i,
    input omp_ecc_flag_t dict_ecc_i,
    // correlation array
    output logic lane_op_valid_o,
    output omp_lane_op_t lane_op_o,
    output logic [Cfg.lanes-1:0] lane_mask_o,
    input logic sum_valid_i,
    input cplx_sum_t sum_i,
    input logic [15:0] sum_tag_i,
    input logic best_valid_i,
    input logic best_found_i,
    input logic [AtomW-1:0] best_atom_i,
    // LS unit
    output logic ls_op_valid_o,
    input logic ls_op_ready_i,
    output omp_ls_op_t ls_op_o,
    input logic pivot_valid_i,
    input omp_pivot_t pivot_i,
    input logic bs_busy_i,
    input logic bs_done_valid_i,
    input ring_idx_t bs_done_ring_idx_i,
    output logic ls_wait_o,  // array job waits for an older solve
    output ring_idx_t ls_wait_ring_idx_o,
    // orthogonalizer
    output omp_orth_cmd_t orth_cmd_o,
    input omp_orth_stat_t orth_stat_i,
    // ECC findings of the working memories
    output logic qstore_ecc_valid_o,
    output omp_ecc_flag_t qstore_ecc_o,
    output logic pilot_ecc_valid_o,
    output omp_ecc_flag_t pilot_ecc_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = Cfg.n_max / Cfg.lanes;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  typedef omp_seq_time_t time_t;
  typedef omp_seq_slot_t slot_t;

  // STATE MACHINE
  omp_seq_state_e                        state_q;
  omp_job_t                              job_q;
  logic                                  live_q;
  logic            [             RowW:0] cnt_a_q;
  logic            [            AtomW:0] cnt_b_q;
  time_t                                 step_q;
  time_t                                 wait_q;
  logic                                  packed_q;
  logic                                  square_now;
  logic            [           GroupW:0] square_group_q;
  logic                                  verdict_open_q;
  logic                                  verdict_e0_q;
  logic                                  pivot_wait_q;
  logic            [             KW-1:0] support_q;
  logic            [             KW-1:0] fin_support_q;
  logic            [          AtomW-1:0] atom_q;
  logic            [             KW-1:0] c2_avail_q;
  logic            [  SeqFoldCountW-1:0] folds_q;
  logic            [          FoldW-1:0] fold_last_q;
  logic            [           GroupW:0] groups_q;
  logic            [          LaneW-1:0] rest_q;
  logic            [        PilotRowW:0] pilot_rows_q;
  time_t                                 mgs_mul_q;
  time_t                                 prog_z_q;
  time_t                                 prog_axpy_q;
  time_t                                 prog_energy_q;
  logic                                  q_bypass_q;
  logic                                  prog_active;
  logic                                  kill_array;
  logic                                  candidate;
  logic                                  squash;
  logic                                  column_start;
  logic                                  flush_ls;
  logic                                  bs_req;
  logic                                  select_atom;
  logic                                  best_clear;
  logic                                  push_rec;
  omp_seq_record_t                       push_entry;

  logic                                  pilot_read_last;
  logic                                  spec_read;
  logic                                  bs_cancel;
  logic                                  records_full;
  slot_t                                 inj0;
  slot_t                                 inj4;

  // search result and mask
  logic                                  best_have_q;
  logic                                  best_found_q;
  logic            [          AtomW-1:0] best_atom_q;
  logic            [      Cfg.n_max-1:0] mask_q;

  // LS ops
  logic                                  ls_bs_pending;
  ring_idx_t                             ls_bs_ring_idx;
  logic                                  ls_bs_queued;
  logic                                  ls_job_idle;
  logic                                  ls_pivot_owed;

  // ECC OF THE ARRAY JOB
  logic            [DictReadLatency-1:0] spec_pipe_q;
  logic                                  dict_bad;
  logic                                  read_spec;
  logic                                  ecc_hit;
  logic                                  ecc_hit_spec;
  omp_err_src_e                          ecc_hit_src;

  // A double-bit error read by a search that the pending verdict may cancel counts only if
  // the job goes on.
  assign dict_bad = dict_ecc_valid_i && dict_ecc_i.uncorrectable &&
                    dict_ecc_i.ring_idx == job_q.ring_idx && live_q;
  assign read_spec = spec_pipe_q[DictReadLatency-1] && verdict_open_q;
  assign ecc_hit = (dict_bad && !read_spec) || (orth_stat_i.ecc_fatal && live_q);
  assign ecc_hit_spec = dict_bad && read_spec;

  always_comb begin
    ecc_hit_src = ErrSrcNone;
    if (dict_bad && !read_spec) begin
      ecc_hit_src = ErrSrcDictEcc;
    end else if (orth_stat_i.qstore_ecc_valid && orth_stat_i.qstore_ecc.uncorrectable) begin
      ecc_hit_src = ErrSrcQStoreEcc;
    end else if (orth_stat_i.pilot_ecc_valid && orth_stat_i.pilot_ecc.uncorrectable) begin
      ecc_hit_src = ErrSrcPilotEcc;
    end
  end

  assign qstore_ecc_valid_o = orth_stat_i.qstore_ecc_valid;
  assign qstore_ecc_o       = orth_stat_i.qstore_ecc;
  assign pilot_ecc_valid_o  = orth_stat_i.pilot_ecc_valid;
  assign pilot_ecc_o        = orth_stat_i.pilot_ecc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_pipe_q <= '0;
    end else begin
      spec_pipe_q <= {spec_pipe_q[DictReadLatency-2:0], spec_read};
    end
  end

  // VERDICT
  logic      [KW-1:0] verdict_n;
  logic               verdict_stop;
  omp_stop_e          verdict_reason;
  logic      [KW-1:0] verdict_support;

  assign verdict_n = support_q + 1'b1;

  always_comb begin
    verdict_stop    = 1'b1;
    verdict_reason  = StopNone;
    verdict_support = verdict_n;
    if (verdict_e0_q) begin
      verdict_support = '0;
      verdict_stop    = orth_stat_i.below;
      verdict_reason  = orth_stat_i.below ? StopEnergy : StopNone;
    end else if (orth_stat_i.rise) begin
      verdict_reason  = StopStalled;
      verdict_support = support_q;
    end else if (orth_stat_i.below) begin
      verdict_reason = StopEnergy;
    end else if (verdict_n == job_q.k) begin
      verdict_reason = StopKReached;
    end else if (orth_stat_i.stall) begin
      verdict_reason = StopStalled;
    end else begin
      verdict_stop = 1'b0;
    end
  end

  omp_seq_fsm #(
      .Cfg(Cfg)
  ) u_fsm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_i            (job_i),
      .pilot_ready_i    (pilot_ready_i),
      .pilot_free_o     (pilot_free_o),
      .kill_valid_i     (kill_valid_i),
      .kill_ring_idx_i  (kill_ring_idx_i),
      .tune_i           (tune_i),
      .verdict_valid_i  (orth_stat_i.verdict_valid),
      .pivot_valid_i    (pivot_valid_i),
      .pivot_i          (pivot_i),
      .ecc_hit_i        (ecc_hit),
      .ecc_hit_spec_i   (ecc_hit_spec),
      .ecc_hit_src_i    (ecc_hit_src),
      .verdict_stop_i   (verdict_stop),
      .verdict_reason_i (verdict_reason),
      .verdict_support_i(verdict_support),
      .pilot_read_last_i(pilot_read_last),
      .records_full_i   (records_full),
      .ls_job_idle_i    (ls_job_idle),
      .ls_bs_pending_i  (ls_bs_pending),
      .ls_pivot_owed_i  (ls_pivot_owed),
      .result_have_i    (best_have_q),
      .result_found_i   (best_found_q),
      .result_atom_i    (best_atom_q),
      .state_o          (state_q),
      .job_o            (job_q),
      .live_o           (live_q),
      .cnt_a_o          (cnt_a_q),
      .cnt_b_o          (cnt_b_q),
      .step_o           (step_q),
      .wait_o           (wait_q),
      .packed_o         (packed_q),
      .square_now_o     (square_now),
      .square_group_o   (square_group_q),
      .verdict_open_o   (verdict_open_q),
      .verdict_e0_o     (verdict_e0_q),
      .pivot_wait_o     (pivot_wait_q),
      .support_o        (support_q),
      .fin_support_o    (fin_support_q),
      .atom_o           (atom_q),
      .c2_avail_o       (c2_avail_q),
      .folds_o          (folds_q),
      .fold_last_o      (fold_last_q),
      .groups_o         (groups_q),
      .rest_o           (rest_q),
      .pilot_rows_o     (pilot_rows_q),
      .mgs_mul_o        (mgs_mul_q),
      .prog_z_o         (prog_z_q),
      .prog_axpy_o      (prog_axpy_q),
      .prog_energy_o    (prog_energy_q),
      .q_bypass_o       (q_bypass_q),
      .prog_active_o    (prog_active),
      .kill_array_o     (kill_array),
      .candidate_o      (candidate),
      .squash_o         (squash),
      .column_start_o   (column_start),
      .flush_ls_o       (flush_ls),
      .bs_req_o         (bs_req),
      .select_o         (select_atom),
      .best_clear_o     (best_clear),
      .push_o           (push_rec),
      .push_entry_o     (push_entry)
  );

  // MICRO-OP PROGRAM
  slot_t ops_inj;
  slot_t ops_inj_late;

  omp_seq_ops #(
      .Cfg(Cfg)
  ) u_ops (
      .state_i       (state_q),
      .prog_active_i (prog_active),
      .cnt_a_i       (cnt_a_q),
      .cnt_b_i       (cnt_b_q),
      .step_i        (step_q),
      .wait_i        (wait_q),
      .packed_i      (packed_q),
      .square_now_i  (square_now),
      .square_group_i(square_group_q),
      .verdict_open_i(verdict_open_q),
      .m_i           (job_q.m),
      .support_i     (support_q),
      .atom_i        (atom_q),
      .mask_i        (mask_q),
      .c2_avail_i    (c2_avail_q),
      .folds_i       (folds_q),
      .fold_last_i   (fold_last_q),
      .groups_i      (groups_q),
      .rest_i        (rest_q),
      .pilot_rows_i  (pilot_rows_q),
      .mgs_mul_i     (mgs_mul_q),
      .prog_z_i      (prog_z_q),
      .prog_axpy_i   (prog_axpy_q),
      .prog_energy_i (prog_energy_q),
      .q_bypass_i    (q_bypass_q),
      .inj_o         (ops_inj),
      .inj_late_o    (ops_inj_late)
  );

  // a stop or a kill drops the slots of this cycle with the pipe
  assign inj0 = squash ? '0 : ops_inj;
  assign inj4 = squash ? '0 : ops_inj_late;

  // LS OPS
  omp_seq_ls #(
      .Cfg(Cfg)
  ) u_ls_ops (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ring_idx_i           (job_q.ring_idx),
      .rset_i               (job_q.rset),
      .col_i                (support_q),
      .atom_i               (atom_q),
      .er_i                 (orth_stat_i.er),
      .sum_enable_i         (live_q && state_q != SeqDrain),
      .column_start_i       (column_start),
      .flush_i              (flush_ls),
      .sum_valid_i          (sum_valid_i),
      .sum_i                (sum_i),
      .sum_tag_i            (sum_tag_i),
      .bs_req_i             (bs_req),
      .bs_ring_idx_i        (job_q.ring_idx),
      .bs_rset_i            (job_q.rset),
      .bs_support_i         (fin_support_q),
      .bs_energy_i          (orth_stat_i.energy),
      .bs_cancel_i          (bs_cancel),
      .bs_pending_o         (ls_bs_pending),
      .bs_pending_ring_idx_o(ls_bs_ring_idx),
      .bs_queued_o          (ls_bs_queued),
      .job_idle_o           (ls_job_idle),
      .pivot_owed_o         (ls_pivot_owed),
      .op_valid_o           (ls_op_valid_o),
      .op_ready_i           (ls_op_ready_i),
      .op_o                 (ls_op_o),
      .pivot_valid_i        (pivot_valid_i)
  );

  // SUPPORT BOOKKEEPING
  omp_seq_support #(
      .Cfg(Cfg)
  ) u_support (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live_q),
      .clear_i     (job_valid_i && job_ready_o),
      .end_search_i(lane_op_valid_o && lane_op_o.end_search),
      .squash_i    (squash),
      .best_valid_i(best_valid_i),
      .best_found_i(best_found_i),
      .best_atom_i (best_atom_i),
      .best_clear_i(best_clear),
      .best_have_o (best_have_q),
      .best_found_o(best_found_q),
      .best_atom_o (best_atom_q),
      .candidate_i (candidate),
      .mark_i      (state_q == SeqPivotWait && pivot_valid_i && pivot_wait_q),
      .select_i    (select_atom),
      .atom_i      (atom_q),
      .support_i   (support_q),
      .mask_o      (mask_q)
  );

  // RECORDS, BACK SUBSTITUTION AND KILLS
  omp_seq_done u_done (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push_rec),
      .push_entry_i      (push_entry),
      .drain_push_i      (state_q == SeqDrain && push_rec),
      .kill_valid_i      (kill_valid_i),
      .kill_ring_idx_i   (kill_ring_idx_i),
      .kill_array_i      (kill_array),
      .ls_bs_pending_i   (ls_bs_pending),
      .ls_bs_ring_idx_i  (ls_bs_ring_idx),
      .bs_busy_i         (bs_busy_i),
      .bs_done_valid_i   (bs_done_valid_i),
      .bs_done_ring_idx_i(bs_done_ring_idx_i),
      .done_valid_o      (done_valid_o),
      .done_ready_i      (done_ready_i),
      .done_o            (done_o),
      .kill_ack_o        (kill_ack_o),
      .bs_cancel_o       (bs_cancel),
      .full_o            (records_full)
  );

  // LS WAIT
  // While live, every solve on the LS unit or queued for it belongs to an older job.
  logic ls_wait_search;
  logic ls_wait_pivot;
  logic ls_wait_finish;

  assign ls_wait_search = state_q == SeqSearchWait && best_have_q && !verdict_open_q && !ls_job_idle;
  assign ls_wait_pivot = state_q == SeqPivotWait && pivot_wait_q;
  assign ls_wait_finish = state_q == SeqFinish && !records_full && (!ls_job_idle || ls_bs_pending);
  assign ls_wait_o = live_q && (bs_busy_i || ls_bs_queued) &&
                     (ls_wait_search || ls_wait_pivot || ls_wait_finish);
  assign ls_wait_ring_idx_o = job_q.ring_idx;

  // SLOT PIPE AND LANE OP REGISTER

  omp_seq_pipe #(
      .Cfg(Cfg)
  ) u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inj_i            (inj0),
      .inj_late_i       (inj4),
      .squash_i         (squash),
      .job_i            (job_q),
      .mask_i           (mask_q),
      .shift_i          (orth_stat_i.shift),
      .dict_rd_valid_o  (dict_rd_valid_o),
      .dict_rd_o        (dict_rd_o),
      .orth_cmd_o       (orth_cmd_o),
      .lane_op_valid_o  (lane_op_valid_o),
      .lane_op_o        (lane_op_o),
      .lane_mask_o      (lane_mask_o),
      .pilot_read_last_o(pilot_read_last),
      .spec_read_o      (spec_read)
  );

  // inputs other units use
  logic unused_fields;
  assign unused_fields = ^{dict_ecc_i.corrected, sum_tag_i[11:KW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dict_read_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dict_rd_valid_o |-> live_q);

  a_ls_wait_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ls_wait_o |-> live_q && state_q != SeqDrain);
`endif

endmodule
