// Job places from submission to done, with admission, job offer, watchdog and kills.
module omp_ring_fetch
  import omp_pkg::*;
  import omp_jm_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // registers
    input  logic             enable_i,
    input  addr_t            sq_base_i,
    input  ring_ptr_t        sq_tail_i,
    input  ring_ptr_t        cq_head_i,
    input  logic      [31:0] watchdog_limit_i,
    input  logic             abort_valid_i,
    input  ring_idx_t        abort_idx_i,
    input  logic             pointer_write_i,
    output ring_ptr_t        sq_head_o,
    output ring_ptr_t        sq_commit_o,
    output logic             fetching_o,

    // descriptor reads
    output logic                              desc_req_valid_o,
    input  logic                              desc_req_ready_i,
    output omp_dma_req_t                      desc_req_o,
    input  logic                              desc_beat_valid_i,
    input  logic         [Cfg.axi_data_w-1:0] desc_beat_data_i,
    input  logic                              desc_done_valid_i,
    input  logic         [               1:0] desc_done_resp_i,

    // pilot reads
    output logic               pilot_req_valid_o,
    input  logic               pilot_req_ready_i,
    output omp_dma_req_t       pilot_req_o,
    input  logic               pilot_done_valid_i,
    input  logic         [1:0] pilot_done_resp_i,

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
    output logic      kill_busy_o,
    input  logic      ls_wait_i,
    input  ring_idx_t ls_wait_ring_idx_i,

    // LS unit double-bit errors
    input  logic             ls_ecc_fatal_i,
    input  ring_idx_t        ls_ecc_ring_idx_i,
    output logic      [31:0] ls_ecc_tag_o,

    // dictionary slots
    input  omp_slot_info_t [1:0] slot_info_i,
    input  logic                 load_accept_i,
    input  logic                 load_slot_i,
    output logic           [1:0] slot_use_o,

    // completer
    input  ring_ptr_t    cq_tail_i,
    output logic         rec_valid_o,
    input  logic         rec_pop_i,
    output omp_jm_rec_t  rec_o,
    output logic         dead_valid_o,
    output omp_jm_dead_t dead_o,
    input  logic         dead_pop_i,
    input  logic         set_free_i,
    input  logic         set_free_idx_i,

    // events
    output logic [       1:0] axi_errors_o,
    output logic [       1:0] watchdogs_o,
    output logic              abort_kill_o,
    output logic              abort_ignored_o,
    output logic [CountW-1:0] rejects_o
);

  typedef enum logic [2:0] {
    PlaceFree      = 3'd0,
    PlaceFetch     = 3'd1,  // descriptor read and checks
    PlacePilotWait = 3'd2,  // checked, waits for the pilot buffer
    PlacePilotRead = 3'd3,
    PlaceReady     = 3'd4,  // pilots in the buffer, not yet offered
    PlaceOffered   = 3'd5,
    PlaceRunning   = 3'd6   // accepted by the sequencer, done not yet taken
  } place_stage_e;

  // PLACES
  place_stage_e        stage_q                                           [      Places];
  ring_idx_t           ring_idx_q                                        [      Places];
  omp_desc_t           desc_q                                            [      Places];
  omp_kill_e           kill_q                                            [      Places];
  logic                kill_sent_q                                       [      Places];
  logic                rset_q                                            [      Places];
  logic         [31:0] watchdog_q                                        [      Places];
  logic                ecc_fatal_q                                       [      Places];
  logic                oldest_q;

  // SHARED STATE
  logic                job_valid_q;
  omp_job_t            job_q;
  logic                offer_place_q;
  logic         [ 1:0] set_busy_q;
  logic                next_set_q;
  logic                kill_valid_q;
  logic                kill_wait_q;
  ring_idx_t           kill_idx_q;

  // PLACE ORDER
  logic                valid                                             [      Places];
  logic                accepted                                          [      Places];
  logic                candidate_valid;
  logic                candidate;  // oldest place not yet accepted
  logic                free_valid;
  logic                free_place;

  always_comb begin
    for (int p = 0; p < Places; p++) begin
      valid[p]    = stage_q[p] != PlaceFree;
      accepted[p] = stage_q[p] == PlaceRunning;
    end
    if (valid[oldest_q] && !accepted[oldest_q]) begin
      candidate_valid = 1'b1;
      candidate       = oldest_q;
    end else begin
      candidate_valid = valid[!oldest_q] && !accepted[!oldest_q];
      candidate       = !oldest_q;
    end
    free_valid = !valid[0] || !valid[1];
    free_place = valid[0];
  end

  // WIRES OF THE PARTS
  logic        rec_valid;
  logic        done_from;
  ring_ptr_t   sq_head;
  logic        alloc;
  logic        fetch_place;
  logic        beat_write;
  logic [1:0]  beat_index;
  logic        desc_done;
  logic        desc_err;
  logic        checking;
  logic        deciding;
  logic        check_fail;
  omp_status_e check_status;
  logic        pilot_start;
  logic        pilot_pick;
  logic        pilot_pick_valid;
  logic        pilot_idle;
  logic        pilot_place;
  logic        pilot_done;
  logic        pilot_err;
  logic        buffer_busy;
  logic        buffer_full;
  logic        buffer_place;


  // PER-PLACE EVENTS
  logic               handshake;
  logic               done_take;
  logic               done_match     [Places];  // this place's done is offered
  logic               is_fetch       [Places];
  logic               is_pilot       [Places];
  logic               err_retire     [Places];
  omp_status_e        err_status     [Places];
  omp_err_src_e       err_source     [Places];
  logic               reads_quiet    [Places];
  logic               abort_hit      [Places];
  logic               array_free     [Places];
  logic               ls_wait        [Places];
  logic               counting       [Places];
  logic               expire         [Places];
  omp_kill_e          kill_now       [Places];
  logic               retire         [Places];
  omp_status_e        retire_status  [Places];
  logic        [31:0] retire_tag     [Places];
  omp_jm_faults_t     retire_faults  [Places];
  logic               ls_hit         [Places];
  logic               ecc_fatal      [Places];
  logic               buffer_release;

  assign handshake = job_valid_q && job_ready_i;
  assign done_take = done_valid_i && !rec_valid;

  always_comb begin
    for (int p = 0; p < Places; p++) begin
      is_fetch[p]   = (stage_q[p] == PlaceFetch) && (fetch_place == 1'(p));
      is_pilot[p]   = (stage_q[p] == PlacePilotRead) && (pilot_place == 1'(p));
      done_match[p] = accepted[p] && done_valid_i && (done_i.ring_idx == ring_idx_q[p]);

      // retirement on an error of the job's own
      err_retire[p] = 1'b0;
      err_status[p] = StatusOk;
      err_source[p] = ErrSrcNone;
      if (is_fetch[p] && desc_done && desc_err) begin
        err_retire[p] = 1'b1;
        err_status[p] = StatusDescReadErr;
        err_source[p] = ErrSrcDescRead;
      end else if (is_fetch[p] && deciding && check_fail) begin
        err_retire[p] = 1'b1;
        err_status[p] = check_status;
        err_source[p] = ErrSrcDescCheck;
      end else if (is_pilot[p] && pilot_done && pilot_err) begin
        err_retire[p] = 1'b1;
        err_status[p] = StatusPilotReadErr;
        err_source[p] = ErrSrcPilotRead;
      end

      // a killed place leaves once none of its reads is outstanding
      case (stage_q[p])
        PlaceFetch:
        reads_quiet[p] = desc_done || checking
            || deciding;
        PlacePilotWait, PlaceReady: reads_quiet[p] = 1'b1;
        PlacePilotRead: reads_quiet[p] = is_pilot[p] && pilot_done;
        PlaceOffered: reads_quiet[p] = !handshake;
        default: reads_quiet[p] = 1'b0;
      endcase

      abort_hit[p] = abort_valid_i && valid[p] && (ring_idx_q[p] == abort_idx_i)
          && (kill_q[p] == KillNone) && !err_retire[p] && !done_match[p];

      // The watchdog runs from the first cycle the array is free for the job, even while its
      // reads are outstanding. It pauses while the job waits only for an earlier job: for a
      // result set, for the LS unit, or with its done behind an earlier job's completion.
      array_free[p] = job_ready_i && candidate_valid && (candidate == 1'(p))
          && !((stage_q[p] == PlaceReady) && set_busy_q[next_set_q]);
      ls_wait[p] = ls_wait_i && accepted[p] && (ls_wait_ring_idx_i == ring_idx_q[p]);
      counting[p] = (kill_q[p] == KillNone) && (accepted[p] || array_free[p]) && !done_match[p]
          && !ls_wait[p];
      expire[p] = counting[p] && (watchdog_limit_i != '0)
          && (watchdog_q[p] >= watchdog_limit_i) && !abort_hit[p] && !err_retire[p];

      if (kill_q[p] != KillNone) begin
        kill_now[p] = kill_q[p];
      end else if (abort_hit[p]) begin
        kill_now[p] = KillAbort;
      end else if (expire[p]) begin
        kill_now[p] = KillWatchdog;
      end else begin
        kill_now[p] = KillNone;
      end

      // A double-bit error in the R store, read during the job's own back substitution,
      // decides the status unless a kill came first.
      ls_hit[p] = ls_ecc_fatal_i && accepted[p] && (ring_idx_q[p] == ls_ecc_ring_idx_i)
          && (kill_q[p] == KillNone);
      ecc_fatal[p] = ecc_fatal_q[p] || ls_hit[p];

      retire[p] = err_retire[p] || ((kill_now[p] != KillNone) && reads_quiet[p]);
      retire_status[p] = (kill_now[p] != KillNone) ? kill_status(kill_now[p]) : err_status[p];
      retire_tag[p] = (is_fetch[p] && desc_done && desc_err) ? '0 : desc_q[p].tag;

      // A read that fails after the kill is logged as a second fault.
      retire_faults[p] = '0;
      if (kill_now[p] != KillNone) begin
        retire_faults[p].source = kill_source(kill_now[p]);
        retire_faults[p].later  = err_source[p];
      end else begin
        retire_faults[p].source = err_source[p];
      end
    end
  end

  // READS
  omp_job_fetch #(
      .Cfg(Cfg)
  ) u_job_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .sq_base_i         (sq_base_i),
      .sq_tail_i         (sq_tail_i),
      .cq_head_i         (cq_head_i),
      .cq_tail_i         (cq_tail_i),
      .pointer_write_i   (pointer_write_i),
      .sq_head_o         (sq_head),
      .sq_commit_o       (sq_commit_o),
      .fetching_o        (fetching_o),
      .desc_req_valid_o  (desc_req_valid_o),
      .desc_req_ready_i  (desc_req_ready_i),
      .desc_req_o        (desc_req_o),
      .desc_beat_valid_i (desc_beat_valid_i),
      .desc_done_valid_i (desc_done_valid_i),
      .desc_done_resp_i  (desc_done_resp_i),
      .pilot_req_valid_o (pilot_req_valid_o),
      .pilot_req_ready_i (pilot_req_ready_i),
      .pilot_req_o       (pilot_req_o),
      .pilot_done_valid_i(pilot_done_valid_i),
      .pilot_done_resp_i (pilot_done_resp_i),
      .slot_info_i       (slot_info_i),
      .load_accept_i     (load_accept_i),
      .load_slot_i       (load_slot_i),
      .free_valid_i      (free_valid),
      .free_place_i      (free_place),
      .fetch_retire_i    (retire[fetch_place]),
      .check_desc_i      (desc_q[fetch_place]),
      .start_fetch_o     (alloc),
      .fetch_place_o     (fetch_place),
      .beat_write_o      (beat_write),
      .beat_index_o      (beat_index),
      .desc_done_o       (desc_done),
      .desc_err_o        (desc_err),
      .checking_o        (checking),
      .deciding_o        (deciding),
      .check_fail_o      (check_fail),
      .check_status_o    (check_status),
      .pilot_start_i     (pilot_start),
      .pilot_pick_i      (pilot_pick),
      .pick_addr_i       (desc_q[pilot_pick].pilot_addr[AddrW-1:0]),
      .pick_m_i          (desc_q[pilot_pick].m),
      .buffer_release_i  (buffer_release),
      .pilot_idle_o      (pilot_idle),
      .pilot_place_o     (pilot_place),
      .pilot_done_o      (pilot_done),
      .pilot_err_o       (pilot_err),
      .buffer_busy_o     (buffer_busy),
      .buffer_full_o     (buffer_full),
      .buffer_place_o    (buffer_place)
  );

  // PILOT BUFFER RELEASE
  logic buffer_owner_gone;
  logic buffer_handed;  // pilots complete and their job offered or accepted
  logic kill_ends;

  assign buffer_handed = buffer_full && ((stage_q[buffer_place] == PlaceOffered)
      || accepted[buffer_place]);

  // A kill ends with its acknowledgement or with the killed job's done, whichever comes
  // first, because the done always follows the end of the job's datapath work.
  assign kill_ends = kill_wait_q && (kill_ack_i || (done_take && (done_i.ring_idx == kill_idx_q)));

  always_comb begin
    buffer_owner_gone = retire[buffer_place];
    if (done_take && done_match[buffer_place]) begin
      buffer_owner_gone = 1'b1;
    end
    if (kill_ends && accepted[buffer_place] && (ring_idx_q[buffer_place] == kill_idx_q)) begin
      buffer_owner_gone = 1'b1;
    end
    buffer_release = buffer_busy && (buffer_owner_gone || (pilot_free_i && buffer_handed));
  end

  // PLACE UPDATE
  logic offer;
  logic kill_pick_valid;
  logic kill_pick;
  logic valid_next[Places];

  // A job is offered only while the sequencer shows it can take one, so a job that waits for
  // the array is still a prefetched job and can be retired without reaching the sequencer.
  assign offer = !job_valid_q && job_ready_i && candidate_valid
      && (stage_q[candidate] == PlaceReady) && (kill_now[candidate] == KillNone)
      && !set_busy_q[next_set_q];

  always_comb begin
    pilot_pick_valid = 1'b0;
    pilot_pick       = oldest_q;
    if (stage_q[oldest_q] == PlacePilotWait) begin
      pilot_pick_valid = 1'b1;
    end else if (stage_q[!oldest_q] == PlacePilotWait) begin
      pilot_pick_valid = 1'b1;
      pilot_pick       = !oldest_q;
    end
  end

  always_comb begin
    for (int p = 0; p < Places; p++) begin
      valid_next[p] = (valid[p] && !retire[p] && !(done_take && done_match[p]))
          || (alloc && (free_place == 1'(p)));
    end
  end

  assign pilot_start = pilot_idle && !buffer_busy && pilot_pick_valid
      && !retire[pilot_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Places; p++) begin
        stage_q[p]     <= PlaceFree;
        ring_idx_q[p]  <= '0;
        desc_q[p]      <= '0;
        kill_q[p]      <= KillNone;
        kill_sent_q[p] <= 1'b0;
        rset_q[p]      <= 1'b0;
        watchdog_q[p]  <= '0;
        ecc_fatal_q[p] <= 1'b0;
      end
      oldest_q <= 1'b0;
    end else begin
      for (int p = 0; p < Places; p++) begin
        if (retire[p]) begin
          stage_q[p] <= PlaceFree;
          kill_q[p]  <= KillNone;
        end else begin
          if (kill_now[p] != kill_q[p]) begin
            kill_q[p] <= kill_now[p];
          end
          if (counting[p] && (watchdog_q[p] != '1)) begin
            watchdog_q[p] <= watchdog_q[p] + 1'b1;
          end
          case (stage_q[p])
            PlaceFetch:
            if (deciding && !check_fail && (fetch_place == 1'(p))) begin
              stage_q[p] <= PlacePilotWait;
            end
            PlacePilotWait: if (pilot_start && (pilot_pick == 1'(p))) stage_q[p] <= PlacePilotRead;
            PlacePilotRead: if (is_pilot[p] && pilot_done) stage_q[p] <= PlaceReady;
            PlaceReady: if (offer && (candidate == 1'(p))) stage_q[p] <= PlaceOffered;
            PlaceOffered:
            if (handshake) begin
              stage_q[p] <= PlaceRunning;
              rset_q[p]  <= next_set_q;
            end
            PlaceRunning:
            if (done_take && done_match[p]) begin
              stage_q[p] <= PlaceFree;
              kill_q[p]  <= KillNone;
            end
            default: ;
          endcase
        end

        // descriptor beats land straight in the place
        if (is_fetch[p] && beat_write) begin
          case (beat_index)
            2'd0: begin
              desc_q[p].tag     <= desc_beat_data_i[31:0];
              desc_q[p].m       <= desc_beat_data_i[47:32];
              desc_q[p].n       <= desc_beat_data_i[63:48];
              desc_q[p].k       <= desc_beat_data_i[71:64];
              desc_q[p].slot    <= desc_beat_data_i[72];
              desc_q[p].flags   <= desc_beat_data_i[95:73];
              desc_q[p].dict_id <= desc_beat_data_i[127:96];
            end
            2'd1: begin
              desc_q[p].pilot_addr  <= desc_beat_data_i[63:0];
              desc_q[p].result_addr <= desc_beat_data_i[127:64];
            end
            2'd2: desc_q[p].threshold <= desc_beat_data_i[31:0];
            default: ;
          endcase
        end

        if (ls_hit[p]) begin
          ecc_fatal_q[p] <= 1'b1;
        end

        if (stage_q[p] == PlaceFree && alloc && (free_place == 1'(p))) begin
          ecc_fatal_q[p] <= 1'b0;
          stage_q[p]     <= PlaceFetch;
          ring_idx_q[p]  <= sq_head[RingIdxW-1:0];
          kill_q[p]      <= KillNone;
          kill_sent_q[p] <= 1'b0;
          watchdog_q[p]  <= '0;
        end

        if (!kill_wait_q && kill_pick_valid && (kill_pick == 1'(p))) begin
          kill_sent_q[p] <= 1'b1;
        end
      end

      if (alloc) begin
        oldest_q <= valid_next[!free_place] ? !free_place : free_place;
      end else if (!valid_next[oldest_q] && valid_next[!oldest_q]) begin
        oldest_q <= !oldest_q;
      end
    end
  end

  // JOB OFFER AND RESULT SETS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q   <= 1'b0;
      job_q         <= '0;
      offer_place_q <= 1'b0;
      set_busy_q    <= '0;
      next_set_q    <= 1'b0;
    end else begin
      if (offer) begin
        job_valid_q     <= 1'b1;
        offer_place_q   <= candidate;
        job_q.ring_idx  <= ring_idx_q[candidate];
        job_q.m         <= desc_q[candidate].m[MW-1:0];
        job_q.n         <= desc_q[candidate].n[NW-1:0];
        job_q.k         <= desc_q[candidate].k[KW-1:0];
        job_q.slot      <= desc_q[candidate].slot;
        job_q.rset      <= next_set_q;
        job_q.threshold <= desc_q[candidate].threshold;
      end else if (handshake || (job_valid_q && retire[offer_place_q])) begin
        job_valid_q <= 1'b0;
      end

      if (handshake) begin
        next_set_q <= !next_set_q;
      end
      for (int s = 0; s < 2; s++) begin
        if (handshake && (next_set_q == 1'(s))) begin
          set_busy_q[s] <= 1'b1;
        end else if (set_free_i && (set_free_idx_i == 1'(s))) begin
          set_busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // KILLS
  always_comb begin
    kill_pick_valid = 1'b0;
    kill_pick       = oldest_q;
    for (int i = 0; i < Places; i++) begin
      if (!kill_pick_valid && accepted[oldest_q ^ 1'(i)]
          && (kill_q[oldest_q ^ 1'(i)] != KillNone) && !kill_sent_q[oldest_q ^ 1'(i)]
          && !(done_take && done_match[oldest_q ^ 1'(i)])) begin
        kill_pick_valid = 1'b1;
        kill_pick       = oldest_q ^ 1'(i);
      end
    end
  end

  // one kill at a time, a one-cycle pulse answered by one acknowledgement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_valid_q <= 1'b0;
      kill_wait_q  <= 1'b0;
      kill_idx_q   <= '0;
    end else begin
      kill_valid_q <= 1'b0;
      if (!kill_wait_q && kill_pick_valid) begin
        kill_valid_q <= 1'b1;
        kill_wait_q  <= 1'b1;
        kill_idx_q   <= ring_idx_q[kill_pick];
      end else if (kill_ends) begin
        kill_wait_q <= 1'b0;
      end
    end
  end

  // HAND-OFF TO THE COMPLETER
  logic        checked [Places];  // passed its checks, holds its slot

  assign done_from = done_match[1];

  always_comb begin
    for (int p = 0; p < Places; p++) begin
      checked[p] = valid[p] && (stage_q[p] != PlaceFetch);
    end
  end

  omp_job_handoff u_job_handoff (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .done_take_i      (done_take),
      .done_from_i      (done_from),
      .done_i           (done_i),
      .ring_idx_i       (ring_idx_q),
      .desc_i           (desc_q),
      .kill_i           (kill_q),
      .ecc_fatal_i      (ecc_fatal),
      .rset_i           (rset_q),
      .watchdog_i       (watchdog_q),
      .accepted_i       (accepted),
      .checked_i        (checked),
      .retire_i         (retire),
      .retire_tag_i     (retire_tag),
      .retire_status_i  (retire_status),
      .retire_faults_i  (retire_faults),
      .tail_idx_i       (cq_tail_i[ReorderW-1:0]),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec_o),
      .rec_pop_i        (rec_pop_i),
      .dead_valid_o     (dead_valid_o),
      .dead_o           (dead_o),
      .dead_pop_i       (dead_pop_i),
      .slot_use_o       (slot_use_o),
      .ls_ecc_ring_idx_i(ls_ecc_ring_idx_i),
      .ls_ecc_tag_o     (ls_ecc_tag_o)
  );

  // EVENTS
  logic any_abort_hit;

  assign any_abort_hit = abort_hit[0] || abort_hit[1];
  assign axi_errors_o = 2'(desc_done && desc_err) + 2'(pilot_done && pilot_err);
  assign watchdogs_o = 2'(expire[0]) + 2'(expire[1]);
  assign abort_kill_o = any_abort_hit;
  assign abort_ignored_o = abort_valid_i && !any_abort_hit;
  assign rejects_o = done_take ? done_i.rejects : '0;

  // OUTPUTS
  assign sq_head_o = sq_head;
  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign pilot_ready_o = buffer_busy && buffer_handed;
  assign done_ready_o = !rec_valid;
  assign kill_valid_o = kill_valid_q;
  assign kill_busy_o = kill_wait_q;
  assign kill_ring_idx_o = kill_idx_q;
  assign rec_valid_o = rec_valid;

  // ASSERTION TERMS
  // The sequencer frees the pilot buffer before the job's done unless the job was killed, so
  // a done never finds the buffer still held by its own job with no other reason to let it
  // go. The release on a done is kept for a sequencer that breaks this rule.
  logic done_holds_buffer;
  logic held_twice;  // a job in a place and in the done record at once

  assign done_holds_buffer = buffer_busy && done_take && done_match[buffer_place]
      && !retire[buffer_place]
      && !(kill_ends && accepted[buffer_place] && (ring_idx_q[buffer_place] == kill_idx_q))
      && !(pilot_free_i && buffer_handed);

  always_comb begin
    held_twice = 1'b0;
    for (int p = 0; p < Places; p++) begin
      if (valid[p] && rec_valid && (rec_o.ring_idx == ring_idx_q[p])) begin
        held_twice = 1'b1;
      end
    end
  end

  // ASSERTIONS
  // Formal tools read this file with SYNTHESIS defined, so their checks stand apart.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (!done_holds_buffer);
      assert (!held_twice);
    end
  end
`endif

`ifndef SYNTHESIS
  a_job_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_twice);

  a_done_after_pilots_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_holds_buffer);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i && !retire[offer_place_q] |=> job_valid_o
      && $stable(
      job_o
  ));

  a_kill_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_valid_o |=> !kill_valid_o);

  a_kill_names_running_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_valid_o |-> (accepted[0] && (ring_idx_q[0] == kill_ring_idx_o))
      || (accepted[1] && (ring_idx_q[1] == kill_ring_idx_o)));

  a_done_names_running_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> done_match[0] || done_match[1]);

  a_done_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i && accepted[oldest_q] |-> done_match[oldest_q]);

  a_done_rset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_take |-> done_i.rset == rset_q[done_from]);

  a_pilot_free_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_free_i |-> buffer_busy && buffer_handed);

  a_places_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid[0] && valid[1] |-> (ring_idx_q[!oldest_q] - ring_idx_q[oldest_q] != '0)
      && (ring_idx_q[!oldest_q] - ring_idx_q[oldest_q] < ring_idx_t'(ReorderDepth)));

  a_reorder_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_head - cq_tail_i <= ring_ptr_t'(ReorderDepth));

  a_admitted_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_head - cq_head_i <= ring_ptr_t'(RingSpan));

  // the LS unit reads R during the named job's back substitution, before its done
  a_ls_ecc_names_running_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ls_ecc_fatal_i |-> (accepted[0] && (ring_idx_q[0] == ls_ecc_ring_idx_i))
      || (accepted[1] && (ring_idx_q[1] == ls_ecc_ring_idx_i)));

  a_ls_wait_names_running_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ls_wait_i |-> (accepted[0] && (ring_idx_q[0] == ls_wait_ring_idx_i))
      || (accepted[1] && (ring_idx_q[1] == ls_wait_ring_idx_i)));

  a_set_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_free_i |-> set_busy_q[set_free_idx_i]);

`endif

endmodule
