// Iteration state machine of the sequencer: job start, search, MGS, pivot, update and finish.
module omp_seq_fsm
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    localparam int unsigned LaneW = $clog2(Cfg.lanes),
    localparam int unsigned GroupW = (Cfg.n_max / Cfg.lanes > 1) ? $clog2(Cfg.n_max / Cfg.lanes) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // job manager
    input  logic                                job_valid_i,
    output logic                                job_ready_o,
    input  omp_job_t                            job_i,
    input  logic                                pilot_ready_i,
    output logic                                pilot_free_o,
    input  logic                                kill_valid_i,
    input  ring_idx_t                           kill_ring_idx_i,
    input  omp_tune_t                           tune_i,
    // stop tests and pivots
    input  logic                                verdict_valid_i,
    input  logic                                pivot_valid_i,
    input  omp_pivot_t                          pivot_i,
    // double-bit errors of the array job this cycle
    input  logic                                ecc_hit_i,
    input  logic                                ecc_hit_spec_i,     // read by a speculative search
    input  omp_err_src_e                        ecc_hit_src_i,
    // stop tests of the open verdict
    input  logic                                verdict_stop_i,
    input  omp_stop_e                           verdict_reason_i,
    input  logic            [           KW-1:0] verdict_support_i,
    // sequencer units
    input  logic                                pilot_read_last_i,
    input  logic                                records_full_i,
    input  logic                                ls_job_idle_i,
    input  logic                                ls_bs_pending_i,
    input  logic                                ls_pivot_owed_i,    // pivot result still to come
    input  logic                                result_have_i,      // search result held
    input  logic                                result_found_i,
    input  logic            [        AtomW-1:0] result_atom_i,
    // state
    output omp_seq_state_e                      state_o,
    output omp_job_t                            job_o,
    output logic                                live_o,
    output logic            [           RowW:0] cnt_a_o,
    output logic            [          AtomW:0] cnt_b_o,
    output omp_seq_time_t                       step_o,
    output omp_seq_time_t                       wait_o,
    output logic                                packed_o,
    output logic                                square_now_o,       // SQUARE of a pass is due
    output logic            [         GroupW:0] square_group_o,
    output logic                                verdict_open_o,
    output logic                                verdict_e0_o,
    output logic                                pivot_wait_o,
    output logic            [           KW-1:0] support_o,
    output logic            [           KW-1:0] fin_support_o,
    output logic            [        AtomW-1:0] atom_o,
    output logic            [           KW-1:0] c2_avail_o,
    // job shape for the micro-op program
    output logic            [SeqFoldCountW-1:0] folds_o,
    output logic            [        FoldW-1:0] fold_last_o,
    output logic            [         GroupW:0] groups_o,
    output logic            [        LaneW-1:0] rest_o,
    output logic            [      PilotRowW:0] pilot_rows_o,
    output omp_seq_time_t                       mgs_mul_o,
    output omp_seq_time_t                       prog_z_o,
    output omp_seq_time_t                       prog_axpy_o,
    output omp_seq_time_t                       prog_energy_o,
    output logic                                q_bypass_o,
    // actions of this cycle
    output logic                                prog_active_o,      // update program runs
    output logic                                kill_array_o,
    output logic                                candidate_o,        // search result taken
    output logic                                squash_o,
    output logic                                column_start_o,
    output logic                                flush_ls_o,
    output logic                                bs_req_o,
    output logic                                select_o,           // atom enters the support
    output logic                                best_clear_o,
    output logic                                push_o,
    output omp_seq_record_t                     push_entry_o
);

  localparam int unsigned DrainCycles = 32;  // slot pipe, tree and search latencies
  localparam int unsigned C2Delay = 8;  // reorth DOT inject to first MAC that uses it
  // The lane holds a pass's correlation one cycle after the pass's last MAC has written its
  // accumulator, and squares it in the operand cycle of the SQUARE that follows this many slots
  // later. The next pass's first rows fill the slots between.
  localparam int unsigned SquareGap = LaneAccLatency + 1;

  typedef omp_seq_time_t time_t;

  // STATE
  omp_seq_state_e state_q, state_d;
  omp_job_t job_q, job_d;
  logic live_q, live_d;  // the array holds a job
  logic [RowW:0] cnt_a_q, cnt_a_d;  // row, pilot row, fold, column
  logic [AtomW:0] cnt_b_q, cnt_b_d;  // group, packed atom, column
  time_t step_q, step_d;
  time_t wait_q, wait_d;
  logic packed_q, packed_d;  // search is in the packed group
  logic [SquareGap-1:0] pass_end_q, pass_end_d;  // passes ended 1 .. SquareGap slots back
  logic [GroupW:0] square_group_q, square_group_d;  // next group to square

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
  logic [C2Delay-1:0] c2_dly_q, c2_dly_d;
  logic [KW-1:0] c2_avail_q, c2_avail_d;
  logic pilot_free_d;

  assign state_o        = state_q;
  assign job_o          = job_q;
  assign live_o         = live_q;
  assign cnt_a_o        = cnt_a_q;
  assign cnt_b_o        = cnt_b_q;
  assign step_o         = step_q;
  assign wait_o         = wait_q;
  assign packed_o       = packed_q;
  assign square_now_o   = pass_end_q[SquareGap-1];
  assign square_group_o = square_group_q;
  assign verdict_open_o = verdict_open_q;
  assign verdict_e0_o   = verdict_e0_q;
  assign pivot_wait_o   = pivot_wait_q;
  assign support_o      = support_q;
  assign fin_support_o  = fin_support_q;
  assign atom_o         = atom_q;
  assign c2_avail_o     = c2_avail_q;

  // JOB SHAPE
  logic                accept;
  logic  [  FoldW-1:0] fold_last_q;
  logic  [   GroupW:0] groups_q;
  logic  [  LaneW-1:0] rest_q;  // atoms of the packed group
  logic  [PilotRowW:0] pilot_rows_q;
  time_t               mgs_period_q;
  time_t               norm_wait_q;
  time_t               prog_search_q;

  omp_seq_shape #(
      .Cfg(Cfg)
  ) u_shape (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (accept),
      .job_i        (job_i),
      .folds_o      (folds_o),
      .fold_last_o  (fold_last_q),
      .groups_o     (groups_q),
      .rest_o       (rest_q),
      .pilot_rows_o (pilot_rows_q),
      .mgs_mul_o    (mgs_mul_o),
      .mgs_period_o (mgs_period_q),
      .norm_wait_o  (norm_wait_q),
      .prog_z_o     (prog_z_o),
      .prog_axpy_o  (prog_axpy_o),
      .prog_energy_o(prog_energy_o),
      .prog_search_o(prog_search_q),
      .q_bypass_o   (q_bypass_o)
  );

  assign fold_last_o  = fold_last_q;
  assign groups_o     = groups_q;
  assign rest_o       = rest_q;
  assign pilot_rows_o = pilot_rows_q;

  // MAIN FSM
  logic  [KW-1:0] mgs_col;
  time_t          prog_t;

  assign job_ready_o = state_q == SeqIdle;
  assign kill_array_o  = kill_valid_i && live_q && kill_ring_idx_i == job_q.ring_idx &&
                       state_q != SeqDrain;
  assign accept = job_valid_i && job_ready_o;
  assign candidate_o = state_q == SeqSearchWait && state_d == SeqColumn;
  assign mgs_col = cnt_b_q[KW-1:0];
  assign prog_active_o = select_o || state_q == SeqUpdate;
  assign prog_t = (state_q == SeqUpdate) ? step_q : '0;

  always_comb begin
    state_d        = state_q;
    job_d          = job_q;
    live_d         = live_q;
    cnt_a_d        = cnt_a_q;
    cnt_b_d        = cnt_b_q;
    step_d         = step_q;
    wait_d         = (wait_q != '0) ? wait_q - 1'b1 : '0;
    packed_d       = packed_q;
    pass_end_d     = {pass_end_q[SquareGap-2:0], 1'b0};
    square_group_d = (state_q == SeqSearch) ? square_group_q : '0;
    support_d      = support_q;
    atom_d         = atom_q;
    iter_d         = iter_q;
    rej_d          = rej_q;
    ecc_d          = ecc_q || ecc_hit_i;
    ecc_spec_d     = ecc_spec_q || ecc_hit_spec_i;
    ecc_src_d      = (!ecc_q && ecc_hit_i) ? ecc_hit_src_i : ecc_src_q;
    verdict_open_d = verdict_open_q;
    verdict_e0_d   = verdict_e0_q;
    pivot_wait_d   = pivot_wait_q;
    freed_d        = freed_q || pilot_read_last_i;
    stop_d         = stop_q;
    status_d       = status_q;
    fin_support_d  = fin_support_q;
    best_clear_o   = 1'b0;
    c2_dly_d       = {c2_dly_q[C2Delay-2:0], 1'b0};
    c2_avail_d     = c2_avail_q + KW'(c2_dly_q[C2Delay-2]);
    squash_o       = 1'b0;
    column_start_o = 1'b0;
    flush_ls_o     = 1'b0;
    bs_req_o       = 1'b0;
    pilot_free_d   = 1'b0;
    select_o       = 1'b0;
    push_o         = 1'b0;
    push_entry_o   = '0;

    case (state_q)
      SeqIdle: begin
        if (accept) begin
          state_d = SeqPilotWait;
          job_d = job_i;
          live_d = 1'b1;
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
          best_clear_o = 1'b1;
        end
      end

      SeqPilotWait: begin
        if (pilot_ready_i) begin
          state_d = SeqPilot;
          cnt_a_d = '0;
        end
      end

      SeqPilot: begin
        cnt_a_d = cnt_a_q + 1'b1;
        if (cnt_a_q == (RowW + 1)'(pilot_rows_q - 1'b1)) begin
          state_d = SeqE0;
          cnt_a_d = '0;
        end
      end

      SeqE0: begin
        cnt_a_d = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          // the first search row needs renormalized fold 0, eleven cycles after this DOT
          state_d        = SeqSearch;
          wait_d         = time_t'(10);
          cnt_a_d        = '0;
          cnt_b_d        = '0;
          packed_d       = groups_q == '0;
          verdict_open_d = 1'b1;
          verdict_e0_d   = 1'b1;
          ecc_spec_d     = 1'b0;
        end
      end

      // a due SQUARE takes its slot ahead of the next row
      SeqSearch: begin
        if (wait_q == '0) begin
          if (!packed_q) begin
            if (square_now_o) begin
              square_group_d = square_group_q + 1'b1;
              if (square_group_q == groups_q - 1'b1) begin
                cnt_b_d  = '0;
                packed_d = 1'b1;
                if (rest_q == '0) begin
                  state_d = SeqSearchWait;
                end
              end
            end else if (cnt_b_q != (AtomW + 1)'(groups_q)) begin
              cnt_a_d = cnt_a_q + 1'b1;
              if (cnt_a_q == job_q.m - 1'b1) begin
                cnt_a_d       = '0;
                cnt_b_d       = cnt_b_q + 1'b1;
                pass_end_d[0] = 1'b1;
              end
            end
          end else begin
            cnt_a_d = cnt_a_q + 1'b1;
            if (FoldW'(cnt_a_q) == fold_last_q) begin
              cnt_a_d = '0;
              cnt_b_d = cnt_b_q + 1'b1;
              if (cnt_b_q == (AtomW + 1)'(rest_q - 1'b1)) begin
                state_d = SeqSearchWait;
              end
            end
          end
        end
      end

      // the search result is used once the previous energy verdict is known
      SeqSearchWait: begin
        if (result_have_i && !verdict_open_q && ls_job_idle_i) begin
          best_clear_o = 1'b1;
          iter_d       = (iter_q == '1) ? iter_q : iter_q + 1'b1;
          if (!result_found_i) begin
            state_d       = SeqFinish;
            stop_d        = StopPivotLimit;
            fin_support_d = support_q;
            status_d      = ecc_q ? StatusEccUncorrectable : StatusOk;
          end else if (ecc_q) begin
            state_d       = SeqFinish;
            fin_support_d = support_q;
            status_d      = StatusEccUncorrectable;
          end else begin
            state_d        = SeqColumn;
            atom_d         = result_atom_i;
            cnt_a_d        = '0;
            column_start_o = 1'b1;
          end
        end
      end

      SeqColumn: begin
        cnt_a_d = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          cnt_a_d = '0;
          cnt_b_d = '0;
          step_d  = '0;
          wait_d  = '0;
          state_d = (support_q == '0) ? SeqNorm : SeqMgs;
        end
      end

      SeqMgs: begin
        step_d = step_q + 1'b1;
        if (step_q == mgs_period_q - 1'b1) begin
          step_d  = '0;
          cnt_b_d = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            state_d    = SeqReorthDot;
            cnt_a_d    = '0;
            cnt_b_d    = '0;
            c2_avail_d = '0;
            c2_dly_d   = '0;
          end
        end
      end

      SeqReorthDot: begin
        cnt_a_d = cnt_a_q + 1'b1;
        if (FoldW'(cnt_a_q) == fold_last_q) begin
          c2_dly_d[0] = 1'b1;
          cnt_a_d     = '0;
          cnt_b_d     = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            state_d = SeqReorthMac;
            cnt_a_d = '0;
            cnt_b_d = '0;
          end
        end
      end

      // a MAC waits for the coefficient of its column
      SeqReorthMac: begin
        if (mgs_col < c2_avail_q) begin
          cnt_b_d = cnt_b_q + 1'b1;
          if (mgs_col == support_q - 1'b1) begin
            cnt_b_d = '0;
            cnt_a_d = cnt_a_q + 1'b1;
            if (FoldW'(cnt_a_q) == fold_last_q) begin
              state_d = SeqNorm;
              cnt_a_d = '0;
              wait_d  = norm_wait_q;
            end
          end
        end
      end

      SeqNorm: begin
        if (wait_q == '0) begin
          cnt_a_d = cnt_a_q + 1'b1;
          if (FoldW'(cnt_a_q) == fold_last_q) begin
            state_d      = SeqPivotWait;
            cnt_a_d      = '0;
            pivot_wait_d = 1'b1;
          end
        end
      end

      SeqPivotWait: begin
        if (pivot_valid_i && pivot_wait_q) begin
          pivot_wait_d = 1'b0;
          if (!pivot_i.accept) begin
            rej_d = (rej_q == '1) ? rej_q : rej_q + 1'b1;
            if ({1'b0, rej_q} + 1'b1 > {1'b0, tune_i.reject_limit}) begin
              state_d       = SeqFinish;
              stop_d        = StopPivotLimit;
              fin_support_d = support_q;
              status_d      = ecc_q ? StatusEccUncorrectable : StatusOk;
            end else if (ecc_q) begin
              state_d       = SeqFinish;
              fin_support_d = support_q;
              status_d      = StatusEccUncorrectable;
            end else begin
              state_d  = SeqSearch;
              cnt_a_d  = '0;
              cnt_b_d  = '0;
              packed_d = groups_q == '0;
            end
          end else if (ecc_q) begin
            state_d       = SeqFinish;
            fin_support_d = support_q;
            status_d      = StatusEccUncorrectable;
          end else begin
            state_d  = SeqUpdate;
            select_o = 1'b1;
          end
        end
      end

      // the update program runs from the pivot result, see below
      SeqUpdate: begin
      end

      SeqFinish: begin
        if (ls_job_idle_i && !ls_bs_pending_i && !records_full_i) begin
          bs_req_o = 1'b1;
          push_o = 1'b1;
          push_entry_o.valid = 1'b1;
          push_entry_o.need_bs = 1'b1;
          push_entry_o.done = '{
              ring_idx: job_q.ring_idx,
              rset: job_q.rset,
              status: status_q,
              err_src: (status_q == StatusEccUncorrectable) ? ecc_src_q : ErrSrcNone,
              stop: stop_q,
              support: fin_support_q,
              iterations: iter_q,
              rejects: rej_q
          };
          state_d = SeqIdle;
          live_d = 1'b0;
        end
      end

      // findings of reads still in flight at the kill do not count
      SeqDrain: begin
        ecc_d     = ecc_q;
        ecc_src_d = ecc_src_q;
        if (wait_q == '0 && !ls_pivot_owed_i && !records_full_i) begin
          push_o = 1'b1;
          push_entry_o.valid = 1'b1;
          push_entry_o.done = '{
              ring_idx: job_q.ring_idx,
              rset: job_q.rset,
              status: ecc_q ? StatusEccUncorrectable : StatusAborted,
              err_src: ecc_q ? ecc_src_q : ErrSrcNone,
              stop: StopNone,
              support: support_q,
              iterations: iter_q,
              rejects: rej_q
          };
          state_d = SeqIdle;
          live_d = 1'b0;
        end
      end

      default: state_d = SeqIdle;
    endcase

    // UPDATE PROGRAM
    if (prog_active_o) begin
      step_d = prog_t + 1'b1;
      if (prog_t == prog_search_q - 1'b1) begin
        // the next search starts before the stop tests are known
        state_d        = SeqSearch;
        cnt_a_d        = '0;
        cnt_b_d        = '0;
        packed_d       = groups_q == '0;
        verdict_open_d = 1'b1;
        verdict_e0_d   = 1'b0;
        ecc_spec_d     = 1'b0;
      end
    end

    // ENERGY VERDICT
    if (verdict_valid_i && verdict_open_q && live_q && state_q != SeqDrain) begin
      verdict_open_d = 1'b0;
      ecc_spec_d     = 1'b0;
      if (verdict_stop_i || ecc_q || ecc_hit_i) begin
        squash_o      = 1'b1;
        pass_end_d    = '0;
        state_d       = SeqFinish;
        stop_d        = verdict_reason_i;
        fin_support_d = verdict_support_i;
        status_d      = (ecc_q || ecc_hit_i) ? StatusEccUncorrectable : StatusOk;
        support_d     = verdict_support_i;
        best_clear_o  = 1'b1;
      end else begin
        ecc_d = ecc_q || ecc_hit_i || ecc_spec_q || ecc_hit_spec_i;
        if (!ecc_q && (ecc_spec_q || (!ecc_hit_i && ecc_hit_spec_i))) begin
          ecc_src_d = ErrSrcDictEcc;
        end
        if (!verdict_e0_q) begin
          support_d = support_q + 1'b1;
        end
      end
    end

    // KILL
    // A kill of the array job squashes the slot pipe and the job's waiting LS ops, waits
    // DrainCycles for results still in flight, and then completes the job ABORTED, or
    // ECC_UNCORRECTABLE if it had already read a double-bit error. Pilots that are ready but
    // not yet moved are released at once. A kill in the cycle that hands the job to its back
    // substitution cancels the hand-off, so the job must stay live through the drain.
    // The drain also waits for a pivot result still owed. A pivot op already in the LS unit's
    // input register cannot be recalled and can wait there behind an earlier job's back
    // substitution, and the next job would take its result as its own.
    if (kill_array_o) begin
      squash_o       = 1'b1;
      pass_end_d     = '0;
      live_d         = 1'b1;
      bs_req_o       = 1'b0;
      push_o         = 1'b0;
      push_entry_o   = '0;
      flush_ls_o     = 1'b1;
      state_d        = SeqDrain;
      wait_d         = time_t'(DrainCycles);
      pivot_wait_d   = 1'b0;
      verdict_open_d = 1'b0;
      best_clear_o   = 1'b1;
      if (!freed_q && pilot_ready_i) begin
        pilot_free_d = 1'b1;
        freed_d      = 1'b1;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SeqIdle;
      job_q          <= '0;
      live_q         <= 1'b0;
      cnt_a_q        <= '0;
      cnt_b_q        <= '0;
      step_q         <= '0;
      wait_q         <= '0;
      packed_q       <= 1'b0;
      pass_end_q     <= '0;
      square_group_q <= '0;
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
      c2_dly_q       <= '0;
      c2_avail_q     <= '0;
      pilot_free_o   <= 1'b0;
    end else begin
      state_q        <= state_d;
      job_q          <= job_d;
      live_q         <= live_d;
      cnt_a_q        <= cnt_a_d;
      cnt_b_q        <= cnt_b_d;
      step_q         <= step_d;
      wait_q         <= wait_d;
      packed_q       <= packed_d;
      pass_end_q     <= pass_end_d;
      square_group_q <= square_group_d;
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
      c2_dly_q       <= c2_dly_d;
      c2_avail_q     <= c2_avail_d;
      // the buffer is released once its last row has been read
      pilot_free_o   <= pilot_free_d || pilot_read_last_i;
    end
  end

  // inputs other units use
  logic unused_fields;
  assign unused_fields = ^{tune_i.pivot_threshold, tune_i.stall_ratio, pivot_i.s, pivot_i.rsqrt,
                           pivot_i.rs_mant, pivot_i.rs_shift};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));

  a_support_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) support_q <= job_q.k);

  a_pivot_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pivot_valid_i && live_q && state_q != SeqDrain |-> pivot_wait_q)
  else $error("pivot result without a pivot op");

  a_finish_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o |-> live_q && !live_d);

  a_pivot_owed_to_waiting_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ls_pivot_owed_i |-> live_q &&
      (state_q == SeqDrain || (state_q == SeqPivotWait && pivot_wait_q)))
  else $error("pivot result owed to a job that does not wait for it");

  a_drain_ends_without_pivot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SeqDrain && state_d != SeqDrain |-> !ls_pivot_owed_i)
  else $error("drain ends while a pivot result is owed");
`endif

endmodule
