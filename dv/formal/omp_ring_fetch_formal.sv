// Ring fetch and hand-off in a free DMA, sequencer, host and completer environment.
module omp_ring_fetch_formal
  import omp_pkg::*;
  import omp_jm_pkg::*;
(
    input logic clk_i,

    // host
    input logic      enable_i,
    input ring_ptr_t sq_tail_i,
    input ring_ptr_t cq_head_i,
    input logic      pointer_write_i,  // access cycle of an SQ_TAIL or CQ_HEAD write
    input logic      abort_valid_i,
    input ring_idx_t abort_idx_i,

    // DMA
    input logic           desc_req_ready_i,
    input logic           desc_beat_valid_i,
    input logic [  2:0]   desc_flaw_i,  // descriptor with a bad field, shape or dictionary ID
    input logic           desc_slot_i,
    input logic [  1:0]   desc_k_i,
    input logic           desc_done_valid_i,
    input logic [1:0]     desc_done_resp_i,
    input logic           pilot_req_ready_i,
    input logic           pilot_done_valid_i,
    input logic [1:0]     pilot_done_resp_i,
    input logic           comp_end_i,  // the completer finishes the job it holds

    // sequencer
    input logic           job_ready_i,
    input logic           pilot_free_i,
    input logic           done_valid_i,
    input logic           done_fault_i,    // the done reports ECC_UNCORRECTABLE
    input logic [KW-1:0]  done_support_i,
    input logic           kill_ack_i,

    // dictionary loads
    input logic                 load_accept_i,
    input logic                 load_slot_i,
    input omp_slot_info_t       load_shape_i,  // shape and ID of an accepted load
    input logic                 load_end_i,
    input omp_slot_state_e      load_result_i
);

  localparam omp_cfg_t Cfg = DefaultCfg;
  localparam logic [31:0] WatchdogLimit = 32'd6;
  localparam int unsigned MaxSupport = 1;

  // RESET
  logic rst_ni;
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  assign rst_ni = past_valid_q;

  // DESIGN
  ring_ptr_t    sq_head;
  ring_ptr_t    sq_commit;
  ring_ptr_t    cq_tail;
  logic         fetching;
  logic         desc_req_valid;
  omp_dma_req_t desc_req;
  logic         pilot_req_valid;
  omp_dma_req_t pilot_req;
  logic         job_valid;
  omp_job_t     job;
  logic         pilot_ready;
  logic         done_ready;
  omp_done_t    done;
  logic         kill_valid;
  ring_idx_t    kill_ring_idx;
  logic         kill_busy;
  logic [31:0]  ls_ecc_tag;
  logic [1:0]   fetch_slot_use;
  logic [1:0]   comp_slot_use;
  logic         rec_valid;
  logic         rec_pop;
  omp_jm_rec_t  rec;
  logic         dead_valid;
  omp_jm_dead_t dead;
  logic         dead_pop;
  logic         set_free;
  logic         set_free_idx;
  logic [1:0]   axi_errors;
  logic [1:0]   watchdogs;
  logic         abort_kill;
  logic         abort_ignored;
  logic [CountW-1:0] rejects;
  logic         desc_beat_valid;  // client-side views of the free DMA inputs
  logic [127:0] desc_beat_data;
  logic         desc_done_valid;
  logic         pilot_done_valid;
  omp_slot_info_t [1:0] slot_info;

  omp_ring_fetch #(
      .Cfg(Cfg)
  ) u_ring_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .sq_base_i         ('0),
      .sq_tail_i         (sq_tail_i),
      .cq_head_i         (cq_head_i),
      .watchdog_limit_i  (WatchdogLimit),
      .abort_valid_i     (abort_valid_i),
      .abort_idx_i       (abort_idx_i),
      .pointer_write_i   (pointer_write_i),
      .sq_head_o         (sq_head),
      .sq_commit_o       (sq_commit),
      .fetching_o        (fetching),
      .desc_req_valid_o  (desc_req_valid),
      .desc_req_ready_i  (desc_req_ready_i),
      .desc_req_o        (desc_req),
      .desc_beat_valid_i (desc_beat_valid),
      .desc_beat_data_i  (desc_beat_data),
      .desc_done_valid_i (desc_done_valid),
      .desc_done_resp_i  (desc_done_resp_i),
      .pilot_req_valid_o (pilot_req_valid),
      .pilot_req_ready_i (pilot_req_ready_i),
      .pilot_req_o       (pilot_req),
      .pilot_done_valid_i(pilot_done_valid),
      .pilot_done_resp_i (pilot_done_resp_i),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready_i),
      .job_o             (job),
      .pilot_ready_o     (pilot_ready),
      .pilot_free_i      (pilot_free_i),
      .done_valid_i      (done_valid_i),
      .done_ready_o      (done_ready),
      .done_i            (done),
      .kill_valid_o      (kill_valid),
      .kill_ring_idx_o   (kill_ring_idx),
      .kill_ack_i        (kill_ack_i),
      .kill_busy_o       (kill_busy),
      .ls_wait_i         (1'b0),
      .ls_wait_ring_idx_i('0),
      .ls_ecc_fatal_i    (1'b0),
      .ls_ecc_ring_idx_i ('0),
      .ls_ecc_tag_o      (ls_ecc_tag),
      .slot_info_i       (slot_info),
      .load_accept_i     (load_accept_i),
      .load_slot_i       (load_slot_i),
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
      .axi_errors_o      (axi_errors),
      .watchdogs_o       (watchdogs),
      .abort_kill_o      (abort_kill),
      .abort_ignored_o   (abort_ignored),
      .rejects_o         (rejects)
  );

  // COMPLETER
  // Takes the job at CQ_TAIL as the completer does, holds it for a free time with its slot,
  // frees a result set when a job with a result ends or a killed job is taken, and moves
  // CQ_TAIL when the job ends.
  logic        comp_busy_q;
  omp_jm_rec_t comp_rec_q;
  logic        comp_dead_q;
  logic [1:0]  comp_slot_q;
  ring_ptr_t   cq_tail_q;
  logic        take_dead;
  logic        take_rec;
  logic        comp_end;

  assign cq_tail   = cq_tail_q;
  assign take_dead = !comp_busy_q && dead_valid;
  assign take_rec  = !comp_busy_q && !dead_valid && rec_valid
      && (rec.ring_idx == cq_tail_q[RingIdxW-1:0])
      && !(rec.killed && kill_busy && (kill_ring_idx == cq_tail_q[RingIdxW-1:0]));
  assign comp_end  = comp_busy_q && comp_end_i;
  assign rec_pop   = take_rec;
  assign dead_pop  = take_dead;
  assign set_free     = (take_rec && rec.killed) || (comp_end && !comp_dead_q && !comp_rec_q.killed);
  assign set_free_idx = take_rec ? rec.rset : comp_rec_q.rset;
  assign comp_slot_use = comp_busy_q ? comp_slot_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_busy_q <= 1'b0;
      comp_rec_q  <= '0;
      comp_dead_q <= 1'b0;
      comp_slot_q <= '0;
      cq_tail_q   <= '0;
    end else begin
      if (take_dead || take_rec) begin
        comp_busy_q <= 1'b1;
        comp_rec_q  <= rec;
        comp_dead_q <= take_dead;
        comp_slot_q <= take_dead ? dead.slot_use : rec.slot_use;
      end else if (comp_end) begin
        comp_busy_q <= 1'b0;
        cq_tail_q   <= cq_tail_q + 1'b1;
      end
    end
  end


  // DICTIONARY SLOTS
  // A slot turns LOADING at an accepted start and leaves it at the load's end. Its first
  // bank write may come once no job holds the slot, as in the loader's wait state, and from
  // then on the old contents are gone.
  logic           [1:0] slot_in_use;
  logic           [1:0] slot_written_q;

  assign slot_in_use = fetch_slot_use | comp_slot_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_info      <= '0;
      slot_written_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (load_accept_i && (load_slot_i == 1'(s))) begin
          slot_info[s]       <= load_shape_i;
          slot_info[s].state <= SlotLoading;
          slot_written_q[s]  <= 1'b0;
        end else if (slot_info[s].state == SlotLoading) begin
          if (load_end_i) begin
            slot_info[s].state <= load_result_i;
            slot_written_q[s]  <= 1'b0;
          end else if (!slot_in_use[s]) begin
            slot_written_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // DESCRIPTOR CLIENT
  // Four beats, then the done. Each descriptor's tag is its ring index, and every result
  // buffer lies above the completion ring, so entry writes are told apart by address.
  typedef enum logic [1:0] {
    DescIdle,
    DescBeats,
    DescDone
  } desc_state_e;

  desc_state_e  desc_state_q;
  logic [2:0]   desc_beats_q;
  ring_idx_t    desc_idx_q;

  assign desc_beat_valid = (desc_state_q == DescBeats) && desc_beat_valid_i;
  assign desc_done_valid = (desc_state_q == DescDone) && desc_done_valid_i;

  // The descriptor has M 8, N 8, dictionary ID 1, threshold zero and pilots at zero, unless
  // desc_flaw_i picks a bad field (1), M (2), N (3), dictionary ID (4) or threshold (5).
  always_comb begin
    desc_beat_data = '0;
    unique case (desc_beats_q)
      3'd0: begin
        desc_beat_data[31:0]   = 32'(desc_idx_q);
        desc_beat_data[47:32]  = (desc_flaw_i == 3'd2) ? 16'd0 : 16'd8;
        desc_beat_data[63:48]  = (desc_flaw_i == 3'd3) ? 16'd9 : 16'd8;
        desc_beat_data[71:64]  = 8'(desc_k_i);
        desc_beat_data[72]     = desc_slot_i;
        desc_beat_data[73]     = desc_flaw_i == 3'd1;
        desc_beat_data[127:96] = (desc_flaw_i == 3'd4) ? 32'd2 : 32'd1;
      end
      3'd1: desc_beat_data[127:64] = 64'h0000_8000_0000_0000;
      3'd2: desc_beat_data[31:0] = (desc_flaw_i == 3'd5) ? 32'h7F80_0000 : 32'd0;
      default: ;
    endcase
  end

  // descriptor reads that failed, by the low ring-index bits
  logic [ReorderDepth-1:0] desc_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_failed_q <= '0;
    end else if (desc_done_valid) begin
      desc_failed_q[desc_idx_q[ReorderW-1:0]] <= desc_done_resp_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_state_q <= DescIdle;
      desc_beats_q <= '0;
      desc_idx_q   <= '0;
    end else begin
      unique case (desc_state_q)
        DescIdle:
        if (desc_req_valid && desc_req_ready_i) begin
          desc_state_q <= DescBeats;
          desc_beats_q <= '0;
          desc_idx_q   <= desc_req.addr[RingIdxW+5:6];
        end
        DescBeats:
        if (desc_beat_valid) begin
          desc_beats_q <= desc_beats_q + 1'b1;
          if (desc_beats_q == 3'd3) desc_state_q <= DescDone;
        end
        DescDone: if (desc_done_valid) desc_state_q <= DescIdle;
        default: desc_state_q <= DescIdle;
      endcase
    end
  end

  // PILOT CLIENT
  logic pilot_busy_q;

  assign pilot_done_valid = pilot_busy_q && pilot_done_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_busy_q <= 1'b0;
    end else if (pilot_req_valid && pilot_req_ready_i) begin
      pilot_busy_q <= 1'b1;
    end else if (pilot_done_valid) begin
      pilot_busy_q <= 1'b0;
    end
  end

  // SEQUENCER
  // Accepted jobs in order, each with its result set, whether its pilots were freed and
  // whether it was killed. A done comes only for the oldest one, after its pilots were
  // taken or after a kill, and a kill is acknowledged at most once.
  typedef struct packed {
    ring_idx_t ring_idx;
    logic      rset;
    logic      slot;
    logic      freed;
    logic      killed;
  } seq_job_t;

  seq_job_t [1:0] seq_q;
  logic [1:0]     seq_count_q;
  logic           kill_open_q;  // a kill was sent and neither acknowledged nor done
  ring_idx_t      kill_open_idx_q;
  logic           handshake;
  logic           done_take;
  logic           free_pick;  // entry whose pilots a pilot_free takes
  logic           done_hold_q;

  assign handshake = job_valid && job_ready_i;
  assign done_take = done_valid_i && done_ready;
  assign free_pick = (seq_count_q != '0 && !seq_q[0].freed) ? 1'b0 : 1'b1;

  always_comb begin
    done          = '0;
    done.ring_idx = seq_q[0].ring_idx;
    done.rset     = seq_q[0].rset;
    done.support  = done_support_i;
    if (done_fault_i) begin
      done.status  = StatusEccUncorrectable;
      done.err_src = ErrSrcDictEcc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= '0;
      seq_count_q     <= '0;
      kill_open_q     <= 1'b0;
      kill_open_idx_q <= '0;
      done_hold_q     <= 1'b0;
    end else begin
      done_hold_q <= done_valid_i && !done_ready;
      if (pilot_free_i) begin
        seq_q[free_pick].freed <= 1'b1;
      end
      if (kill_valid) begin
        kill_open_q     <= 1'b1;
        kill_open_idx_q <= kill_ring_idx;
        for (int e = 0; e < 2; e++) begin
          if (2'(e) < seq_count_q && seq_q[e].ring_idx == kill_ring_idx) seq_q[e].killed <= 1'b1;
        end
      end else if (kill_ack_i || (done_take && seq_q[0].ring_idx == kill_open_idx_q)) begin
        kill_open_q <= 1'b0;
      end
      if (done_take) begin
        seq_q[0] <= seq_q[1];
        if (pilot_free_i && free_pick) seq_q[0].freed <= 1'b1;
        if (kill_valid && seq_q[1].ring_idx == kill_ring_idx) seq_q[0].killed <= 1'b1;
        seq_q[1] <= '0;
      end
      if (handshake) begin
        seq_q[seq_count_q - 2'(done_take)] <= '{
            ring_idx: job.ring_idx, rset: job.rset, slot: job.slot, freed: 1'b0, killed: 1'b0};
      end
      seq_count_q <= seq_count_q + 2'(handshake) - 2'(done_take);
    end
  end

  // ENVIRONMENT
  ring_ptr_t sq_tail_q;
  ring_ptr_t cq_head_q;
  ring_ptr_t sq_head_q;
  ring_ptr_t sq_commit_q;
  logic      pointer_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tail_q       <= '0;
      cq_head_q       <= '0;
      sq_head_q       <= '0;
      sq_commit_q     <= '0;
      pointer_write_q <= 1'b0;
    end else begin
      sq_tail_q       <= sq_tail_i;
      cq_head_q       <= cq_head_i;
      sq_head_q       <= sq_head;
      sq_commit_q     <= sq_commit;
      pointer_write_q <= pointer_write_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The host writes SQ_TAIL as the registers allow it, in either direction, and moves
      // CQ_HEAD forward. A new pointer lands in the cycle after its write's access cycle. The
      // registers check it in the setup cycle, and sq_commit is the same in the access cycle
      // because no read starts there.
      assume (!(pointer_write_i && pointer_write_q));
      assume (sq_tail_i == sq_tail_q || (pointer_write_q
          && ring_ptr_t'(sq_tail_i - sq_head_q) <= ring_ptr_t'(RingSpan)
          && ring_ptr_t'(sq_tail_i - sq_commit_q) <= ring_ptr_t'(RingSpan)));
      assume (cq_head_i == cq_head_q || pointer_write_q);
      assume (ring_ptr_t'(cq_tail - cq_head_i) <= ring_ptr_t'(RingSpan));
      assume (ring_ptr_t'(cq_head_i - cq_head_q) <= ring_ptr_t'(cq_tail - cq_head_q));
      // the sequencer
      assume (!handshake || seq_count_q != 2'd2);
      assume (!done_valid_i || (seq_count_q != '0 && (seq_q[0].freed || seq_q[0].killed)));
      assume (!done_hold_q || done_valid_i);
      assume (32'(done_support_i) <= MaxSupport);
      assume (!pilot_free_i || pilot_ready);
      assume (!pilot_free_i || (seq_count_q != '0 && !(seq_q[0].freed && seq_q[1].freed)));
      assume (!kill_ack_i || (kill_open_q && !kill_valid));
      // one load at a time, and a load ends only while it runs
      assume (!load_accept_i || (slot_info[0].state != SlotLoading
          && slot_info[1].state != SlotLoading));
      assume (!load_end_i || slot_info[0].state == SlotLoading
          || slot_info[1].state == SlotLoading);
      assume (load_result_i != SlotLoading);
      assume (!load_accept_i || load_shape_i.state == SlotEmpty);
      assume (!load_accept_i || (load_shape_i.m == MW'(8) && load_shape_i.dict_id[31:1] == '0
          && (load_shape_i.n == NW'(8) || load_shape_i.n == NW'(9))));
    end else begin
      assume (!done_valid_i && !pilot_free_i && !kill_ack_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && done_hold_q) begin
      assume (done_fault_i == $past(done_fault_i) && done_support_i == $past(done_support_i));
    end
  end

  // ORDERING
  // Jobs leave for the completer in ring order, each with its own tag, and only after they
  // were consumed. The job at CQ_TAIL is always held somewhere once it was consumed.
  logic tail_held;

  // A job is ready at the tail once it retired, or once its done was taken and no kill of
  // it is still open.
  logic tail_ready;

  assign tail_ready = dead_valid || (rec_valid && (rec.ring_idx == cq_tail_q[RingIdxW-1:0])
      && !(rec.killed && kill_busy && (kill_ring_idx == cq_tail_q[RingIdxW-1:0])));

  always_comb begin
    tail_held = comp_busy_q || dead_valid || (rec_valid && (rec.ring_idx == cq_tail_q[RingIdxW-1:0]));
    for (int p = 0; p < Places; p++) begin
      if (u_ring_fetch.valid[p] && (u_ring_fetch.ring_idx_q[p] == cq_tail_q[RingIdxW-1:0])) begin
        tail_held = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (ring_ptr_t'(sq_head - cq_tail_q) <= ring_ptr_t'(ReorderDepth));
      // no descriptor past SQ_TAIL is read
      assert (ring_ptr_t'(sq_tail_i - sq_head) <= ring_ptr_t'(RingSpan));
      assert (ring_ptr_t'(sq_tail_i - sq_commit) <= ring_ptr_t'(RingSpan));
      assert (!(take_dead || take_rec) || sq_head != cq_tail_q);
      assert (!take_dead || dead.tag == 32'(cq_tail_q[RingIdxW-1:0])
          || desc_failed_q[cq_tail_q[ReorderW-1:0]]);
      assert (!take_rec || rec.tag == 32'(cq_tail_q[RingIdxW-1:0]));
      assert (sq_head == cq_tail_q || tail_held);
      // a record waits only for the job at the tail
      assert (!rec_valid || dead_valid || comp_busy_q || rec.ring_idx == cq_tail_q[RingIdxW-1:0]);
      // every job the sequencer holds is consumed and not yet completed
      assert (seq_count_q == '0 || ring_ptr_t'(sq_head - cq_tail_q) != '0);

      // SLOT OWNERSHIP
      // a job offered to or running on the array reads a slot whose contents are intact
      assert (!job_valid || !slot_written_q[job.slot]);
      for (int e = 0; e < 2; e++) begin
        assert (2'(e) >= seq_count_q || !slot_written_q[seq_q[e].slot]);
      end

      // PROGRESS
      // a job that is ready at the tail is taken at once when the completer is free
      assert (comp_busy_q || !tail_ready || take_dead || take_rec);
    end
  end

  // A killed or failed job is in the retire table in the cycle after its last read
  // response, because a place retires in the cycle its reads go quiet.
  logic         [Places-1:0] retired_q;
  reorder_idx_t [Places-1:0] retired_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q     <= '0;
      retired_idx_q <= '0;
    end else begin
      for (int p = 0; p < Places; p++) begin
        retired_q[p]     <= u_ring_fetch.retire[p];
        retired_idx_q[p] <= u_ring_fetch.ring_idx_q[p][ReorderW-1:0];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < Places; p++) begin
        assert (!(u_ring_fetch.kill_now[p] != KillNone && u_ring_fetch.reads_quiet[p])
            || u_ring_fetch.retire[p]);
        assert (!retired_q[p] || u_ring_fetch.u_job_handoff.dead_valid_q[retired_idx_q[p]]
            || (dead_pop && cq_tail_q[ReorderW-1:0] == retired_idx_q[p]));
      end
    end
  end

  // REACH
  // The depth of the proof is chosen from the steps these need.
  always_comb begin
    if (rst_ni) begin
      cover (take_rec && !rec.killed && rec.status == StatusOk);
      cover (take_dead && cq_tail_q == ring_ptr_t'(1));
      cover (take_rec && rec.killed);
      cover (job_valid && slot_info[job.slot].state == SlotLoading);
      cover (seq_count_q == 2'd2);
    end
  end

endmodule
