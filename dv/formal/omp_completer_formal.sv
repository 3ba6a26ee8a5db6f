// Completer in a free environment of finished jobs and AXI write responses.
module omp_completer_formal
  import omp_pkg::*;
  import omp_jm_pkg::*;
(
    input logic clk_i,

    // jobs at CQ_TAIL
    input logic         dead_valid_i,
    input omp_jm_dead_t dead_i,
    input logic         rec_valid_i,
    input omp_jm_rec_t  rec_i,
    input logic         kill_valid_i,

    // writes
    input logic       wr_req_ready_i,
    input logic       wr_data_ready_i,
    input logic       wr_done_valid_i,
    input logic [1:0] wr_done_resp_i
);

  localparam logic [31:0] WatchdogLimit = 32'd5;
  localparam int unsigned MaxSupport = 2;

  // RESET
  logic rst_ni;
  logic past_valid_q = 1'b0;
  logic run_q = 1'b0;  // the first cycle out of reset is over

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    run_q        <= past_valid_q;
  end

  assign rst_ni = past_valid_q;

  // DESIGN
  ring_ptr_t      cq_tail;
  logic    [31:0] cq_sequence;
  logic    [ 1:0] slot_use;
  logic           rec_pop;
  logic           dead_pop;
  logic           set_free;
  logic           set_free_idx;
  logic           res_rd_set;
  logic [KW-1:0]  res_rd_index;
  logic           wr_req_valid;
  omp_dma_req_t   wr_req;
  logic           wr_data_valid;
  logic [127:0]   wr_data;
  logic [15:0]    wr_strb;
  logic           wr_last;
  logic           wr_done_valid;
  logic           completion;
  logic           job_error;
  logic           completion_err;
  logic           axi_error;
  logic           watchdog;
  logic           log_valid;
  omp_log_entry_t log_entry;

  omp_completer u_completer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cq_base_i       ('0),
      .watchdog_limit_i(WatchdogLimit),
      .cq_tail_o       (cq_tail),
      .cq_sequence_o   (cq_sequence),
      .slot_use_o      (slot_use),
      .rec_valid_i     (rec_valid_i),
      .rec_i           (rec_i),
      .rec_pop_o       (rec_pop),
      .dead_valid_i    (dead_valid_i),
      .dead_i          (dead_i),
      .dead_pop_o      (dead_pop),
      .kill_valid_i    (kill_valid_i),
      .kill_ring_idx_i (cq_tail[RingIdxW-1:0]),
      .set_free_o      (set_free),
      .set_free_idx_o  (set_free_idx),
      .res_rd_set_o    (res_rd_set),
      .res_rd_index_o  (res_rd_index),
      .res_rd_atom_i   ('0),
      .res_rd_coef_i   ('0),
      .res_rd_energy_i ('0),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req),
      .wr_data_valid_o (wr_data_valid),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_last_o       (wr_last),
      .wr_done_valid_i (wr_done_valid),
      .wr_done_resp_i  (wr_done_resp_i),
      .completion_o    (completion),
      .job_error_o     (job_error),
      .completion_err_o(completion_err),
      .axi_error_o     (axi_error),
      .watchdog_o      (watchdog),
      .log_valid_o     (log_valid),
      .log_o           (log_entry)
  );

  // WRITE CLIENT
  // The DMA gives the done of a write once its last data beat was taken.
  logic wr_busy_q;
  logic wr_sent_q;
  logic entry_write_q;  // the write in flight is a completion entry
  logic [7:0] beats_q;  // data beats still owed

  assign wr_done_valid = wr_busy_q && wr_sent_q && wr_done_valid_i;

  // The write side's own proof (dma_wr.sby) gives the rest of its contract: out of reset a
  // request is taken whenever the one before it has had its done, and the first beat of a
  // request is taken in the cycle after the request.
  logic req_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_taken_q <= 1'b0;
    end else begin
      req_taken_q <= wr_req_valid && wr_req_ready_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!run_q || wr_busy_q || wr_req_ready_i);
      assume (!req_taken_q || wr_data_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q     <= 1'b0;
      wr_sent_q     <= 1'b0;
      entry_write_q <= 1'b0;
      beats_q       <= '0;
    end else begin
      if (wr_req_valid && wr_req_ready_i) begin
        wr_busy_q     <= 1'b1;
        wr_sent_q     <= 1'b0;
        entry_write_q <= !wr_req.addr[47];
        beats_q       <= 8'(wr_req.beats);
      end else if (wr_done_valid) begin
        wr_busy_q <= 1'b0;
      end
      if (wr_busy_q && wr_data_valid && wr_data_ready_i) begin
        beats_q <= beats_q - 1'b1;
        if (wr_last) begin
          wr_sent_q <= 1'b1;
        end
      end
    end
  end

  // JOB SOURCE
  // The job at CQ_TAIL is offered from the retire table or as the done record, never both,
  // and holds until taken. Result buffers lie above the completion ring.
  logic         dead_hold_q;
  logic         rec_hold_q;
  omp_jm_dead_t dead_q;
  omp_jm_rec_t  rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_hold_q <= 1'b0;
      rec_hold_q  <= 1'b0;
      dead_q      <= '0;
      rec_q       <= '0;
    end else begin
      dead_hold_q <= dead_valid_i && !dead_pop;
      rec_hold_q  <= rec_valid_i && !rec_pop;
      dead_q      <= dead_i;
      rec_q       <= rec_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(dead_valid_i && rec_valid_i && rec_i.ring_idx == cq_tail[RingIdxW-1:0]));
      assume (!dead_hold_q || (dead_valid_i && dead_i == dead_q));
      assume (!rec_hold_q || (rec_valid_i && rec_i == rec_q));
      assume (!rec_valid_i || (rec_i.result_addr[47] && 32'(rec_i.support) <= MaxSupport));
      assume (!rec_valid_i || rec_i.ring_idx == cq_tail[RingIdxW-1:0] || dead_valid_i);
    end else begin
      assume (!dead_valid_i && !rec_valid_i);
    end
  end

  // ORDERING
  // Every job taken writes exactly one completion entry, at CQ_TAIL, with its own tag and
  // the next sequence number, and CQ_TAIL moves by one when that entry's write is done.
  ring_ptr_t   next_q;
  logic [31:0] sequence_q;
  logic        held_q;  // a job was taken and its entry is not yet done
  logic [31:0] tag_q;
  logic        result_q;  // the held job writes a result buffer first
  logic        entry_beat;
  logic        entry_done;
  logic        taken_q;

  assign entry_beat = wr_busy_q && entry_write_q && wr_data_valid && wr_data_ready_i;
  assign entry_done = wr_done_valid && entry_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      sequence_q <= 32'd1;
      held_q     <= 1'b0;
      tag_q      <= '0;
      result_q   <= 1'b0;
      taken_q    <= 1'b0;
    end else begin
      taken_q <= dead_pop || rec_pop;
      if (dead_pop || rec_pop) begin
        held_q   <= 1'b1;
        tag_q    <= dead_pop ? dead_i.tag : rec_i.tag;
        result_q <= rec_pop && !rec_i.killed;
      end
      if (entry_done) begin
        held_q     <= 1'b0;
        next_q     <= next_q + 1'b1;
        sequence_q <= sequence_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (cq_tail == next_q);
      assert (cq_sequence == sequence_q);
      assert (!(dead_pop || rec_pop) || !held_q);
      assert (!rec_pop || rec_i.ring_idx == next_q[RingIdxW-1:0]);
      assert (!entry_beat || held_q);
      assert (!entry_beat || (wr_data[103:96] == next_q[RingIdxW-1:0]
          && wr_data[63:32] == sequence_q && wr_data[31:0] == tag_q
          && wr_data[95] == !next_q[RingIdxW]));
      assert (!entry_beat || wr_last);
      assert (!wr_req_valid || held_q);
      // a result write comes before the entry, exactly its support plus one beats long
      assert (!(wr_busy_q && wr_data_valid && wr_data_ready_i) || beats_q != '0);
      assert (!(wr_busy_q && wr_data_valid && wr_data_ready_i)
          || (wr_last == (beats_q == 8'd1)));
      assert (!(wr_busy_q && !entry_write_q) || result_q);

      // PROGRESS
      // a job ready at the tail is taken as soon as the completer is idle, its first write
      // request follows in the next cycle, and CQ_TAIL moves with the entry's done
      assert (held_q || !dead_valid_i || dead_pop);
      assert (held_q || !rec_valid_i || rec_pop || dead_valid_i
          || (rec_i.killed && kill_valid_i));
      assert (!taken_q || wr_req_valid);

      // NO WAIT
      // Both write requests and the completion entry's beat are taken in the cycle they are
      // offered.
      assert (u_completer.state_q != 3'd1 || wr_req_ready_i);
      assert (u_completer.state_q != 3'd4 || wr_req_ready_i);
      assert (u_completer.state_q != 3'd5 || wr_data_ready_i);
    end
  end

  // INDUCTION
  // The harness state follows the completer's, so the proof closes by induction.
  logic        idle;
  logic        req_state;
  logic        data_state;
  logic        wait_state;
  logic        entry_state;
  logic [31:0] beats_gone;  // result beats issued and already out of the FIFO

  assign idle        = u_completer.state_q == 3'd0;
  assign req_state   = u_completer.state_q inside {3'd1, 3'd4};
  assign data_state  = u_completer.state_q inside {3'd2, 3'd5};
  assign wait_state  = u_completer.state_q inside {3'd3, 3'd6};
  assign entry_state = u_completer.state_q inside {3'd4, 3'd5, 3'd6};
  assign beats_gone  = 32'(u_completer.issue_q) - 32'(u_completer.beat_count)
      - 32'(u_completer.pend_valid_q);

  always_comb begin
    if (rst_ni) begin
      assert (u_completer.state_q <= 3'd6);
      assert (held_q == !idle);
      assert (wr_req_valid == req_state);
      assert (wr_busy_q == (data_state || wait_state));
      assert (!wr_busy_q || (entry_write_q == entry_state));
      assert (!wr_busy_q || (wr_sent_q == wait_state));
      assert (!held_q || tag_q == u_completer.job_q.tag);
      assert (!held_q || u_completer.job_q.ring_idx == next_q[RingIdxW-1:0]);
      assert (!held_q || result_q == u_completer.write_result_q);
      assert (!(u_completer.state_q != 3'd2) || u_completer.beat_count == '0);
      assert (!(u_completer.state_q != 3'd2) || !u_completer.pend_valid_q);
      assert (!(u_completer.state_q == 3'd3) || beats_q == '0);
      assert (!(u_completer.state_q == 3'd5) || beats_q == 8'd1);
      assert (!(u_completer.state_q == 3'd2) || (beats_gone < 32'(u_completer.job_q.support) + 1
          && 32'(beats_q) == 32'(u_completer.job_q.support) + 1 - beats_gone
          && 32'(u_completer.issue_q) <= 32'(u_completer.job_q.support) + 1));
      assert (!(u_completer.state_q == 3'd1) || 32'(wr_req.beats) == 32'(u_completer.job_q.support) + 1);
      assert (!(u_completer.state_q inside {3'd1, 3'd2, 3'd3}) || u_completer.write_result_q);
      assert (!(u_completer.state_q == 3'd4) || wr_req.beats == 16'd1 && !wr_req.addr[47]);
      assert (!(u_completer.state_q == 3'd1) || wr_req.addr[47]);
      assert (32'(u_completer.job_q.support) <= MaxSupport || idle || entry_state);
      assert (!u_completer.expired_q || u_completer.write_result_q);
      // the beat FIFO and the beat waiting to enter it
      assert (u_completer.beat_count <= 3'd4);
      assert (u_completer.u_beats.wr_ptr_q == 2'(u_completer.u_beats.rd_ptr_q
          + 2'(u_completer.beat_count)));
      assert (!u_completer.pend_valid_q || (u_completer.pend_last_q
          == (32'(u_completer.issue_q) == 32'(u_completer.job_q.support) + 1)));
      for (int j = 0; j < 4; j++) begin
        assert (3'(j) >= u_completer.beat_count
            || u_completer.u_beats.mem_q[2'(u_completer.u_beats.rd_ptr_q + 2'(j))].last
            == (beats_gone + 32'(j) == 32'(u_completer.job_q.support)));
      end
    end
  end

  // REACH
  always_comb begin
    if (rst_ni) begin
      cover (entry_done && next_q == ring_ptr_t'(2));
      cover (entry_done && result_q);
    end
  end

endmodule
