// Finished jobs of the sequencer: back substitution wait, done in job order, kills and acks.
module omp_seq_done
  import omp_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            push_i,              // a job leaves the array
    input  omp_seq_record_t push_entry_i,
    input  logic            drain_ack_i,         // the kill of the array job has drained
    input  logic            kill_valid_i,
    input  ring_idx_t       kill_ring_idx_i,
    input  logic            kill_array_i,        // the kill names the job on the array
    input  logic            ls_bs_pending_i,     // back substitution op not yet taken
    input  ring_idx_t       ls_bs_ring_idx_i,
    input  logic            bs_busy_i,
    input  logic            bs_done_valid_i,
    input  ring_idx_t       bs_done_ring_idx_i,
    output logic            done_valid_o,
    input  logic            done_ready_i,
    output omp_done_t       done_o,
    output logic            kill_ack_o,
    output logic            bs_cancel_o,         // drop the waiting back substitution op
    output logic            full_o
);

  localparam int unsigned Records = 2;

  omp_seq_record_t [Records-1:0] rec_q;
  omp_seq_record_t [Records-1:0] rec_d;
  logic            [        1:0] ack_cnt_q;
  logic            [        1:0] ack_cnt_d;
  logic                          kill_record_hit;
  logic                          kill_wait_done;
  logic            [        1:0] ack_add;

  // RECORDS
  always_comb begin
    rec_d           = rec_q;
    bs_cancel_o     = 1'b0;
    kill_record_hit = 1'b0;
    kill_wait_done  = 1'b0;

    // back substitution finished
    for (int unsigned r = 0; r < Records; r++) begin
      if (bs_done_valid_i && rec_q[r].valid && rec_q[r].need_bs &&
          rec_q[r].done.ring_idx == bs_done_ring_idx_i) begin
        rec_d[r].need_bs = 1'b0;
      end
    end

    // A kill of a job in back substitution drops the op if the LS unit has not taken it,
    // and otherwise waits until the LS unit is idle, since the LS unit stops that job itself.
    if (kill_valid_i && !kill_array_i) begin
      for (int unsigned r = 0; r < Records; r++) begin
        if (rec_q[r].valid && rec_q[r].need_bs && rec_q[r].done.ring_idx == kill_ring_idx_i) begin
          kill_record_hit = 1'b1;
          if (rec_q[r].done.status == StatusOk) begin
            rec_d[r].done.status = StatusAborted;
          end
          if (ls_bs_pending_i && ls_bs_ring_idx_i == kill_ring_idx_i) begin
            bs_cancel_o      = 1'b1;
            rec_d[r].need_bs = 1'b0;
          end else begin
            rec_d[r].kill_wait = 1'b1;
          end
        end
      end
    end

    for (int unsigned r = 0; r < Records; r++) begin
      if (rec_q[r].valid && rec_q[r].kill_wait && !bs_busy_i && !ls_bs_pending_i) begin
        rec_d[r].kill_wait = 1'b0;
        rec_d[r].need_bs   = 1'b0;
        kill_wait_done     = 1'b1;
      end
    end

    // pop, then push
    if (done_valid_o && done_ready_i) begin
      rec_d[0] = rec_d[1];
      rec_d[1] = '0;
    end
    if (push_i) begin
      if (!rec_d[0].valid) begin
        rec_d[0] = push_entry_i;
      end else begin
        rec_d[1] = push_entry_i;
      end
    end
  end

  // KILL ACKNOWLEDGE
  // Every kill is acknowledged once, at once when no work of the named job is held here.
  assign ack_add = 2'(kill_valid_i && !kill_array_i && !kill_record_hit) + 2'(drain_ack_i) +
                   2'(kill_wait_done);

  always_comb begin
    ack_cnt_d = ack_cnt_q + ack_add;
    if (ack_cnt_q != '0) begin
      ack_cnt_d = ack_cnt_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q     <= '0;
      ack_cnt_q <= '0;
    end else begin
      rec_q     <= rec_d;
      ack_cnt_q <= ack_cnt_d;
    end
  end

  assign done_valid_o = rec_q[0].valid && !rec_q[0].need_bs && !rec_q[0].kill_wait;
  assign done_o       = rec_q[0].done;
  assign kill_ack_o   = ack_cnt_q != '0;
  assign full_o       = rec_q[Records-1].valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  a_records_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_q[1].valid |-> rec_q[0].valid);

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> !rec_q[Records-1].valid || (done_valid_o && done_ready_i));

  a_ack_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_cnt_q != 2'b11)
  else $error("kill acknowledgements pile up");
`endif

endmodule
