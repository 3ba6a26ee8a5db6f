// Sequencer: job and iteration schedule over the array, the orthogonalizer and the LS unit.
module omp_seq
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // job manager
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  omp_job_t                       job_i,
    input  logic                           pilot_ready_i,
    output logic                           pilot_free_o,
    output logic                           done_valid_o,
    input  logic                           done_ready_i,
    output omp_done_t                      done_o,
    input  logic                           kill_valid_i,
    input  ring_idx_t                      kill_ring_idx_i,
    output logic                           kill_ack_o,
    input  omp_tune_t                      tune_i,
    // dictionary store
    output logic                           dict_rd_valid_o,
    output omp_dict_rd_t                   dict_rd_o,
    input  logic                           dict_ecc_valid_i,
    input  omp_ecc_flag_t                  dict_ecc_i,
    // correlation array
    output logic                           lane_op_valid_o,
    output omp_lane_op_t                   lane_op_o,
    output logic           [Cfg.lanes-1:0] lane_mask_o,
    input  logic                           sum_valid_i,
    input  cplx_sum_t                      sum_i,
    input  logic           [         15:0] sum_tag_i,
    input  logic                           best_valid_i,
    input  logic                           best_found_i,
    input  logic           [    AtomW-1:0] best_atom_i,
    // LS unit
    output logic                           ls_op_valid_o,
    input  logic                           ls_op_ready_i,
    output omp_ls_op_t                     ls_op_o,
    input  logic                           pivot_valid_i,
    input  omp_pivot_t                     pivot_i,
    input  logic                           bs_busy_i,
    input  logic                           bs_done_valid_i,
    input  ring_idx_t                      bs_done_ring_idx_i,
    output logic                           ls_wait_o,           // array job waits for an older solve
    output ring_idx_t                      ls_wait_ring_idx_o,
    // orthogonalizer
    output omp_orth_cmd_t                  orth_cmd_o,
    input  omp_orth_stat_t                 orth_stat_i,
    // ECC findings of the working memories
    output logic                           qstore_ecc_valid_o,
    output omp_ecc_flag_t                  qstore_ecc_o,
    output logic                           pilot_ecc_valid_o,
    output omp_ecc_flag_t                  pilot_ecc_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = Cfg.n_max / Cfg.lanes;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned CountFW = 4;  // fold count, 1 .. 8
  localparam int unsigned TimeW = 7;  // offsets inside a step or program
  localparam int unsigned DrainCycles = 32;  // slot pipe, tree and search latencies
  localparam int unsigned DropW = 3;
  localparam int unsigned QBypassFolds = 4;  // folds whose scaled Q reaches the Z DOT directly
  localparam int unsigned C2Delay = 8;  // reorth DOT inject to first MAC that uses it

  typedef logic [TimeW-1:0] time_t;

  // SLOT PIPE
  typedef omp_seq_slot_t slot_t;

  function automatic logic [15:0] sum_tag(omp_sum_tag_e kind, logic [KW-1:0] col);
    return {kind, (16 - 4 - KW)'(0), col};
  endfunction

  function automatic slot_t lane_slot(omp_lane_kind_e kind, logic conj, logic first, logic last,
                                      omp_orth_a_e a_sel, omp_orth_b_e b_sel,
                                      logic [FoldW-1:0] fold);
    slot_t s;
    s           = '0;
    s.valid     = 1'b1;
    s.op_valid  = 1'b1;
    s.op.kind   = kind;
    s.op.conj_a = conj;
    s.op.first  = first;
    s.op.last   = last;
    s.a_sel     = a_sel;
    s.b_sel     = b_sel;
    s.fold      = fold;
    return s;
  endfunction

  // FSM STATES
  typedef enum logic [3:0] {
    SIdle,
    SPilotWait,
    SPilot,
    SE0,
    SSearch,
    SSearchWait,
    SColumn,
    SMgs,
    SReorthDot,
    SReorthMac,
    SNorm,
    SPivotWait,
    SUpdate,
    SFinish,
    SDrain
  } state_e;

  typedef omp_seq_record_t record_t;

  // STATE
  state_e state_q, state_d;
  omp_job_t job_q, job_d;
  logic live_q, live_d;  // the array holds a job
  logic [CountFW-1:0] folds_q, folds_d;
  logic [FoldW-1:0] fold_last_q, fold_last_d;
  logic [GroupW:0] groups_q, groups_d;
  logic [LaneW-1:0] rest_q, rest_d;  // atoms of the packed group
  logic [PilotRowW:0] pilot_rows_q, pilot_rows_d;
  time_t mgs_mul_q, mgs_mul_d;  // MGS step: first MUL
  time_t mgs_period_q, mgs_period_d;
  time_t norm_wait_q, norm_wait_d;
  time_t prog_z_q, prog_z_d;  // update program: inject times
  time_t prog_axpy_q, prog_axpy_d;
  time_t prog_energy_q, prog_energy_d;
  time_t prog_search_q, prog_search_d;
  logic q_bypass_q, q_bypass_d;

  logic [RowW:0] cnt_a_q, cnt_a_d;  // row, pilot row, fold, column
  logic [AtomW:0] cnt_b_q, cnt_b_d;  // group, packed atom, column
  time_t step_q, step_d;
  time_t wait_q, wait_d;
  logic packed_q, packed_d;  // search is in the packed group

  logic [KW-1:0] support_q, support_d;
  logic [AtomW-1:0] atom_q, atom_d;
  logic [CountW-1:0] iter_q, iter_d;
  logic [CountW-1:0] rej_q, rej_d;
  logic ecc_q, ecc_d;
  logic ecc_spec_q, ecc_spec_d;
  omp_err_src_e ecc_src_q, ecc_src_d;  // first double-bit error that counts
  logic verdict_open_q, verdict_open_d;
  logic verdict_e0_q, verdict_e0_d;
  logic pivot_wait_q, pivot_wait_d;
  logic freed_q, freed_d;  // pilot buffer released
  omp_stop_e stop_q, stop_d;
  omp_status_e status_q, status_d;
  logic [KW-1:0] fin_support_q, fin_support_d;
  logic best_have_q, best_have_d;
  logic best_found_q, best_found_d;
  logic [AtomW-1:0] best_atom_q, best_atom_d;
  logic [Cfg.n_max-1:0] mask_q, mask_d;
  logic [Cfg.k_max-1:0][AtomW-1:0] support_list_q;
  logic [C2Delay-1:0] c2_dly_q, c2_dly_d;
  logic [KW-1:0] c2_avail_q, c2_avail_d;
  logic [DropW-1:0] search_out_q, search_out_d;  // end_search ops awaiting best
  logic [DropW-1:0] search_drop_q, search_drop_d;  // of which abandoned


  logic      pilot_read_last;

  // per-cycle actions
  slot_t     inj0;
  slot_t     inj4;
  logic      squash;
  logic      column_start;
  logic      flush_ls;
  logic      bs_req;
  logic      bs_cancel;
  logic      records_full;
  logic      spec_read;
  logic      pilot_free_d;
  logic      select_atom;  // atom enters the support
  logic      push_rec;
  record_t   push_entry;

  // LS OPS
  logic      ls_bs_pending;
  ring_idx_t ls_bs_ring_idx;
  logic      ls_bs_queued;
  logic      ls_job_idle;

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
      .sum_enable_i         (live_q && state_q != SDrain),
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
      .op_valid_o           (ls_op_valid_o),
      .op_ready_i           (ls_op_ready_i),
      .op_o                 (ls_op_o)
  );

  // JOB SHAPE
  logic  [CountFW-1:0] shape_folds;
  time_t               shape_zgap;
  time_t               shape_energy;

  assign shape_folds = CountFW'((32'(job_i.m) + 32'(Lanes - 1)) >> LaneW);
  assign shape_zgap = (32'(shape_folds) <= QBypassFolds) ? time_t'(4) :
      time_t'(shape_folds) + time_t'(6);
  // energy DOT after the last AXPY product: max(F + 10, 2F + 7) after the Z gap
  assign shape_energy = shape_zgap + ((shape_folds >= 3) ?
      time_t'(2) * time_t'(shape_folds) + time_t'(7) : time_t'(shape_folds) + time_t'(10)) -
      time_t'(4);

  // ECC OF THE ARRAY JOB
  logic [DictReadLatency-1:0] spec_pipe_q;
  logic                       dict_bad;
  logic                       read_spec;
  logic                       ecc_hit;
  logic                       ecc_hit_spec;

  // A double-bit error read by a search that the pending verdict may cancel counts only if
  // the job goes on.
  assign dict_bad = dict_ecc_valid_i && dict_ecc_i.uncorrectable &&
                    dict_ecc_i.ring_idx == job_q.ring_idx && live_q;
  assign read_spec = spec_pipe_q[DictReadLatency-1] && verdict_open_q;
  assign ecc_hit = (dict_bad && !read_spec) || (orth_stat_i.ecc_fatal && live_q);
  assign ecc_hit_spec = dict_bad && read_spec;

  omp_err_src_e ecc_hit_src;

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
    end else if (verdict_n == KW'(job_q.k)) begin
      verdict_reason = StopKReached;
    end else if (orth_stat_i.stall) begin
      verdict_reason = StopStalled;
    end else begin
      verdict_stop = 1'b0;
    end
  end

  // MAIN FSM
  logic              accept;
  logic              kill_array;
  logic  [   KW-1:0] mgs_col;
  time_t             mul_end;
  logic  [AtomW-1:0] packed_atom;
  logic              best_take;
  logic              best_drop;
  time_t             prog_t;
  logic  [FoldW-1:0] prog_fold;

  assign job_ready_o = state_q == SIdle;
  assign kill_array  = kill_valid_i && live_q && kill_ring_idx_i == job_q.ring_idx &&
                       state_q != SDrain;
  assign accept = job_valid_i && job_ready_o;
  assign mgs_col = cnt_b_q[KW-1:0];
  assign mul_end = mgs_mul_q + time_t'(folds_q);
  assign packed_atom = AtomW'(32'(groups_q) << LaneW) + AtomW'(cnt_b_q);
  assign best_drop = best_valid_i && search_drop_q != '0;
  assign best_take = best_valid_i && !best_drop;

  always_comb begin
    state_d        = state_q;
    job_d          = job_q;
    live_d         = live_q;
    folds_d        = folds_q;
    fold_last_d    = fold_last_q;
    groups_d       = groups_q;
    rest_d         = rest_q;
    pilot_rows_d   = pilot_rows_q;
    mgs_mul_d      = mgs_mul_q;
    mgs_period_d   = mgs_period_q;
    norm_wait_d    = norm_wait_q;
    prog_z_d       = prog_z_q;
    prog_axpy_d    = prog_axpy_q;
    prog_energy_d  = prog_energy_q;
    prog_search_d  = prog_search_q;
    q_bypass_d     = q_bypass_q;
    cnt_a_d        = cnt_a_q;
    cnt_b_d        = cnt_b_q;
    step_d         = step_q;
    wait_d         = (wait_q != '0) ? wait_q - 1'b1 : '0;
    packed_d       = packed_q;
    support_d      = support_q;
    atom_d         = atom_q;
    iter_d         = iter_q;
    rej_d          = rej_q;
    ecc_d          = ecc_q || ecc_hit;
    ecc_spec_d     = ecc_spec_q || ecc_hit_spec;
    ecc_src_d      = (!ecc_q && ecc_hit) ? ecc_hit_src : ecc_src_q;
    verdict_open_d = verdict_open_q;
    verdict_e0_d   = verdict_e0_q;
    pivot_wait_d   = pivot_wait_q;
    freed_d        = freed_q || pilot_read_last;
    stop_d         = stop_q;
    status_d       = status_q;
    fin_support_d  = fin_support_q;
    best_have_d    = best_have_q || best_take;
    best_found_d   = best_take ? best_found_i : best_found_q;
    best_atom_d    = best_take ? best_atom_i : best_atom_q;
    mask_d         = mask_q;
    c2_dly_d       = {c2_dly_q[C2Delay-2:0], 1'b0};
    c2_avail_d     = c2_avail_q + KW'(c2_dly_q[C2Delay-2]);
    inj0           = '0;
    inj4           = '0;
    squash         = 1'b0;
    column_start   = 1'b0;
    flush_ls       = 1'b0;
    bs_req         = 1'b0;
    pilot_free_d   = 1'b0;
    select_atom    = 1'b0;
    push_rec       = 1'b0;
    push_entry     = '0;

    unique case (state_q)
      SIdle: begin
        if (accept) begin
          state_d = SPilotWait;
          job_d = job_i;
          live_d = 1'b1;
          folds_d = shape_folds;
          fold_last_d = FoldW'(shape_folds - 1'b1);
          groups_d = (GroupW + 1)'(32'(job_i.n) >> LaneW);
          rest_d = job_i.n[LaneW-1:0];
          pilot_rows_d = (PilotRowW + 1)'((32'(job_i.m) + 32'(PilotsPerRow - 1)) >> 2);
          mgs_mul_d = time_t'(shape_folds) + time_t'(7);
          mgs_period_d   = (shape_folds >= 3) ?
              time_t'(2) * time_t'(shape_folds) + time_t'(7) : time_t'(shape_folds) + time_t'(10);
          norm_wait_d = (shape_folds >= 4) ? '0 : time_t'(4) - time_t'(shape_folds);
          prog_z_d = shape_zgap - time_t'(4);
          prog_axpy_d = shape_zgap + time_t'(shape_folds) + time_t'(3);
          prog_energy_d = shape_energy;
          prog_search_d = shape_energy + time_t'(shape_folds) + time_t'(9);
          q_bypass_d = 32'(shape_folds) <= QBypassFolds;
          support_d = '0;
          iter_d = '0;
          rej_d = '0;
          ecc_d = 1'b0;
          ecc_spec_d = 1'b0;
          ecc_src_d = ErrSrcNone;
          verdict_open_d = 1'b0;
          pivot_wait_d = 1'b0;
          freed_d = 1'b0;
          stop_d = StopNone;
          status_d = StatusOk;
          mask_d = '0;
          best_have_d = 1'b0;
        end
      end

      SPilotWait: begin
        if (pilot_ready_i) begin
          state_d = SPilot;
          cnt_a_d = '0;
        end
      end

      // pilots into the residual, four a cycle
      SPilot: begin
        inj0             = '0;
        inj0.valid       = 1'b1;
        inj0.pilot_rd    = 1'b1;
        inj0.pilot_first = cnt_a_q == '0;
        inj0.pilot_last  = cnt_a_q == (RowW + 1)'(pilot_rows_q - 1'b1);
        inj0.pilot_row   = PilotRowW'(cnt_a_q);
        cnt_a_d          = cnt_a_q + 1'b1;
        if (cnt_a_q == (RowW + 1)'(pilot_rows_q - 1'b1)) begin
          state_d = SE0;
          cnt_a_d = '0;
        end
      end

      SE0: begin
        inj0 = lane_slot(
          LaneDot,
          1'b1,
          cnt_a_q == '0,
          FoldW'(cnt_a_q) == fold_last_q,
          OrthARm,
          OrthBRm,
          FoldW'(cnt_a_q)
        );
        inj0.op.tag = sum_tag(SumTagE0, '0);
        cnt_a_d = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          // the first search row needs the renormalized residual, ten cycles after this DOT
          state_d        = SSearch;
          wait_d         = time_t'(9);
          cnt_a_d        = '0;
          cnt_b_d        = '0;
          packed_d       = groups_q == '0;
          verdict_open_d = 1'b1;
          verdict_e0_d   = 1'b1;
          ecc_spec_d     = 1'b0;
        end
      end

      SSearch: begin
        if (wait_q == '0) begin
          if (!packed_q) begin
            if (cnt_a_q != (RowW + 1)'(job_q.m)) begin
              // one dictionary row for LANES atoms
              inj0 = lane_slot(LaneMac, 1'b1, cnt_a_q == '0, 1'b0, OrthADict, OrthBRbRow, '0);
              inj0.dict_rd = 1'b1;
              inj0.dict_kind = DictRdRow;
              inj0.dict_row = RowW'(cnt_a_q);
              inj0.dict_atom = AtomW'(32'(cnt_b_q) << LaneW);
              inj0.spec = verdict_open_q;
              inj0.row_sel = 1'b1;
              inj0.row = RowW'(cnt_a_q);
              cnt_a_d = cnt_a_q + 1'b1;
            end else begin
              inj0 = lane_slot(LaneSquare, 1'b0, 1'b0, 1'b0, OrthANone, OrthBNone, '0);
              inj0.op.atom = AtomW'(32'(cnt_b_q) << LaneW);
              inj0.op.new_search = cnt_b_q == '0;
              inj0.op.end_search = cnt_b_q == (AtomW + 1)'(groups_q - 1'b1) && rest_q == '0;
              cnt_a_d = '0;
              cnt_b_d = cnt_b_q + 1'b1;
              if (cnt_b_q == (AtomW + 1)'(groups_q - 1'b1)) begin
                cnt_b_d  = '0;
                packed_d = 1'b1;
                if (rest_q == '0) begin
                  state_d = SSearchWait;
                end
              end
            end
          end else begin
            // packed group, one column a fold through the tree
            inj0 = lane_slot(
              LaneDotSearch,
              1'b1,
              cnt_a_q == '0,
              FoldW'(cnt_a_q) == fold_last_q,
              OrthADict,
              OrthBRbFold,
              FoldW'(cnt_a_q)
            );
            inj0.dict_rd = 1'b1;
            inj0.dict_kind = DictRdCol;
            inj0.dict_atom = packed_atom;
            inj0.dict_fold = FoldW'(cnt_a_q);
            inj0.spec = verdict_open_q;
            inj0.op.atom = packed_atom;
            inj0.op.atom_masked = mask_q[packed_atom];
            inj0.op.new_search = groups_q == '0 && cnt_b_q == '0 && cnt_a_q == '0;
            inj0.op.end_search  = cnt_b_q == (AtomW + 1)'(rest_q - 1'b1) &&
                                  FoldW'(cnt_a_q) == fold_last_q;
            cnt_a_d = cnt_a_q + 1'b1;
            if (FoldW'(cnt_a_q) == fold_last_q) begin
              cnt_a_d = '0;
              cnt_b_d = cnt_b_q + 1'b1;
              if (cnt_b_q == (AtomW + 1)'(rest_q - 1'b1)) begin
                state_d = SSearchWait;
              end
            end
          end
        end
      end

      // the search result is used once the previous energy verdict is known
      SSearchWait: begin
        if (best_have_q && !verdict_open_q && ls_job_idle) begin
          best_have_d = 1'b0;
          iter_d      = (iter_q == '1) ? iter_q : iter_q + 1'b1;
          if (!best_found_q) begin
            state_d       = SFinish;
            stop_d        = StopPivotLimit;
            fin_support_d = support_q;
            status_d      = ecc_q ? StatusEccUncorrectable : StatusOk;
          end else if (ecc_q) begin
            state_d       = SFinish;
            fin_support_d = support_q;
            status_d      = StatusEccUncorrectable;
          end else begin
            state_d      = SColumn;
            atom_d       = best_atom_q;
            cnt_a_d      = '0;
            column_start = 1'b1;
          end
        end
      end

      SColumn: begin
        inj0           = '0;
        inj0.valid     = 1'b1;
        inj0.dict_rd   = 1'b1;
        inj0.dict_kind = DictRdCol;
        inj0.dict_atom = atom_q;
        inj0.dict_fold = FoldW'(cnt_a_q);
        inj0.wb        = OrthWbXiCol;
        inj0.fold      = FoldW'(cnt_a_q);
        cnt_a_d        = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          cnt_a_d = '0;
          cnt_b_d = '0;
          step_d  = '0;
          wait_d  = '0;
          state_d = (support_q == '0) ? SNorm : SMgs;
        end
      end

      // one MGS step per column: DOT over the folds, then MUL once the coefficient is back
      SMgs: begin
        if (step_q < time_t'(folds_q)) begin
          inj0 = lane_slot(
            LaneDot,
            1'b1,
            step_q == '0,
            FoldW'(step_q) == fold_last_q,
            OrthAQ,
            OrthBXi,
            FoldW'(step_q)
          );
          inj0.q_rd = 1'b1;
          inj0.q_col = mgs_col;
          inj0.q_fold = FoldW'(step_q);
          inj0.op.tag = sum_tag(SumTagC1, mgs_col);
        end else if (step_q >= mgs_mul_q && step_q < mul_end) begin
          inj0 =
              lane_slot(LaneMul, 1'b0, 1'b0, 1'b0, OrthAQ, OrthBCoef, FoldW'(step_q - mgs_mul_q));
          inj0.q_rd = 1'b1;
          inj0.q_col = mgs_col;
          inj0.q_fold = FoldW'(step_q - mgs_mul_q);
          inj0.wb = OrthWbXiMul;
        end
        step_d = step_q + 1'b1;
        if (step_q == mgs_period_q - 1'b1) begin
          step_d  = '0;
          cnt_b_d = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            state_d    = SReorthDot;
            cnt_a_d    = '0;
            cnt_b_d    = '0;
            c2_avail_d = '0;
            c2_dly_d   = '0;
          end
        end
      end

      // reorthogonalization DOTs back to back, column by column
      SReorthDot: begin
        inj0 = lane_slot(
          LaneDot,
          1'b1,
          cnt_a_q == '0,
          FoldW'(cnt_a_q) == fold_last_q,
          OrthAQ,
          OrthBXi,
          FoldW'(cnt_a_q)
        );
        inj0.q_rd = 1'b1;
        inj0.q_col = mgs_col;
        inj0.q_fold = FoldW'(cnt_a_q);
        inj0.op.tag = sum_tag(SumTagC2, mgs_col);
        cnt_a_d = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          c2_dly_d[0] = 1'b1;
          cnt_a_d     = '0;
          cnt_b_d     = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            state_d = SReorthMac;
            cnt_a_d = '0;
            cnt_b_d = '0;
          end
        end
      end

      // per fold, accumulate c2(j) q(j) over the columns and subtract once
      SReorthMac: begin
        if (mgs_col < c2_avail_q) begin
          inj0 = lane_slot(LaneMac, 1'b0, cnt_b_q == '0, 1'b0, OrthAQ, OrthBC2, FoldW'(cnt_a_q));
          inj0.q_rd = 1'b1;
          inj0.q_col = mgs_col;
          inj0.q_fold = FoldW'(cnt_a_q);
          inj0.coef_idx = mgs_col;
          cnt_b_d = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            inj0.wb = OrthWbXiAcc;
            cnt_b_d = '0;
            cnt_a_d = cnt_a_q + 1'b1;
            if (FoldW'(cnt_a_q) == fold_last_q) begin
              state_d = SNorm;
              cnt_a_d = '0;
              wait_d  = norm_wait_q;
            end
          end
        end
      end

      SNorm: begin
        if (wait_q == '0) begin
          inj0 = lane_slot(
            LaneDot,
            1'b1,
            cnt_a_q == '0,
            FoldW'(cnt_a_q) == fold_last_q,
            OrthAXi,
            OrthBXi,
            FoldW'(cnt_a_q)
          );
          inj0.op.tag = sum_tag(SumTagNorm, support_q);
          cnt_a_d = cnt_a_q + 1'b1;
          if (FoldW'(cnt_a_q) == fold_last_q) begin
            state_d      = SPivotWait;
            cnt_a_d      = '0;
            pivot_wait_d = 1'b1;
          end
        end
      end

      SPivotWait: begin
        if (pivot_valid_i && pivot_wait_q) begin
          pivot_wait_d   = 1'b0;
          mask_d[atom_q] = 1'b1;
          if (!pivot_i.accept) begin
            rej_d = (rej_q == '1) ? rej_q : rej_q + 1'b1;
            if ({1'b0, rej_q} + 1'b1 > {1'b0, tune_i.reject_limit}) begin
              state_d       = SFinish;
              stop_d        = StopPivotLimit;
              fin_support_d = support_q;
              status_d      = ecc_q ? StatusEccUncorrectable : StatusOk;
            end else if (ecc_q) begin
              state_d       = SFinish;
              fin_support_d = support_q;
              status_d      = StatusEccUncorrectable;
            end else begin
              state_d  = SSearch;
              cnt_a_d  = '0;
              cnt_b_d  = '0;
              packed_d = groups_q == '0;
            end
          end else if (ecc_q) begin
            state_d       = SFinish;
            fin_support_d = support_q;
            status_d      = StatusEccUncorrectable;
          end else begin
            state_d     = SUpdate;
            step_d      = '0;
            select_atom = 1'b1;
          end
        end
      end

      // SUpdate runs a fixed program counted from the pivot result; see the program below
      SUpdate: begin
      end

      SFinish: begin
        if (ls_job_idle && !ls_bs_pending && !records_full) begin
          bs_req = 1'b1;
          push_rec = 1'b1;
          push_entry.valid = 1'b1;
          push_entry.need_bs = 1'b1;
          push_entry.done = '{
              ring_idx: job_q.ring_idx,
              rset: job_q.rset,
              status: status_q,
              err_src: (status_q == StatusEccUncorrectable) ? ecc_src_q : ErrSrcNone,
              stop: stop_q,
              support: fin_support_q,
              iterations: iter_q,
              rejects: rej_q
          };
          state_d = SIdle;
          live_d = 1'b0;
        end
      end

      // findings of reads still in flight at the kill do not count
      SDrain: begin
        ecc_d     = ecc_q;
        ecc_src_d = ecc_src_q;
        if (wait_q == '0 && !records_full) begin
          push_rec = 1'b1;
          push_entry.valid = 1'b1;
          push_entry.done = '{
              ring_idx: job_q.ring_idx,
              rset: job_q.rset,
              status: ecc_q ? StatusEccUncorrectable : StatusAborted,
              err_src: ecc_q ? ecc_src_q : ErrSrcNone,
              stop: StopNone,
              support: support_q,
              iterations: iter_q,
              rejects: rej_q
          };
          state_d = SIdle;
          live_d = 1'b0;
        end
      end

      default: state_d = SIdle;
    endcase

    // UPDATE PROGRAM
    // Scale MULs go in late (stage 4) so the Q column starts three cycles after the pivot.
    prog_t    = (state_q == SUpdate) ? step_q : '0;
    prog_fold = '0;
    if ((state_q == SPivotWait && state_d == SUpdate) || state_q == SUpdate) begin
      step_d = prog_t + 1'b1;

      if (prog_t < time_t'(folds_q)) begin
        prog_fold   = FoldW'(prog_t);
        inj4        = lane_slot(LaneMul, 1'b0, 1'b0, 1'b0, OrthAXi, OrthBScale, prog_fold);
        inj4.wb     = OrthWbScale;
        inj4.wb_col = support_q;
      end

      if (prog_t >= prog_z_q && prog_t < prog_z_q + time_t'(folds_q)) begin
        prog_fold = FoldW'(prog_t - prog_z_q);
        inj0 = lane_slot(
          LaneDot,
          1'b1,
          prog_fold == '0,
          prog_fold == fold_last_q,
          q_bypass_q ? OrthAQNew : OrthAQ,
          OrthBRm,
          prog_fold
        );
        inj0.q_rd = !q_bypass_q;
        inj0.q_col = support_q;
        inj0.q_fold = prog_fold;
        inj0.op.tag = sum_tag(SumTagZ, support_q);
      end else if (prog_t >= prog_axpy_q && prog_t < prog_axpy_q + time_t'(folds_q)) begin
        prog_fold   = FoldW'(prog_t - prog_axpy_q);
        inj0        = lane_slot(LaneMul, 1'b0, 1'b0, 1'b0, OrthAQ, OrthBCoef, prog_fold);
        inj0.q_rd   = 1'b1;
        inj0.q_col  = support_q;
        inj0.q_fold = prog_fold;
        inj0.wb     = OrthWbRmMul;
      end else if (prog_t >= prog_energy_q && prog_t < prog_energy_q + time_t'(folds_q)) begin
        prog_fold = FoldW'(prog_t - prog_energy_q);
        inj0 = lane_slot(LaneDot, 1'b1, prog_fold == '0, prog_fold == fold_last_q, OrthARm, OrthBRm,
                         prog_fold);
        inj0.op.tag = sum_tag(SumTagEnergy, support_q);
      end

      if (prog_t == prog_search_q - 1'b1) begin
        // the next search starts before the stop tests are known
        state_d        = SSearch;
        cnt_a_d        = '0;
        cnt_b_d        = '0;
        packed_d       = groups_q == '0;
        verdict_open_d = 1'b1;
        verdict_e0_d   = 1'b0;
        ecc_spec_d     = 1'b0;
      end
    end

    // ENERGY VERDICT
    if (orth_stat_i.verdict_valid && verdict_open_q && live_q && state_q != SDrain) begin
      verdict_open_d = 1'b0;
      ecc_spec_d     = 1'b0;
      if (verdict_stop || ecc_q || ecc_hit) begin
        squash        = 1'b1;
        state_d       = SFinish;
        stop_d        = verdict_reason;
        fin_support_d = verdict_support;
        status_d      = (ecc_q || ecc_hit) ? StatusEccUncorrectable : StatusOk;
        support_d     = verdict_support;
        best_have_d   = 1'b0;
      end else begin
        ecc_d = ecc_q || ecc_hit || ecc_spec_q || ecc_hit_spec;
        if (!ecc_q && (ecc_spec_q || (!ecc_hit && ecc_hit_spec))) begin
          ecc_src_d = ErrSrcDictEcc;
        end
        if (!verdict_e0_q) begin
          support_d = verdict_n;
        end
      end
    end

    // KILL
    // A kill of the array job squashes the slot pipe and the job's waiting LS ops, waits
    // DrainCycles for results still in flight, and then completes the job ABORTED. Pilots
    // that are ready but not yet moved are released at once.
    if (kill_array) begin
      squash         = 1'b1;
      bs_req         = 1'b0;
      push_rec       = 1'b0;
      push_entry     = '0;
      flush_ls       = 1'b1;
      state_d        = SDrain;
      wait_d         = time_t'(DrainCycles);
      pivot_wait_d   = 1'b0;
      verdict_open_d = 1'b0;
      best_have_d    = 1'b0;
      inj0           = '0;
      inj4           = '0;
      if (!freed_q && pilot_ready_i) begin
        pilot_free_d = 1'b1;
        freed_d      = 1'b1;
      end
    end

    if (squash) begin
      inj0 = '0;
      inj4 = '0;
    end
  end

  // RECORDS, BACK SUBSTITUTION AND KILLS
  omp_seq_done u_done (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push_rec),
      .push_entry_i      (push_entry),
      .drain_push_i      (state_q == SDrain && push_rec),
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

  assign ls_wait_search = state_q == SSearchWait && best_have_q && !verdict_open_q && !ls_job_idle;
  assign ls_wait_pivot = state_q == SPivotWait && pivot_wait_q;
  assign ls_wait_finish = state_q == SFinish && !records_full && (!ls_job_idle || ls_bs_pending);
  assign ls_wait_o = live_q && (bs_busy_i || ls_bs_queued) &&
                     (ls_wait_search || ls_wait_pivot || ls_wait_finish);
  assign ls_wait_ring_idx_o = job_q.ring_idx;

  // SEARCH REPORTS
  always_comb begin
    search_out_d  = search_out_q;
    search_drop_d = search_drop_q;
    if (lane_op_valid_o && lane_op_o.end_search) begin
      search_out_d = search_out_d + 1'b1;
    end
    if (best_valid_i) begin
      search_out_d = search_out_d - 1'b1;
    end
    if (best_drop) begin
      search_drop_d = search_drop_d - 1'b1;
    end
    // reports of searches already on the array when a stop or kill squashes the pipe
    if (squash) begin
      search_drop_d = search_out_d;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SIdle;
      job_q          <= '0;
      live_q         <= 1'b0;
      folds_q        <= CountFW'(1);
      fold_last_q    <= '0;
      groups_q       <= '0;
      rest_q         <= '0;
      pilot_rows_q   <= '0;
      mgs_mul_q      <= '0;
      mgs_period_q   <= '0;
      norm_wait_q    <= '0;
      prog_z_q       <= '0;
      prog_axpy_q    <= '0;
      prog_energy_q  <= '0;
      prog_search_q  <= '0;
      q_bypass_q     <= 1'b0;
      cnt_a_q        <= '0;
      cnt_b_q        <= '0;
      step_q         <= '0;
      wait_q         <= '0;
      packed_q       <= 1'b0;
      support_q      <= '0;
      atom_q         <= '0;
      iter_q         <= '0;
      rej_q          <= '0;
      ecc_q          <= 1'b0;
      ecc_spec_q     <= 1'b0;
      ecc_src_q      <= ErrSrcNone;
      verdict_open_q <= 1'b0;
      verdict_e0_q   <= 1'b0;
      pivot_wait_q   <= 1'b0;
      freed_q        <= 1'b0;
      stop_q         <= StopNone;
      status_q       <= StatusOk;
      fin_support_q  <= '0;
      best_have_q    <= 1'b0;
      best_found_q   <= 1'b0;
      best_atom_q    <= '0;
      mask_q         <= '0;
      c2_dly_q       <= '0;
      c2_avail_q     <= '0;
      search_out_q   <= '0;
      search_drop_q  <= '0;
      pilot_free_o   <= 1'b0;
      spec_pipe_q    <= '0;
    end else begin
      state_q        <= state_d;
      job_q          <= job_d;
      live_q         <= live_d;
      folds_q        <= folds_d;
      fold_last_q    <= fold_last_d;
      groups_q       <= groups_d;
      rest_q         <= rest_d;
      pilot_rows_q   <= pilot_rows_d;
      mgs_mul_q      <= mgs_mul_d;
      mgs_period_q   <= mgs_period_d;
      norm_wait_q    <= norm_wait_d;
      prog_z_q       <= prog_z_d;
      prog_axpy_q    <= prog_axpy_d;
      prog_energy_q  <= prog_energy_d;
      prog_search_q  <= prog_search_d;
      q_bypass_q     <= q_bypass_d;
      cnt_a_q        <= cnt_a_d;
      cnt_b_q        <= cnt_b_d;
      step_q         <= step_d;
      wait_q         <= wait_d;
      packed_q       <= packed_d;
      support_q      <= support_d;
      atom_q         <= atom_d;
      iter_q         <= iter_d;
      rej_q          <= rej_d;
      ecc_q          <= ecc_d;
      ecc_spec_q     <= ecc_spec_d;
      ecc_src_q      <= ecc_src_d;
      verdict_open_q <= verdict_open_d;
      verdict_e0_q   <= verdict_e0_d;
      pivot_wait_q   <= pivot_wait_d;
      freed_q        <= freed_d;
      stop_q         <= stop_d;
      status_q       <= status_d;
      fin_support_q  <= fin_support_d;
      best_have_q    <= best_have_d;
      best_found_q   <= best_found_d;
      best_atom_q    <= best_atom_d;
      mask_q         <= mask_d;
      c2_dly_q       <= c2_dly_d;
      c2_avail_q     <= c2_avail_d;
      search_out_q   <= search_out_d;
      search_drop_q  <= search_drop_d;
      // the buffer is released once its last row has been read
      pilot_free_o   <= pilot_free_d || pilot_read_last;
      spec_pipe_q    <= {spec_pipe_q[DictReadLatency-2:0], spec_read};
    end
  end

  // support list, for the mask invariant
  always_ff @(posedge clk_i) begin
    if (select_atom) begin
      support_list_q[support_q] <= atom_q;
    end
  end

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
  assign unused_fields = ^{tune_i.pivot_threshold, tune_i.stall_ratio, dict_ecc_i.corrected,
                           pivot_i.s, pivot_i.rsqrt, pivot_i.rs_mant, pivot_i.rs_shift,
                           sum_tag_i[11:KW]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));

  a_dict_read_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dict_rd_valid_o |-> live_q);

  a_selected_unmasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SSearchWait && state_d == SColumn |-> !mask_q[best_atom_q])
  else $error("masked atom selected");

  for (genvar j = 0; j < Cfg.k_max; j++) begin : g_distinct
    a_support_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_atom && KW'(j) < support_q |-> support_list_q[j] != atom_q)
    else $error("atom selected twice");
  end

  a_selected_stays_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != SIdle && $past(
      select_atom
  ) |-> mask_q[$past(
      atom_q
  )]);

  a_support_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) support_q <= KW'(job_q.k));

  a_search_reports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) best_valid_i |-> search_out_q != '0)
  else $error("search report without an end_search op");

  a_pivot_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pivot_valid_i && live_q && state_q != SDrain |-> pivot_wait_q)
  else $error("pivot result without a pivot op");
`endif

endmodule
