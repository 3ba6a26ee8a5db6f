// Finished and retired jobs, held for the completer in ring order.
module omp_job_handoff
  import omp_pkg::*;
  import omp_jm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // done from the sequencer
    input logic      done_take_i,
    input logic      done_from_i,  // place of the job the done names
    // the result set was checked against the place when the job was accepted
    /* verilator lint_off UNUSEDSIGNAL */
    input omp_done_t done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // places
    input ring_idx_t         ring_idx_i     [Places],
    // only the tag, the result address and the slot are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input omp_desc_t         desc_i         [Places],
    /* verilator lint_on UNUSEDSIGNAL */
    input omp_kill_e         kill_i         [Places],
    input logic              ecc_fatal_i    [Places],
    input logic              rset_i         [Places],
    input logic       [31:0] watchdog_i     [Places],
    input logic              accepted_i     [Places],
    input logic              checked_i      [Places],
    input logic              retire_i       [Places],
    input logic       [31:0] retire_tag_i   [Places],
    input omp_status_e       retire_status_i[Places],
    input omp_jm_faults_t    retire_faults_i[Places],

    // completer
    input  reorder_idx_t tail_idx_i,  // low bits of CQ_TAIL
    output logic         rec_valid_o,
    output omp_jm_rec_t  rec_o,
    input  logic         rec_pop_i,
    output logic         dead_valid_o,
    output omp_jm_dead_t dead_o,
    input  logic         dead_pop_i,

    output logic      [ 1:0] slot_use_o,
    input  ring_idx_t        ls_ecc_ring_idx_i,
    output logic      [31:0] ls_ecc_tag_o
);

  logic         rec_valid_q;
  omp_jm_rec_t  rec_q;
  logic         dead_valid_q[ReorderDepth];
  omp_jm_dead_t dead_q      [ReorderDepth];

  // DONE CAPTURE
  logic           done_killed;
  logic           seq_fault;
  omp_status_e    done_status;
  omp_jm_faults_t done_faults;

  assign done_killed = kill_i[done_from_i] != KillNone;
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
    end else if (ecc_fatal_i[done_from_i]) begin
      done_status        = StatusEccUncorrectable;
      done_faults.source = ErrSrcRStoreEcc;
      done_faults.logged = 1'b1;
    end else if (done_killed) begin
      done_status        = kill_status(kill_i[done_from_i]);
      done_faults.source = kill_source(kill_i[done_from_i]);
    end else begin
      done_status        = StatusOk;
    end
    if (done_killed && (done_faults.source != kill_source(kill_i[done_from_i]))) begin
      done_faults.later = kill_source(kill_i[done_from_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else begin
      if (done_take_i) begin
        rec_valid_q       <= 1'b1;
        rec_q.ring_idx    <= done_i.ring_idx;
        rec_q.tag         <= desc_i[done_from_i].tag;
        rec_q.result_addr <= desc_i[done_from_i].result_addr[AddrW-1:0];
        rec_q.killed      <= kill_i[done_from_i] != KillNone;
        rec_q.rset        <= rset_i[done_from_i];
        rec_q.watchdog    <= watchdog_i[done_from_i];
        rec_q.slot_use    <= desc_i[done_from_i].slot ? 2'b10 : 2'b01;
        rec_q.status      <= done_status;
        rec_q.faults      <= done_faults;
        // a killed job reports no result
        if (kill_i[done_from_i] != KillNone) begin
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

  assign expected = tail_idx_i;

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
          if (retire_i[p] && (ring_idx_i[p][ReorderW-1:0] == ReorderW'(e))) begin
            dead_valid_q[e]       <= 1'b1;
            dead_q[e].tag         <= retire_tag_i[p];
            dead_q[e].status      <= retire_status_i[p];
            dead_q[e].faults      <= retire_faults_i[p];
            dead_q[e].slot_use[0] <= checked_i[p] && !desc_i[p].slot;
            dead_q[e].slot_use[1] <= checked_i[p] && desc_i[p].slot;
          end
        end
      end
    end
  end

  // SLOTS IN USE
  always_comb begin
    slot_use_o = '0;
    for (int p = 0; p < Places; p++) begin
      if (checked_i[p]) begin
        slot_use_o[desc_i[p].slot] = 1'b1;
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


  // TAG OF THE JOB NAMED BY AN LS FLAG
  always_comb begin
    ls_ecc_tag_o = '0;
    for (int p = 0; p < Places; p++) begin
      if (accepted_i[p] && (ring_idx_i[p] == ls_ecc_ring_idx_i)) begin
        ls_ecc_tag_o = desc_i[p].tag;
      end
    end
    if (rec_valid_q && (rec_q.ring_idx == ls_ecc_ring_idx_i)) begin
      ls_ecc_tag_o = rec_q.tag;
    end
  end


  // OUTPUTS
  assign rec_valid_o  = rec_valid_q;
  assign rec_o        = rec_q;
  assign dead_valid_o = dead_valid_q[expected];
  assign dead_o       = dead_q[expected];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_retire_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_i[0] && retire_i[1]
      |-> ring_idx_i[0][ReorderW-1:0] != ring_idx_i[1][ReorderW-1:0]);

  a_ls_ecc_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_take_i && ecc_fatal_i[done_from_i] |=> rec_q.status != StatusOk);

  a_rec_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_take_i |-> !rec_valid_q || rec_pop_i);

  for (genvar p = 0; p < Places; p++) begin : g_place_assert
    a_retire_slot_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_i[p] |-> !dead_valid_q[ring_idx_i[p][ReorderW-1:0]]);
  end
`endif

endmodule
