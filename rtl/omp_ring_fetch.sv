// Submission ring fetch, descriptor checks, pilot reads, job offer, kills and retirement.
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
    output ring_ptr_t        sq_head_o,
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

    // LS unit double-bit errors
    input  logic             ls_ecc_fatal_i,
    input  ring_idx_t        ls_ecc_ring_idx_i,
    output logic      [31:0] ls_ecc_tag_o,

    // dictionary slots
    input  omp_slot_info_t [1:0] slot_info_i,
    input  logic                 load_start_i,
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

  localparam int unsigned Places = 2;
  localparam int unsigned PilotsPerBeat = 4;

  typedef enum logic [2:0] {
    PlaceFree      = 3'd0,
    PlaceFetch     = 3'd1,  // descriptor read and checks
    PlacePilotWait = 3'd2,  // checked, waits for the pilot buffer
    PlacePilotRead = 3'd3,
    PlaceReady     = 3'd4,  // pilots in the buffer, not yet offered
    PlaceOffered   = 3'd5,
    PlaceRunning   = 3'd6   // accepted by the sequencer, done not yet taken
  } place_stage_e;

  typedef enum logic [2:0] {
    FetchIdle   = 3'd0,
    FetchReq    = 3'd1,
    FetchData   = 3'd2,
    FetchCheck  = 3'd3,
    FetchDecide = 3'd4
  } fetch_state_e;

  typedef enum logic [1:0] {
    PilotIdle = 2'd0,
    PilotReq  = 2'd1,
    PilotWait = 2'd2
  } pilot_state_e;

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
  ring_ptr_t           sq_head_q;
  fetch_state_e        fetch_state_q;
  logic                fetch_place_q;
  logic         [ 1:0] beat_q;
  logic                desc_req_valid_q;
  omp_dma_req_t        desc_req_q;
  logic                invalid_q;
  pilot_state_e        pilot_state_q;
  logic                pilot_place_q;
  logic                pilot_req_valid_q;
  omp_dma_req_t        pilot_req_q;
  logic                buffer_busy_q;  // pilot buffer owned by a job
  logic                buffer_full_q;  // and its pilots have all arrived
  logic                buffer_place_q;
  logic                job_valid_q;
  omp_job_t            job_q;
  logic                offer_place_q;
  logic         [ 1:0] set_busy_q;
  logic                next_set_q;
  logic                kill_valid_q;
  logic                kill_wait_q;
  ring_idx_t           kill_idx_q;
  logic                rec_valid_q;
  omp_jm_rec_t         rec_q;
  logic                dead_valid_q                                      [ReorderDepth];
  omp_jm_dead_t        dead_q                                            [ReorderDepth];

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

  // FETCH ADMISSION
  // A descriptor is consumed only with a completion entry reserved for it and a place in the
  // reorder table, so every consumed entry can complete without stalling half way.
  ring_ptr_t reserved;
  ring_ptr_t in_flight;
  logic      start_fetch;

  assign reserved = sq_head_q - cq_head_i;
  assign in_flight = sq_head_q - cq_tail_i;
  assign start_fetch = enable_i && (fetch_state_q == FetchIdle) && (sq_head_q != sq_tail_i)
      && free_valid && (reserved < ring_ptr_t'(RingSpan))
      && (in_flight < ring_ptr_t'(ReorderDepth));

  // DESCRIPTOR CHECKS
  // The tag travels with the descriptor and is never checked.
  /* verilator lint_off UNUSEDSIGNAL */
  omp_desc_t                  check_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       field_invalid;
  logic           [MW+NW-1:0] entries;
  logic                       slot_not_ready;
  logic                       slot_mismatch;
  omp_slot_info_t             slot_info;
  logic                       desc_err;
  logic                       check_fail;
  omp_status_e                check_status;

  assign check_desc = desc_q[fetch_place_q];
  assign entries = check_desc.m[MW-1:0] * check_desc.n[NW-1:0];

  always_comb begin
    field_invalid = 1'b0;
    if ((check_desc.m == '0) || (check_desc.m > 16'(Cfg.m_max))) field_invalid = 1'b1;
    if ((check_desc.n == '0) || (check_desc.n > 16'(Cfg.n_max))) field_invalid = 1'b1;
    if (entries > (MW + NW)'(SlotEntries)) field_invalid = 1'b1;
    if ((check_desc.k == '0) || (16'(check_desc.k) > 16'(Cfg.k_max))) field_invalid = 1'b1;
    if ((16'(check_desc.k) > check_desc.m) || (16'(check_desc.k) > check_desc.n)) begin
      field_invalid = 1'b1;
    end
    if (check_desc.flags != '0) field_invalid = 1'b1;
    if ((check_desc.pilot_addr[3:0] != '0) || (check_desc.pilot_addr[63:AddrW] != '0)) begin
      field_invalid = 1'b1;
    end
    if ((check_desc.result_addr[3:0] != '0) || (check_desc.result_addr[63:AddrW] != '0)) begin
      field_invalid = 1'b1;
    end
    // NaN, infinity, or below zero (minus zero is allowed)
    if ((check_desc.threshold[30:23] == 8'hFF)
        || (check_desc.threshold[31] && (check_desc.threshold[30:0] != '0))) begin
      field_invalid = 1'b1;
    end
  end

  // A load start in the check cycle is ordered first, so its slot counts as LOADING.
  assign slot_info = slot_info_i[check_desc.slot];
  assign slot_not_ready = (slot_info.state != SlotValid)
      || (load_start_i && (load_slot_i == check_desc.slot));
  assign slot_mismatch = (slot_info.m != check_desc.m[MW-1:0])
      || (slot_info.n != check_desc.n[NW-1:0]) || (slot_info.dict_id != check_desc.dict_id);
  assign desc_err = desc_done_resp_i != RespOkay && desc_done_resp_i != RespExokay;

  always_comb begin
    check_fail   = 1'b1;
    check_status = StatusOk;
    if (invalid_q) begin
      check_status = StatusDescInvalid;
    end else if (slot_not_ready) begin
      check_status = StatusDictNotReady;
    end else if (slot_mismatch) begin
      check_status = StatusDictMismatch;
    end else begin
      check_fail = 1'b0;
    end
  end

  // PILOT READ COMPLETION
  logic pilot_done;
  logic pilot_err;

  assign pilot_done = (pilot_state_q == PilotWait) && pilot_done_valid_i;
  assign pilot_err  = pilot_done_resp_i != RespOkay && pilot_done_resp_i != RespExokay;

  // PER-PLACE EVENTS
  logic               handshake;
  logic               done_take;
  logic               desc_done;
  logic               done_match     [Places];  // this place's done is offered
  logic               is_fetch       [Places];
  logic               is_pilot       [Places];
  logic               err_retire     [Places];
  omp_status_e        err_status     [Places];
  omp_err_src_e       err_source     [Places];
  logic               reads_quiet    [Places];
  logic               abort_hit      [Places];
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
  assign done_take = done_valid_i && !rec_valid_q;
  assign desc_done = (fetch_state_q == FetchData) && desc_done_valid_i;

  always_comb begin
    for (int p = 0; p < Places; p++) begin
      is_fetch[p]   = (stage_q[p] == PlaceFetch) && (fetch_place_q == 1'(p));
      is_pilot[p]   = (stage_q[p] == PlacePilotRead) && (pilot_place_q == 1'(p));
      done_match[p] = accepted[p] && done_valid_i && (done_i.ring_idx == ring_idx_q[p]);

      // retirement on an error of the job's own
      err_retire[p] = 1'b0;
      err_status[p] = StatusOk;
      err_source[p] = ErrSrcNone;
      if (is_fetch[p] && desc_done && desc_err) begin
        err_retire[p] = 1'b1;
        err_status[p] = StatusDescReadErr;
        err_source[p] = ErrSrcDescRead;
      end else if (is_fetch[p] && (fetch_state_q == FetchDecide) && check_fail) begin
        err_retire[p] = 1'b1;
        err_status[p] = check_status;
        err_source[p] = ErrSrcDescCheck;
      end else if (is_pilot[p] && pilot_done && pilot_err) begin
        err_retire[p] = 1'b1;
        err_status[p] = StatusPilotReadErr;
        err_source[p] = ErrSrcPilotRead;
      end

      // a killed place leaves once none of its reads is outstanding
      unique case (stage_q[p])
        PlaceFetch:
        reads_quiet[p] = desc_done || (fetch_state_q == FetchCheck)
            || (fetch_state_q == FetchDecide);
        PlacePilotWait, PlaceReady: reads_quiet[p] = 1'b1;
        PlacePilotRead: reads_quiet[p] = is_pilot[p] && pilot_done;
        PlaceOffered: reads_quiet[p] = !handshake;
        default: reads_quiet[p] = 1'b0;
      endcase

      abort_hit[p] = abort_valid_i && valid[p] && (ring_idx_q[p] == abort_idx_i)
          && (kill_q[p] == KillNone) && !err_retire[p] && !done_match[p];

      // The watchdog runs from acceptance and pauses while the job's done waits behind an
      // earlier job's completion.
      counting[p] = (kill_q[p] == KillNone) && accepted[p] && !done_match[p];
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

  // PILOT BUFFER RELEASE
  logic buffer_owner_gone;
  logic buffer_handed;  // pilots complete and their job offered or accepted
  logic kill_ends;

  assign buffer_handed = buffer_full_q && ((stage_q[buffer_place_q] == PlaceOffered)
      || accepted[buffer_place_q]);

  // A kill ends with its acknowledgement or with the killed job's done, whichever comes
  // first, because the done always follows the end of the job's datapath work.
  assign kill_ends = kill_wait_q && (kill_ack_i || (done_take && (done_i.ring_idx == kill_idx_q)));

  always_comb begin
    buffer_owner_gone = retire[buffer_place_q];
    if (done_take && done_match[buffer_place_q]) begin
      buffer_owner_gone = 1'b1;
    end
    if (kill_ends && accepted[buffer_place_q] && (ring_idx_q[buffer_place_q] == kill_idx_q)) begin
      buffer_owner_gone = 1'b1;
    end
    buffer_release = buffer_busy_q && (buffer_owner_gone || (pilot_free_i && buffer_handed));
  end

  // PLACE UPDATE
  logic alloc;
  logic offer;
  logic pilot_start;
  logic pilot_pick;
  logic pilot_pick_valid;
  logic kill_pick_valid;
  logic kill_pick;
  logic valid_next[Places];

  assign alloc = start_fetch;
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

  assign pilot_start = (pilot_state_q == PilotIdle) && !buffer_busy_q && pilot_pick_valid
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
          unique case (stage_q[p])
            PlaceFetch:
            if ((fetch_state_q == FetchDecide) && !check_fail && (fetch_place_q == 1'(p))) begin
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
        if (is_fetch[p] && (fetch_state_q == FetchData) && desc_beat_valid_i) begin
          unique case (beat_q)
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
          ring_idx_q[p]  <= sq_head_q[RingIdxW-1:0];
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

  // FETCHER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q        <= '0;
      fetch_state_q    <= FetchIdle;
      fetch_place_q    <= 1'b0;
      beat_q           <= '0;
      desc_req_valid_q <= 1'b0;
      desc_req_q       <= '0;
      invalid_q        <= 1'b0;
    end else begin
      unique case (fetch_state_q)
        FetchIdle:
        if (start_fetch) begin
          fetch_state_q    <= FetchReq;
          fetch_place_q    <= free_place;
          beat_q           <= '0;
          desc_req_valid_q <= 1'b1;
          desc_req_q.addr  <= sq_base_i + addr_t'({sq_head_q[RingIdxW-1:0], 6'd0});
          desc_req_q.beats <= BeatCountW'(DescBeats);
        end
        FetchReq:
        if (desc_req_ready_i) begin
          desc_req_valid_q <= 1'b0;
          fetch_state_q    <= FetchData;
        end
        FetchData: begin
          if (desc_beat_valid_i) begin
            beat_q <= beat_q + 1'b1;
          end
          if (desc_done_valid_i) begin
            sq_head_q     <= sq_head_q + 1'b1;
            fetch_state_q <= retire[fetch_place_q] ? FetchIdle : FetchCheck;
          end
        end
        FetchCheck: begin
          invalid_q     <= field_invalid;
          fetch_state_q <= retire[fetch_place_q] ? FetchIdle : FetchDecide;
        end
        FetchDecide: fetch_state_q <= FetchIdle;
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // PILOT READER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_state_q     <= PilotIdle;
      pilot_place_q     <= 1'b0;
      pilot_req_valid_q <= 1'b0;
      pilot_req_q       <= '0;
      buffer_busy_q     <= 1'b0;
      buffer_full_q     <= 1'b0;
      buffer_place_q    <= 1'b0;
    end else begin
      unique case (pilot_state_q)
        PilotIdle:
        if (pilot_start) begin
          pilot_state_q     <= PilotReq;
          pilot_place_q     <= pilot_pick;
          pilot_req_valid_q <= 1'b1;
          pilot_req_q.addr  <= desc_q[pilot_pick].pilot_addr[AddrW-1:0];
          pilot_req_q.beats <= BeatCountW'((desc_q[pilot_pick].m + 16'(PilotsPerBeat - 1)) >> 2);
        end
        PilotReq:
        if (pilot_req_ready_i) begin
          pilot_req_valid_q <= 1'b0;
          pilot_state_q     <= PilotWait;
        end
        PilotWait: if (pilot_done_valid_i) pilot_state_q <= PilotIdle;
        default:   pilot_state_q <= PilotIdle;
      endcase

      if (pilot_start) begin
        buffer_busy_q  <= 1'b1;
        buffer_full_q  <= 1'b0;
        buffer_place_q <= pilot_pick;
      end else if (buffer_release) begin
        buffer_busy_q <= 1'b0;
        buffer_full_q <= 1'b0;
      end else if (pilot_done && !pilot_err) begin
        buffer_full_q <= 1'b1;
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

  // DONE CAPTURE
  logic           done_from;
  logic           done_killed;
  logic           seq_fault;
  omp_status_e    done_status;
  omp_jm_faults_t done_faults;

  assign done_from   = done_match[1];
  assign done_killed = kill_q[done_from] != KillNone;
  assign seq_fault   = done_i.status == StatusEccUncorrectable;

  // The sequencer's own fault was found before its done record, and so before any kill it
  // did not see. An R store double-bit error is found during the back substitution, after
  // the sequencer's faults, and decides only if no kill came first. Its log entry went in
  // when it was found.
  always_comb begin
    done_faults = '0;
    if (done_killed ? seq_fault : (done_i.status != StatusOk)) begin
      done_status        = done_i.status;
      done_faults.source = done_i.err_src;
    end else if (ecc_fatal[done_from]) begin
      done_status        = StatusEccUncorrectable;
      done_faults.source = ErrSrcRStoreEcc;
      done_faults.logged = 1'b1;
    end else if (done_killed) begin
      done_status        = kill_status(kill_q[done_from]);
      done_faults.source = kill_source(kill_q[done_from]);
    end else begin
      done_status        = StatusOk;
    end
    if (done_killed && (done_faults.source != kill_source(kill_q[done_from]))) begin
      done_faults.later = kill_source(kill_q[done_from]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else begin
      if (done_take) begin
        rec_valid_q       <= 1'b1;
        rec_q.ring_idx    <= done_i.ring_idx;
        rec_q.tag         <= desc_q[done_from].tag;
        rec_q.result_addr <= desc_q[done_from].result_addr[AddrW-1:0];
        rec_q.killed      <= kill_q[done_from] != KillNone;
        rec_q.rset        <= rset_q[done_from];
        rec_q.watchdog    <= watchdog_q[done_from];
        rec_q.slot_use    <= desc_q[done_from].slot ? 2'b10 : 2'b01;
        rec_q.status      <= done_status;
        rec_q.faults      <= done_faults;
        // a killed job reports no result
        if (kill_q[done_from] != KillNone) begin
          rec_q.stop       <= StopNone;
          rec_q.support    <= '0;
          rec_q.iterations <= '0;
          rec_q.rejects    <= '0;
        end else begin
          rec_q.stop       <= done_i.stop;
          rec_q.support    <= done_i.support;
          rec_q.iterations <= done_i.iterations;
          rec_q.rejects    <= done_i.rejects;
        end
      end else if (rec_pop_i) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // RETIRED JOBS
  reorder_idx_t expected;

  assign expected = cq_tail_i[ReorderW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ReorderDepth; e++) begin
        dead_valid_q[e] <= 1'b0;
        dead_q[e]       <= '0;
      end
    end else begin
      for (int e = 0; e < ReorderDepth; e++) begin
        if (dead_pop_i && (expected == ReorderW'(e))) begin
          dead_valid_q[e] <= 1'b0;
        end
        for (int p = 0; p < Places; p++) begin
          if (retire[p] && (ring_idx_q[p][ReorderW-1:0] == ReorderW'(e))) begin
            dead_valid_q[e]       <= 1'b1;
            dead_q[e].tag         <= retire_tag[p];
            dead_q[e].status      <= retire_status[p];
            dead_q[e].faults      <= retire_faults[p];
            dead_q[e].slot_use[0] <= (stage_q[p] != PlaceFetch) && !desc_q[p].slot;
            dead_q[e].slot_use[1] <= (stage_q[p] != PlaceFetch) && desc_q[p].slot;
          end
        end
      end
    end
  end

  // SLOTS IN USE
  always_comb begin
    slot_use_o = '0;
    for (int p = 0; p < Places; p++) begin
      if (valid[p] && (stage_q[p] != PlaceFetch)) begin
        slot_use_o[desc_q[p].slot] = 1'b1;
      end
    end
    if (rec_valid_q) begin
      slot_use_o = slot_use_o | rec_q.slot_use;
    end
    for (int e = 0; e < ReorderDepth; e++) begin
      if (dead_valid_q[e]) begin
        slot_use_o = slot_use_o | dead_q[e].slot_use;
      end
    end
  end

  // EVENTS
  logic any_abort_hit;

  assign any_abort_hit = abort_hit[0] || abort_hit[1];
  assign axi_errors_o = 2'(desc_done && desc_err) + 2'(pilot_done && pilot_err);
  assign watchdogs_o = 2'(expire[0]) + 2'(expire[1]);
  assign abort_kill_o = any_abort_hit;
  assign abort_ignored_o = abort_valid_i && !any_abort_hit;
  assign rejects_o = done_take ? done_i.rejects : '0;

  // TAG OF THE JOB NAMED BY AN LS FLAG
  always_comb begin
    ls_ecc_tag_o = '0;
    for (int p = 0; p < Places; p++) begin
      if (accepted[p] && (ring_idx_q[p] == ls_ecc_ring_idx_i)) begin
        ls_ecc_tag_o = desc_q[p].tag;
      end
    end
    if (rec_valid_q && (rec_q.ring_idx == ls_ecc_ring_idx_i)) begin
      ls_ecc_tag_o = rec_q.tag;
    end
  end

  // OUTPUTS
  assign sq_head_o = sq_head_q;
  assign fetching_o = fetch_state_q != FetchIdle;
  assign desc_req_valid_o = desc_req_valid_q;
  assign desc_req_o = desc_req_q;
  assign pilot_req_valid_o = pilot_req_valid_q;
  assign pilot_req_o = pilot_req_q;
  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign pilot_ready_o = buffer_busy_q && buffer_handed;
  assign done_ready_o = !rec_valid_q;
  assign kill_valid_o = kill_valid_q;
  assign kill_busy_o = kill_wait_q;
  assign kill_ring_idx_o = kill_idx_q;
  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign dead_valid_o = dead_valid_q[expected];
  assign dead_o = dead_q[expected];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ));

  a_pilot_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_req_valid_o && !pilot_req_ready_i |=> pilot_req_valid_o && $stable(
      pilot_req_o
  ));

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

  a_desc_beats_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i || desc_done_valid_i |-> fetch_state_q == FetchData);

  a_pilot_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_done_valid_i |-> pilot_state_q == PilotWait);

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
      pilot_free_i |-> buffer_busy_q && buffer_handed);

  a_no_retire_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire[0] && retire[1] |-> ring_idx_q[0][ReorderW-1:0] != ring_idx_q[1][ReorderW-1:0]);

  for (genvar p = 0; p < Places; p++) begin : g_place_assert
    a_retire_slot_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire[p] |-> !dead_valid_q[ring_idx_q[p][ReorderW-1:0]]);
  end

  a_places_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid[0] && valid[1] |-> (ring_idx_t'(ring_idx_q[!oldest_q] - ring_idx_q[oldest_q]) != '0)
      && (ring_idx_t'(ring_idx_q[!oldest_q] - ring_idx_q[oldest_q]) < ring_idx_t'(ReorderDepth)));

  a_reorder_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_ptr_t'(sq_head_q - cq_tail_i) <= ring_ptr_t'(ReorderDepth));

  a_admitted_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_ptr_t'(sq_head_q - cq_head_i) <= ring_ptr_t'(RingSpan));

  // the LS unit reads R during the named job's back substitution, before its done
  a_ls_ecc_names_running_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ls_ecc_fatal_i |-> (accepted[0] && (ring_idx_q[0] == ls_ecc_ring_idx_i))
      || (accepted[1] && (ring_idx_q[1] == ls_ecc_ring_idx_i)));

  a_ls_ecc_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_take && ecc_fatal[done_from] |=> rec_q.status != StatusOk);

  a_set_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_free_i |-> set_busy_q[set_free_idx_i]);

`endif

endmodule
