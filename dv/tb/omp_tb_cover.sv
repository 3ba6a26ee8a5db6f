module omp_tb_cover
  import omp_pkg::*;
  import omp_jm_pkg::*;
#(
    parameter int unsigned BUILD = 0
);
  localparam omp_cfg_t Cfg = build_cfg(BUILD);
  localparam int unsigned RootLevel = $clog2(Cfg.lanes) - 1;

  logic clk;
  logic rst_n;

  assign clk   = omp_tb_top.clk;
  assign rst_n = omp_tb_top.u_dut.rst_n;

  // A run that fails ends in $fatal, which skips the generated main's data write.
  import "DPI-C" function void omp_cov_write_on_exit();

  initial omp_cov_write_on_exit();

  // TRANSFER KINDS
  localparam logic [2:0] XferDesc = 3'd0;
  localparam logic [2:0] XferPilot = 3'd1;
  localparam logic [2:0] XferResult = 3'd2;
  localparam logic [2:0] XferCompletion = 3'd3;
  localparam logic [2:0] XferLoad = 3'd4;

  // SLOT EVENTS
  localparam logic [2:0] SlotStart = 3'd0;
  localparam logic [2:0] SlotDoneOk = 3'd1;
  localparam logic [2:0] SlotCrcFail = 3'd2;
  localparam logic [2:0] SlotReadError = 3'd3;
  localparam logic [2:0] SlotAbort = 3'd4;
  localparam logic [2:0] SlotBadShape = 3'd5;
  localparam logic [2:0] SlotBusyRefused = 3'd6;

  // JOB PHASES
  localparam logic [2:0] PhaseQueued = 3'd0;  // admitted, descriptor or pilot reads not done
  localparam logic [2:0] PhasePrefetched = 3'd1;  // pilots in the buffer, array not yet taken
  localparam logic [2:0] PhaseSearching = 3'd2;
  localparam logic [2:0] PhaseSolving = 3'd3;  // back substitution
  localparam logic [2:0] PhaseWriting = 3'd4;  // result or completion entry being written

  localparam logic KillByAbort = 1'b0;
  localparam logic KillByWatchdog = 1'b1;

  // COMPLETION STATUS AGAINST THE DECIDING SOURCE
  // Each status comes from the sources the error-log table gives for it and from no other,
  // so only those pairs are bins. A failed completion-entry write decides no status, since
  // the entry already carries one, so it is a coverpoint of its own.
  covergroup cg_completion with function sample (
      omp_status_e status, omp_err_src_e source, logic entry_failed
  );
    cp_status_source: coverpoint {status, source} {
      bins ok = {{StatusOk, ErrSrcNone}};
      bins desc_invalid = {{StatusDescInvalid, ErrSrcDescCheck}};
      bins dict_not_ready = {{StatusDictNotReady, ErrSrcDescCheck}};
      bins dict_mismatch = {{StatusDictMismatch, ErrSrcDescCheck}};
      bins desc_read = {{StatusDescReadErr, ErrSrcDescRead}};
      bins pilot_read = {{StatusPilotReadErr, ErrSrcPilotRead}};
      bins result_write = {{StatusResultWriteErr, ErrSrcResultWrite}};
      bins ecc_dict = {{StatusEccUncorrectable, ErrSrcDictEcc}};
      bins ecc_qstore = {{StatusEccUncorrectable, ErrSrcQStoreEcc}};
      bins ecc_pilot = {{StatusEccUncorrectable, ErrSrcPilotEcc}};
      bins ecc_rstore = {{StatusEccUncorrectable, ErrSrcRStoreEcc}};
      bins watchdog = {{StatusWatchdog, ErrSrcWatchdog}};
      bins aborted = {{StatusAborted, ErrSrcAbort}};
    }
    cp_entry_failed: coverpoint {entry_failed, status == StatusOk} {
      bins on_ok_job = {2'b11};
      bins on_failed_job = {2'b10};
    }
  endgroup

  // STOP REASONS OF JOBS THAT COMPLETED OK
  // NONE is only given to jobs that never reached a stop test, which never complete OK.
  covergroup cg_stop with function sample (omp_stop_e reason);
    cp_stop: coverpoint reason {
      bins k_reached = {StopKReached};
      bins energy = {StopEnergy};
      bins stalled = {StopStalled};
      bins pivot_limit = {StopPivotLimit};
    }
  endgroup

  // VERDICTS ON A RISING ENERGY
  covergroup cg_rise with function sample (omp_stop_e reason);
    cp_rise: coverpoint reason {bins stalled_atom_dropped = {StopStalled};}
  endgroup

  // AXI ERRORS BY TRANSFER KIND
  // For descriptor and pilot reads the flag tells whether the failing job is the prefetched
  // one (an older job is still in its place). A result or completion write belongs to the
  // oldest job, and a load to no job, so there the flag tells whether a job sat in a place
  // beside the failing transfer.
  covergroup cg_axi_error with function sample (logic [2:0] kind, logic [1:0] resp, logic beside);
    cp_kind_resp_place: coverpoint {kind, resp, beside} {
      bins desc_slverr_running = {{XferDesc, RespSlverr, 1'b0}};
      bins desc_slverr_prefetched = {{XferDesc, RespSlverr, 1'b1}};
      bins desc_decerr_running = {{XferDesc, RespDecerr, 1'b0}};
      bins desc_decerr_prefetched = {{XferDesc, RespDecerr, 1'b1}};
      bins pilot_slverr_running = {{XferPilot, RespSlverr, 1'b0}};
      bins pilot_slverr_prefetched = {{XferPilot, RespSlverr, 1'b1}};
      bins pilot_decerr_running = {{XferPilot, RespDecerr, 1'b0}};
      bins pilot_decerr_prefetched = {{XferPilot, RespDecerr, 1'b1}};
      bins result_slverr_alone = {{XferResult, RespSlverr, 1'b0}};
      bins result_slverr_beside = {{XferResult, RespSlverr, 1'b1}};
      bins result_decerr_alone = {{XferResult, RespDecerr, 1'b0}};
      bins result_decerr_beside = {{XferResult, RespDecerr, 1'b1}};
      bins completion_slverr_alone = {{XferCompletion, RespSlverr, 1'b0}};
      bins completion_slverr_beside = {{XferCompletion, RespSlverr, 1'b1}};
      bins completion_decerr_alone = {{XferCompletion, RespDecerr, 1'b0}};
      bins completion_decerr_beside = {{XferCompletion, RespDecerr, 1'b1}};
      bins load_slverr_alone = {{XferLoad, RespSlverr, 1'b0}};
      bins load_slverr_beside = {{XferLoad, RespSlverr, 1'b1}};
      bins load_decerr_alone = {{XferLoad, RespDecerr, 1'b0}};
      bins load_decerr_beside = {{XferLoad, RespDecerr, 1'b1}};
    }
  endgroup

  // ECC FINDINGS BY MEMORY
  covergroup cg_ecc with function sample (logic [2:0] ram, logic uncorrectable);
    cp_ram_kind: coverpoint {ram, uncorrectable} {
      bins dict_single = {{3'd0, 1'b0}};
      bins dict_double = {{3'd0, 1'b1}};
      bins qstore_single = {{3'd1, 1'b0}};
      bins qstore_double = {{3'd1, 1'b1}};
      bins pilot_single = {{3'd2, 1'b0}};
      bins pilot_double = {{3'd2, 1'b1}};
      bins rstore_single = {{3'd3, 1'b0}};
      bins rstore_double = {{3'd3, 1'b1}};
      bins loadbuf_single = {{3'd4, 1'b0}};
      bins loadbuf_double = {{3'd4, 1'b1}};
      bins scrub_single = {{3'd5, 1'b0}};
      bins scrub_double = {{3'd5, 1'b1}};
    }
  endgroup

  // SLOT STATE AGAINST LOAD EVENTS
  // The state is the named slot's before the event. A start or a shape refusal needs an
  // idle loader, so the slot is never LOADING then, and a load ends on a LOADING slot only.
  // A START refused while a load runs names either the loading slot or the other one, which
  // is then not LOADING.
  covergroup cg_slot with function sample (logic [2:0] event_kind, omp_slot_state_e state);
    cp_event_state: coverpoint {event_kind, state} {
      bins start_empty = {{SlotStart, SlotEmpty}};
      bins start_valid = {{SlotStart, SlotValid}};
      bins start_failed = {{SlotStart, SlotFailed}};
      bins done_loading = {{SlotDoneOk, SlotLoading}};
      bins crc_loading = {{SlotCrcFail, SlotLoading}};
      bins read_error_loading = {{SlotReadError, SlotLoading}};
      bins abort_loading = {{SlotAbort, SlotLoading}};
      bins bad_shape_empty = {{SlotBadShape, SlotEmpty}};
      bins bad_shape_valid = {{SlotBadShape, SlotValid}};
      bins bad_shape_failed = {{SlotBadShape, SlotFailed}};
      bins busy_refused_empty = {{SlotBusyRefused, SlotEmpty}};
      bins busy_refused_loading = {{SlotBusyRefused, SlotLoading}};
      bins busy_refused_valid = {{SlotBusyRefused, SlotValid}};
      bins busy_refused_failed = {{SlotBusyRefused, SlotFailed}};
    }
  endgroup

  // KILLS BY JOB PHASE
  // An abort of a job in its writing phase comes after its back substitution has finished,
  // so it is ignored, and the bin counts the ignored abort.
  covergroup cg_kill with function sample (logic cause, logic [2:0] phase);
    cp_cause_phase: coverpoint {cause, phase} {
      bins abort_queued = {{KillByAbort, PhaseQueued}};
      bins abort_prefetched = {{KillByAbort, PhasePrefetched}};
      bins abort_searching = {{KillByAbort, PhaseSearching}};
      bins abort_solving = {{KillByAbort, PhaseSolving}};
      bins abort_writing = {{KillByAbort, PhaseWriting}};
      bins watchdog_queued = {{KillByWatchdog, PhaseQueued}};
      bins watchdog_prefetched = {{KillByWatchdog, PhasePrefetched}};
      bins watchdog_searching = {{KillByWatchdog, PhaseSearching}};
      bins watchdog_solving = {{KillByWatchdog, PhaseSolving}};
      bins watchdog_writing = {{KillByWatchdog, PhaseWriting}};
    }
  endgroup

  cg_completion completion_cov = new;
  cg_stop stop_cov = new;
  cg_rise rise_cov = new;
  cg_axi_error axi_error_cov = new;
  cg_ecc ecc_cov = new;
  cg_slot slot_cov = new;
  cg_kill kill_cov = new;

  // COMPLETIONS
  logic completer_entry_done;
  logic completer_wr_err;
  logic completer_result_done;

  assign completer_entry_done  = omp_tb_top.u_dut.u_job_mgr.u_completer.entry_done;
  assign completer_result_done = omp_tb_top.u_dut.u_job_mgr.u_completer.result_done;
  assign completer_wr_err      = omp_tb_top.u_dut.u_job_mgr.u_completer.wr_err;

  // A result write error or a watchdog expiry met while the completer writes a job decides
  // its status in the completer, and the job's fault record keeps no source for it, so the
  // source is taken from the completer's own deciding event.
  omp_err_src_e completer_source;
  omp_err_src_e decided_source;

  always @(posedge clk) begin
    if (!rst_n || completer_entry_done) begin
      completer_source <= ErrSrcNone;
    end else if (omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.status == StatusOk
                 && completer_source == ErrSrcNone) begin
      if (omp_tb_top.u_dut.u_job_mgr.u_completer.expire) begin
        completer_source <= ErrSrcWatchdog;
      end else if (completer_result_done && completer_wr_err) begin
        completer_source <= ErrSrcResultWrite;
      end
    end
  end

  assign decided_source = omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.faults.source != ErrSrcNone
      ? omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.faults.source : completer_source;

  always @(posedge clk) begin
    if (rst_n && completer_entry_done) begin
      completion_cov.sample(omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.status, decided_source,
                            completer_wr_err);
      if (omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.status == StatusOk) begin
        stop_cov.sample(omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.stop);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && omp_tb_top.u_dut.u_seq.orth_stat_i.verdict_valid
        && !omp_tb_top.u_dut.u_seq.verdict_e0_q && omp_tb_top.u_dut.u_seq.orth_stat_i.rise) begin
      rise_cov.sample(omp_tb_top.u_dut.u_seq.verdict_reason);
    end
  end

  // AXI ERRORS
  logic [1:0] place_valid;
  logic       oldest;
  logic       fetch_place;
  logic       pilot_place;

  assign place_valid[0] = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.valid[0];
  assign place_valid[1] = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.valid[1];
  assign oldest         = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.oldest_q;
  assign fetch_place    = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.fetch_place;
  assign pilot_place    = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.pilot_place;

  function automatic logic failed_resp(logic [1:0] resp);
    return resp == RespSlverr || resp == RespDecerr;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (omp_tb_top.u_dut.desc_done_valid && failed_resp(omp_tb_top.u_dut.desc_done_resp)) begin
        axi_error_cov.sample(XferDesc, omp_tb_top.u_dut.desc_done_resp,
                             place_valid[!fetch_place] && oldest != fetch_place);
      end
      if (omp_tb_top.u_dut.pilot_done_valid && failed_resp(omp_tb_top.u_dut.pilot_done_resp))
      begin
        axi_error_cov.sample(XferPilot, omp_tb_top.u_dut.pilot_done_resp,
                             place_valid[!pilot_place] && oldest != pilot_place);
      end
      if (completer_result_done && completer_wr_err) begin
        axi_error_cov.sample(XferResult, omp_tb_top.u_dut.wr_done_resp, place_valid != '0);
      end
      if (completer_entry_done && completer_wr_err) begin
        axi_error_cov.sample(XferCompletion, omp_tb_top.u_dut.wr_done_resp, place_valid != '0);
      end
      if (omp_tb_top.u_dut.load_done_valid && failed_resp(omp_tb_top.u_dut.load_done_resp)) begin
        axi_error_cov.sample(XferLoad, omp_tb_top.u_dut.load_done_resp, place_valid != '0);
      end
    end
  end

  // ECC FINDINGS
  task automatic sample_ecc(logic [2:0] ram, logic corrected, logic uncorrectable);
    if (corrected) ecc_cov.sample(ram, 1'b0);
    if (uncorrectable) ecc_cov.sample(ram, 1'b1);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (omp_tb_top.u_dut.dict_ecc_valid) begin
        sample_ecc(3'd0, omp_tb_top.u_dut.dict_ecc.corrected,
                   omp_tb_top.u_dut.dict_ecc.uncorrectable);
      end
      if (omp_tb_top.u_dut.qstore_ecc_valid) begin
        sample_ecc(3'd1, omp_tb_top.u_dut.qstore_ecc.corrected,
                   omp_tb_top.u_dut.qstore_ecc.uncorrectable);
      end
      if (omp_tb_top.u_dut.pilot_ecc_valid) begin
        sample_ecc(3'd2, omp_tb_top.u_dut.pilot_ecc.corrected,
                   omp_tb_top.u_dut.pilot_ecc.uncorrectable);
      end
      if (omp_tb_top.u_dut.ls_ecc_valid) begin
        sample_ecc(3'd3, omp_tb_top.u_dut.ls_ecc.corrected, omp_tb_top.u_dut.ls_ecc.uncorrectable);
      end
      if (omp_tb_top.u_dut.dma_ecc_valid) begin
        sample_ecc(3'd4, omp_tb_top.u_dut.dma_ecc.corrected,
                   omp_tb_top.u_dut.dma_ecc.uncorrectable);
      end
      if (omp_tb_top.u_dut.scrub_event_valid) begin
        sample_ecc(3'd5, omp_tb_top.u_dut.scrub_event.corrected,
                   omp_tb_top.u_dut.scrub_event.uncorrectable);
      end
    end
  end

  // SLOT EVENTS
  // A load end is taken from the loader's load_end, one cycle ahead of done_o, because the
  // slot state already holds the outcome when done_o rises.
  omp_slot_info_t [1:0] slot_info;
  logic                 loader_accept;
  logic                 loader_bad_shape;
  logic                 loader_done;
  logic                 loader_slot;
  logic                 start_slot;
  omp_load_status_e     loader_status;
  logic                 busy_refused;
  logic                 refused_slot;

  assign slot_info        = omp_tb_top.u_dut.slot_info;
  assign loader_accept    = omp_tb_top.u_dut.u_dict_store.u_loader.accept;
  assign loader_bad_shape = omp_tb_top.u_dut.u_dict_store.u_loader.bad_shape;
  assign loader_done      = omp_tb_top.u_dut.u_dict_store.u_loader.load_end;
  assign loader_slot      = omp_tb_top.u_dut.u_dict_store.u_loader.slot_q;
  assign loader_status    = omp_tb_top.u_dut.u_dict_store.u_loader.final_status;
  assign start_slot       = omp_tb_top.u_dut.u_dict_store.u_loader.desc_i.slot;
  assign busy_refused     = omp_tb_top.u_dut.u_job_mgr.u_regs.access
      && omp_tb_top.u_dut.u_job_mgr.u_regs.apb_req_i.pwrite
      && omp_tb_top.u_dut.u_job_mgr.u_regs.offset == 12'h074
      && omp_tb_top.u_dut.u_job_mgr.u_regs.start_bit
      && !omp_tb_top.u_dut.u_job_mgr.u_regs.abort_bit
      && omp_tb_top.u_dut.u_job_mgr.u_regs.load_busy;
  assign refused_slot     = omp_tb_top.u_dut.u_job_mgr.u_regs.wdata[8];

  always @(posedge clk) begin
    if (rst_n) begin
      if (loader_accept) slot_cov.sample(SlotStart, slot_info[start_slot].state);
      if (loader_bad_shape) slot_cov.sample(SlotBadShape, slot_info[start_slot].state);
      if (busy_refused) slot_cov.sample(SlotBusyRefused, slot_info[refused_slot].state);
      if (loader_done) begin
        unique case (loader_status)
          LoadOk: slot_cov.sample(SlotDoneOk, slot_info[loader_slot].state);
          LoadCrcError: slot_cov.sample(SlotCrcFail, slot_info[loader_slot].state);
          LoadReadError: slot_cov.sample(SlotReadError, slot_info[loader_slot].state);
          LoadAborted: slot_cov.sample(SlotAbort, slot_info[loader_slot].state);
          default: ;
        endcase
      end
    end
  end

  // KILLS
  // A place's phase comes from its stage, and a running job is solving while the LS unit's
  // back substitution holds its ring index.
  logic solve_busy;
  logic [RingIdxW-1:0] solve_ring;

  assign solve_busy = omp_tb_top.u_dut.u_ls.bs_pending_q;
  assign solve_ring = omp_tb_top.u_dut.u_ls.solve_ring_q;

  function automatic logic [2:0] place_phase(logic [2:0] stage, logic [RingIdxW-1:0] ring);
    if (stage == 3'd6) return (solve_busy && solve_ring == ring) ? PhaseSolving : PhaseSearching;
    if (stage == 3'd4 || stage == 3'd5) return PhasePrefetched;
    return PhaseQueued;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.abort_hit[p]) begin
          kill_cov.sample(KillByAbort, place_phase(
                          omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.stage_q[p],
                          omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.ring_idx_q[p]));
        end else if (omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.expire[p]) begin
          kill_cov.sample(KillByWatchdog, place_phase(
                          omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.stage_q[p],
                          omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.ring_idx_q[p]));
        end
      end
      if (omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.abort_valid_i
          && omp_tb_top.u_dut.u_job_mgr.u_completer.state_q != 3'd0
          && omp_tb_top.u_dut.u_job_mgr.u_completer.job_q.ring_idx
             == omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.abort_idx_i) begin
        kill_cov.sample(KillByAbort, PhaseWriting);
      end
      if (omp_tb_top.u_dut.u_job_mgr.u_completer.expire) begin
        kill_cov.sample(KillByWatchdog, PhaseWriting);
      end
    end
  end

  // SINGLE EVENTS
  logic [RingPtrW-1:0] sq_head;
  logic [RingPtrW-1:0] sq_tail;
  logic [RingPtrW-1:0] cq_head;
  logic [RingPtrW-1:0] cq_tail;

  assign sq_head = omp_tb_top.u_dut.u_job_mgr.sq_head;
  assign cq_tail = omp_tb_top.u_dut.u_job_mgr.cq_tail;
  assign sq_tail = omp_tb_top.u_dut.u_job_mgr.u_regs.sq_tail_q;
  assign cq_head = omp_tb_top.u_dut.u_job_mgr.u_regs.cq_head_q;

  c_submission_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(sq_head[RingIdxW-1:0]) == '1 && sq_head[RingIdxW-1:0] == '0);

  c_completion_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      $past(cq_tail[RingIdxW-1:0]) == '1 && cq_tail[RingIdxW-1:0] == '0);

  c_submission_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      RingPtrW'(sq_tail - sq_head) == RingPtrW'(RingEntries));

  // every completion place reserved, so admission waits for CQ_HEAD
  c_completion_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      RingPtrW'(sq_head - cq_head) == RingPtrW'(RingEntries));

  // K AT THE ARRAY AND AT THE CHECK
  logic    job_taken;
  logic    checked;
  omp_desc_t checked_desc;

  assign job_taken = omp_tb_top.u_dut.job_valid && omp_tb_top.u_dut.job_ready;
  assign checked = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.deciding
      && omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.check_fail
      && omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.check_status == StatusDescInvalid;
  assign checked_desc = omp_tb_top.u_dut.u_job_mgr.u_ring_fetch.desc_q[fetch_place];

  c_k_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_taken && omp_tb_top.u_dut.job.k == 1);

  c_k_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_taken && omp_tb_top.u_dut.job.k == Cfg.k_max);

  c_k_zero_refused :
  cover property (@(posedge clk) disable iff (!rst_n) checked && checked_desc.k == 0);

  c_k_above_max_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      checked && 32'(checked_desc.k) > Cfg.k_max);

  c_k_above_m_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      checked && checked_desc.k != 0 && 32'(checked_desc.k) <= Cfg.k_max
      && 16'(checked_desc.k) > checked_desc.m && checked_desc.m != 0);

  // ARGMAX AND PIVOTS
  // A tie at the root of the lane tree, and a tie between atom groups of one search.
  c_tie_in_tree :
  cover property (@(posedge clk) disable iff (!rst_n)
      omp_tb_top.u_dut.u_corr_array.u_argmax_tree.g_level[RootLevel].in[0].valid
      && omp_tb_top.u_dut.u_corr_array.u_argmax_tree.g_level[RootLevel].in[1].valid
      && omp_tb_top.u_dut.u_corr_array.u_argmax_tree.g_level[RootLevel].in[0].mag
         == omp_tb_top.u_dut.u_corr_array.u_argmax_tree.g_level[RootLevel].in[1].mag);

  c_tie_between_groups :
  cover property (@(posedge clk) disable iff (!rst_n)
      omp_tb_top.u_dut.u_corr_array.cand_any && omp_tb_top.u_dut.u_corr_array.best_held
      && omp_tb_top.u_dut.u_corr_array.cand_best_mag == omp_tb_top.u_dut.u_corr_array.best_mag_q);

  c_pivot_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
      omp_tb_top.u_dut.u_seq.u_fsm.pivot_valid_i && omp_tb_top.u_dut.u_seq.u_fsm.pivot_wait_q
      && !omp_tb_top.u_dut.u_seq.u_fsm.pivot_i.accept);

  // the two ways to PIVOT_LIMIT: rejections past the limit, or no unmasked atom left
  c_stop_reject_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      omp_tb_top.u_dut.u_seq.u_fsm.pivot_valid_i && omp_tb_top.u_dut.u_seq.u_fsm.pivot_wait_q
      && !omp_tb_top.u_dut.u_seq.u_fsm.pivot_i.accept
      && omp_tb_top.u_dut.u_seq.u_fsm.state_d == SeqFinish
      && omp_tb_top.u_dut.u_seq.u_fsm.stop_d == StopPivotLimit);

  c_stop_all_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
      omp_tb_top.u_dut.u_seq.u_fsm.state_q == SeqSearchWait
      && omp_tb_top.u_dut.u_seq.u_fsm.state_d == SeqFinish
      && !omp_tb_top.u_dut.u_seq.u_fsm.result_found_i);

endmodule

bind omp_tb_top omp_tb_cover #(.BUILD(BUILD)) u_cover ();
