// Job manager: registers, submission fetch and in-order completion.
module omp_job_mgr
  import omp_pkg::*;
  import omp_jm_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = omp_pkg::apb_req_t,
    parameter type apb_rsp_t = omp_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // descriptor reads
    output logic                 desc_req_valid_o,
    input  logic                 desc_req_ready_i,
    output omp_dma_req_t         desc_req_o,
    input  logic                 desc_beat_valid_i,
    input  logic         [127:0] desc_beat_data_i,
    input  logic                 desc_beat_last_i,
    input  logic                 desc_done_valid_i,
    input  logic         [  1:0] desc_done_resp_i,

    // pilot reads, the beats go to the orthogonalizer
    output logic               pilot_req_valid_o,
    input  logic               pilot_req_ready_i,
    output omp_dma_req_t       pilot_req_o,
    input  logic               pilot_done_valid_i,
    input  logic         [1:0] pilot_done_resp_i,

    // result and completion writes
    output logic                 wr_req_valid_o,
    input  logic                 wr_req_ready_i,
    output omp_dma_req_t         wr_req_o,
    output logic                 wr_data_valid_o,
    input  logic                 wr_data_ready_i,
    output logic         [127:0] wr_data_o,
    output logic         [ 15:0] wr_strb_o,
    output logic                 wr_last_o,
    input  logic                 wr_done_valid_i,
    input  logic         [  1:0] wr_done_resp_i,

    // sequencer
    output logic      job_valid_o,
    input  logic      job_ready_i,
    output omp_job_t  job_o,
    output logic      pilot_ready_o,
    input  logic      pilot_free_i,
    input  logic      done_valid_i,
    output logic      done_ready_o,
    input  omp_done_t done_i,
    output logic      kill_valid_o,
    output ring_idx_t kill_ring_idx_o,
    input  logic      kill_ack_i,
    output omp_tune_t tune_o,
    input  logic      ls_wait_i,
    input  ring_idx_t ls_wait_ring_idx_i,

    // result state
    output logic             res_rd_set_o,
    output logic [   KW-1:0] res_rd_index_o,
    input  logic [AtomW-1:0] res_rd_atom_i,
    input  logic [     63:0] res_rd_coef_i,
    input  logic [     31:0] res_rd_energy_i,

    // dictionary store
    input  omp_slot_info_t   [ 1:0] slot_info_i,
    output logic             [ 1:0] slot_in_use_o,
    output logic                    load_start_o,
    output logic                    load_abort_o,
    output omp_load_desc_t          load_desc_o,
    input  omp_load_status_e        load_status_i,
    input  logic                    load_done_i,
    input  logic                    load_read_error_i,
    output logic             [31:0] scrub_interval_o,
    input  logic                    ecc_valid_i,
    input  omp_ecc_flag_t           ecc_i,

    // other ECC findings
    input logic             ls_ecc_valid_i,
    input omp_ecc_flag_t    ls_ecc_i,
    input logic             dma_ecc_valid_i,
    input omp_ecc_flag_t    dma_ecc_i,
    input logic             qstore_ecc_valid_i,
    input omp_ecc_flag_t    qstore_ecc_i,
    input logic             pilot_ecc_valid_i,
    input omp_ecc_flag_t    pilot_ecc_i,
    input logic             scrub_event_valid_i,
    input omp_scrub_event_t scrub_event_i
);

  // REGISTER WIRES
  logic                        enable;
  logic                        load_accept;
  addr_t                       sq_base;
  ring_ptr_t                   sq_tail;
  ring_ptr_t                   sq_head;
  ring_ptr_t                   sq_commit;
  logic                        pointer_write;
  addr_t                       cq_base;
  ring_ptr_t                   cq_head;
  ring_ptr_t                   cq_tail;
  logic           [      31:0] cq_sequence;
  logic           [      31:0] watchdog_limit;
  logic                        abort_valid;
  ring_idx_t                   abort_idx;
  logic                        fetching;
  logic                        busy;
  logic                        kill_busy;
  logic                        ls_ecc_fatal;
  logic           [      31:0] ls_ecc_tag;

  // FETCH TO COMPLETER
  logic                        rec_valid;
  omp_jm_rec_t                 rec;
  logic                        rec_pop;
  logic                        dead_valid;
  omp_jm_dead_t                dead;
  logic                        dead_pop;
  logic                        set_free;
  logic                        set_free_idx;
  logic           [       1:0] fetch_slot_use;
  logic           [       1:0] comp_slot_use;

  // EVENTS
  logic           [       1:0] fetch_axi_errors;
  logic           [       1:0] fetch_watchdogs;
  logic                        abort_kill;
  logic                        abort_ignored;
  logic           [CountW-1:0] rejects;
  logic                        completion;
  logic                        job_error;
  logic                        completion_err;
  logic                        comp_axi_error;
  logic                        comp_watchdog;
  logic                        log_valid;
  omp_log_entry_t              log_entry;
  omp_jm_events_t              events;

  assign busy = fetching || (sq_head != cq_tail);
  assign ls_ecc_fatal = ls_ecc_valid_i && ls_ecc_i.uncorrectable;

  always_comb begin
    events.completion     = completion;
    events.job_error      = job_error;
    events.completion_err = completion_err;
    events.axi_errors     = fetch_axi_errors + 2'(comp_axi_error);
    events.watchdogs      = fetch_watchdogs + 2'(comp_watchdog);
    events.abort_kill     = abort_kill;
    events.abort_ignored  = abort_ignored;
    events.rejects        = rejects;
  end

  // REGISTERS
  omp_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .enable_o           (enable),
      .sq_base_o          (sq_base),
      .sq_tail_o          (sq_tail),
      .pointer_write_o    (pointer_write),
      .cq_base_o          (cq_base),
      .cq_head_o          (cq_head),
      .watchdog_limit_o   (watchdog_limit),
      .abort_valid_o      (abort_valid),
      .abort_idx_o        (abort_idx),
      .tune_o             (tune_o),
      .scrub_interval_o   (scrub_interval_o),
      .load_start_o       (load_start_o),
      .load_accept_o      (load_accept),
      .load_abort_o       (load_abort_o),
      .load_desc_o        (load_desc_o),
      .load_status_i      (load_status_i),
      .load_done_i        (load_done_i),
      .load_read_error_i  (load_read_error_i),
      .slot_info_i        (slot_info_i),
      .sq_head_i          (sq_head),
      .sq_commit_i        (sq_commit),
      .cq_tail_i          (cq_tail),
      .cq_sequence_i      (cq_sequence),
      .busy_i             (busy),
      .ecc_valid_i        (ecc_valid_i),
      .ecc_i              (ecc_i),
      .ls_ecc_valid_i     (ls_ecc_valid_i),
      .ls_ecc_i           (ls_ecc_i),
      .ls_ecc_tag_i       (ls_ecc_tag),
      .dma_ecc_valid_i    (dma_ecc_valid_i),
      .dma_ecc_i          (dma_ecc_i),
      .qstore_ecc_valid_i (qstore_ecc_valid_i),
      .qstore_ecc_i       (qstore_ecc_i),
      .pilot_ecc_valid_i  (pilot_ecc_valid_i),
      .pilot_ecc_i        (pilot_ecc_i),
      .scrub_event_valid_i(scrub_event_valid_i),
      .scrub_event_i      (scrub_event_i),
      .events_i           (events),
      .log_valid_i        (log_valid),
      .log_i              (log_entry)
  );

  // SUBMISSION SIDE
  omp_ring_fetch #(
      .Cfg(Cfg)
  ) u_ring_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable),
      .sq_base_i         (sq_base),
      .sq_tail_i         (sq_tail),
      .cq_head_i         (cq_head),
      .watchdog_limit_i  (watchdog_limit),
      .abort_valid_i     (abort_valid),
      .abort_idx_i       (abort_idx),
      .pointer_write_i   (pointer_write),
      .sq_head_o         (sq_head),
      .sq_commit_o       (sq_commit),
      .fetching_o        (fetching),
      .desc_req_valid_o  (desc_req_valid_o),
      .desc_req_ready_i  (desc_req_ready_i),
      .desc_req_o        (desc_req_o),
      .desc_beat_valid_i (desc_beat_valid_i),
      .desc_beat_data_i  (desc_beat_data_i),
      .desc_done_valid_i (desc_done_valid_i),
      .desc_done_resp_i  (desc_done_resp_i),
      .pilot_req_valid_o (pilot_req_valid_o),
      .pilot_req_ready_i (pilot_req_ready_i),
      .pilot_req_o       (pilot_req_o),
      .pilot_done_valid_i(pilot_done_valid_i),
      .pilot_done_resp_i (pilot_done_resp_i),
      .job_valid_o       (job_valid_o),
      .job_ready_i       (job_ready_i),
      .job_o             (job_o),
      .pilot_ready_o     (pilot_ready_o),
      .pilot_free_i      (pilot_free_i),
      .done_valid_i      (done_valid_i),
      .done_ready_o      (done_ready_o),
      .done_i            (done_i),
      .kill_valid_o      (kill_valid_o),
      .kill_ring_idx_o   (kill_ring_idx_o),
      .kill_ack_i        (kill_ack_i),
      .kill_busy_o       (kill_busy),
      .ls_wait_i         (ls_wait_i),
      .ls_wait_ring_idx_i(ls_wait_ring_idx_i),
      .ls_ecc_fatal_i    (ls_ecc_fatal),
      .ls_ecc_ring_idx_i (ls_ecc_i.ring_idx),
      .ls_ecc_tag_o      (ls_ecc_tag),
      .slot_info_i       (slot_info_i),
      .load_accept_i     (load_accept),
      .load_slot_i       (load_desc_o.slot),
      .slot_use_o        (fetch_slot_use),
      .cq_tail_i         (cq_tail),
      .rec_valid_o       (rec_valid),
      .rec_pop_i         (rec_pop),
      .rec_o             (rec),
      .dead_valid_o      (dead_valid),
      .dead_o            (dead),
      .dead_pop_i        (dead_pop),
      .set_free_i        (set_free),
      .set_free_idx_i    (set_free_idx),
      .axi_errors_o      (fetch_axi_errors),
      .watchdogs_o       (fetch_watchdogs),
      .abort_kill_o      (abort_kill),
      .abort_ignored_o   (abort_ignored),
      .rejects_o         (rejects)
  );

  // COMPLETION SIDE
  omp_completer u_completer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cq_base_i       (cq_base),
      .watchdog_limit_i(watchdog_limit),
      .cq_tail_o       (cq_tail),
      .cq_sequence_o   (cq_sequence),
      .slot_use_o      (comp_slot_use),
      .rec_valid_i     (rec_valid),
      .rec_i           (rec),
      .rec_pop_o       (rec_pop),
      .dead_valid_i    (dead_valid),
      .dead_i          (dead),
      .dead_pop_o      (dead_pop),
      .kill_valid_i    (kill_busy),
      .kill_ring_idx_i (kill_ring_idx_o),
      .set_free_o      (set_free),
      .set_free_idx_o  (set_free_idx),
      .res_rd_set_o    (res_rd_set_o),
      .res_rd_index_o  (res_rd_index_o),
      .res_rd_atom_i   (res_rd_atom_i),
      .res_rd_coef_i   (res_rd_coef_i),
      .res_rd_energy_i (res_rd_energy_i),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_data_valid_o (wr_data_valid_o),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_data_o       (wr_data_o),
      .wr_strb_o       (wr_strb_o),
      .wr_last_o       (wr_last_o),
      .wr_done_valid_i (wr_done_valid_i),
      .wr_done_resp_i  (wr_done_resp_i),
      .completion_o    (completion),
      .job_error_o     (job_error),
      .completion_err_o(completion_err),
      .axi_error_o     (comp_axi_error),
      .watchdog_o      (comp_watchdog),
      .log_valid_o     (log_valid),
      .log_o           (log_entry)
  );

  assign slot_in_use_o = fetch_slot_use | comp_slot_use;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The lint tool takes disable iff for a synchronous use of the reset that the parts flop
  // asynchronously; the assertions sample it only.
  /* verilator lint_off SYNCASYNCNET */
  // every consumed entry completes once, in ring order
  a_completions_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_head - cq_tail <= ring_ptr_t'(ReorderDepth));

  a_done_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i && !done_ready_o |=> done_valid_i && $stable(
      done_i
  ));

  // the descriptor read is exactly four beats
  a_desc_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i && desc_beat_last_i |-> u_ring_fetch.u_job_fetch.beat_q == 2'd3);

  a_ecc_flags_name_a_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!ls_ecc_valid_i || ls_ecc_i.corrected || ls_ecc_i.uncorrectable)
      && (!dma_ecc_valid_i || dma_ecc_i.corrected || dma_ecc_i.uncorrectable)
      && (!scrub_event_valid_i || scrub_event_i.corrected || scrub_event_i.uncorrectable)
      && (!qstore_ecc_valid_i || qstore_ecc_i.corrected || qstore_ecc_i.uncorrectable)
      && (!pilot_ecc_valid_i || pilot_ecc_i.corrected || pilot_ecc_i.uncorrectable));

  // the job at CQ_TAIL, once consumed, is in a place, the retire table, the done record or
  // the completer
  a_tail_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sq_head != cq_tail) |-> dead_valid || (rec_valid && (rec.ring_idx == cq_tail[RingIdxW-1:0]))
      || (u_ring_fetch.valid[0] && (u_ring_fetch.ring_idx_q[0] == cq_tail[RingIdxW-1:0]))
      || (u_ring_fetch.valid[1] && (u_ring_fetch.ring_idx_q[1] == cq_tail[RingIdxW-1:0]))
      || (u_completer.state_q != 3'd0));

  a_tail_not_past_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_tail != $past(
      cq_tail
  ) |-> $past(
      sq_head
  ) != $past(
      cq_tail
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
