// KILLS AND RESETS ACROSS A JOB HAND-OFF
// Job A (slot 0, M 37, N 40) runs to K and job B (slot 1, M 13, N 36) follows it on the
// array, so A ends on a stop verdict inside its speculative search and B moves its pilots
// in while A solves. An abort or a reset is placed a fixed number of cycles after the
// doorbell. The read latency is fixed, read data is not interleaved and the APB port has no
// gaps, so every round keeps the calibration round's timing up to the abort, and a sweep
// one cycle at a time walks the kill across the end of A's run, the hand-off, B's pilot
// load and energy and B's first search rows. The words after each job's last pilot are
// scribbled, so a row past M that reaches the residual shows in the energy.
localparam int unsigned HandoffLatency = 6;
localparam int unsigned HandoffK = 2;

logic [31:0] handoff_pilots[3][];
logic [31:0] handoff_words[2][];
logic [31:0] handoff_ids[2];
bit handoff_made = 1'b0;
job_t handoff_job[3];
longint unsigned handoff_doorbell;

// The same dictionaries and pilots after every reset, so each round keeps the timing.
task handoff_setup();
  u_mem.configure(HandoffLatency, HandoffLatency, 0);
  u_mem.interleave  = 1'b0;
  u_mem.keep_events = 1'b1;
  u_apb.set_gaps(0, 0);
  host_init();
  if (!handoff_made) begin
    make_dictionary(37, 40, handoff_words[0]);
    make_dictionary(13, 36, handoff_words[1]);
    handoff_ids[0] = $urandom;
    handoff_ids[1] = $urandom;
  end
  load_dictionary(0, 37, 40, handoff_ids[0], handoff_words[0]);
  load_dictionary(1, 13, 36, handoff_ids[1], handoff_words[1]);
  if (!handoff_made) begin
    make_pilots(0, 2, 0.6, 0.02, handoff_pilots[0]);
    make_pilots(1, 2, 0.6, 0.02, handoff_pilots[1]);
    make_pilots(0, 2, 0.5, 0.02, handoff_pilots[2]);
  end
  handoff_made = 1'b1;
endtask

// Nonzero words from the last pilot to the end of the next beat.
task scribble_past_pilots(job_t job);
  longint unsigned first;
  first = job.pilot_addr + 4 * longint'(job.m);
  for (longint unsigned addr = first; addr < ((first + 15) & ~64'hF) + 16; addr += 4)
    u_mem.write32(addr, $urandom | 32'h0001_0001);
endtask

// Submits A, B and, with `jobs_in_round` of 3, C on slot 0, and rings once.
task handoff_submit(int unsigned jobs_in_round);
  for (int unsigned j = 0; j < jobs_in_round; j++) begin
    submit_job(j == 1 ? 1 : 0, HandoffK, 32'h0, handoff_pilots[j]);
    handoff_job[j] = jobs[$];
    scribble_past_pilots(handoff_job[j]);
  end
  u_mem.clear_events();
  doorbell();
  handoff_doorbell = u_mem.cycle;
endtask

function longint unsigned handoff_write(int unsigned j);
  longint unsigned seen;
  seen = first_event(AxiEventAw, handoff_job[j].result_addr, result_end(handoff_job[j]),
                     handoff_doorbell);
  return seen == 0 ? 0 : seen - handoff_doorbell;
endfunction

function longint unsigned handoff_pilot_read(int unsigned j);
  longint unsigned seen;
  seen = first_event(AxiEventAr, handoff_job[j].pilot_addr, pilot_end(handoff_job[j]),
                     handoff_doorbell);
  return seen == 0 ? 0 : seen - handoff_doorbell;
endfunction

// Waits for the victim's completion entry, which follows every earlier job's, and takes
// an ABORTED victim out of the model's hands.
task handoff_victim(int unsigned victim, output int unsigned status);
  logic [127:0] entry;
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(PollInterval);
    entry = u_mem.read128(cq_entry(handoff_job[victim].pos));
  end while (entry[63:32] != next_sequence + victim && cycle - start < 200_000);
  check(cycle - start < 200_000, {job_text(handoff_job[victim]), ": no completion"});
  status = entry[79:72];
  if (status == StatusAborted) expect_fault(handoff_job[victim].pos, StatusAborted, ErrSrcAbort);
endtask

// Counts kills that reach the sequencer while the victim's search runs, for the report.
task handoff_watch_kill(int unsigned victim, ref int unsigned in_search);
  repeat (48) begin
    @(posedge clk);
    #(ClockPeriod / 4);
    if (u_dut.u_seq.kill_array && watch_searching &&
        watch_ring_idx == ring_idx_t'(handoff_job[victim].pos % RingEntries)) begin
      in_search++;
      break;
    end
  end
endtask

task test_kill_across_handoff();
  longint unsigned cal_a;
  longint unsigned cal_b;
  longint unsigned cal_c;
  longint unsigned cal_pilot_b;
  int handoff;
  int unsigned array_kills;
  int unsigned backsub_kills;
  int unsigned ignored;
  int unsigned b_kills;
  int unsigned a_in_search;
  int unsigned b_in_search;
  handoff_setup();

  // calibration on the second round, which like every later one follows a finished round
  for (int unsigned round = 0; round < 2; round++) begin
    handoff_submit(3);
    collect_errors();
  end
  cal_a = handoff_write(0);
  cal_b = handoff_write(1);
  cal_c = handoff_write(2);
  cal_pilot_b = handoff_pilot_read(1);
  $display("hand-off: A %s, B %s, C %s", stop_name(handoff_job[0].stop), stop_name(
           handoff_job[1].stop), stop_name(handoff_job[2].stop));
  $display("hand-off: pilot read of B %0d, result writes of A, B and C %0d, %0d and %0d %s",
           cal_pilot_b, cal_a, cal_b, cal_c, "cycles after the doorbell");
  check(cal_pilot_b < cal_a && cal_a < cal_b && cal_b < cal_c, "calibration: events out of order");
  check(handoff_job[0].stop == StopKReached && handoff_job[0].support == HandoffK,
        "job A does not stop on K, so it has no speculative search at its verdict");

  // A killed one cycle apart across its end and B's start. A kill on the array drains
  // before B starts, which moves B's result write later by more than its jitter of a few
  // cycles.
  handoff = -1;
  array_kills = 0;
  backsub_kills = 0;
  ignored = 0;
  a_in_search = 0;
  for (int offset = int'(cal_a) - 64; offset <= int'(cal_a) - 16; offset++) begin
    int unsigned status;
    longint unsigned aborted_at;
    longint signed late;
    handoff_submit(2);
    wait_until(handoff_doorbell + longint'(offset));
    fork
      abort_pos(handoff_job[0].pos, aborted_at);
      handoff_watch_kill(0, a_in_search);
    join
    handoff_victim(0, status);
    collect_errors();
    late = longint'(handoff_write(1)) - longint'(cal_b);
    if (status == StatusOk) begin
      ignored++;
    end else if (late > 8) begin
      array_kills++;
      handoff = offset + 1;
    end else begin
      backsub_kills++;
    end
    $display("abort of A %0d cycles after the doorbell: A %s, B's result write %0d cycles late",
             offset, status_name(status), late);
  end
  $display("abort of A: %0d killed on the array, %0d of them in its search, %0d in %s, %0d ignored",
           array_kills, a_in_search, backsub_kills, "back substitution", ignored);
  $display("abort of A: from %0d cycles after the doorbell on, kills leave B's timing alone",
           handoff);
  check(array_kills >= 8, "fewer than 8 kills of A on the array");
  check(backsub_kills >= 16, "fewer than 16 kills of A in back substitution");

  // B killed while its pilots go in and its first rows are read, with C behind it
  b_kills = 0;
  b_in_search = 0;
  for (int offset = handoff - 2; offset <= handoff + 28; offset += 2) begin
    int unsigned status;
    longint unsigned aborted_at;
    handoff_submit(3);
    wait_until(handoff_doorbell + longint'(offset));
    fork
      abort_pos(handoff_job[1].pos, aborted_at);
      handoff_watch_kill(1, b_in_search);
    join
    handoff_victim(1, status);
    collect_errors();
    if (status == StatusAborted) b_kills++;
    $display("abort of B %0d cycles after the doorbell: B %s", offset, status_name(status));
  end
  $display("abort of B: %0d killed, %0d of them in its search", b_kills, b_in_search);
  check(b_kills >= 12, "fewer than 12 kills of B");
  drain_check();
endtask

// Resets across the same hand-off, each followed by A and B checked against the model.
task test_reset_across_handoff();
  longint unsigned cal_a;
  int offsets[$];
  handoff_setup();
  handoff_submit(2);
  collect_errors();
  cal_a = handoff_write(0);
  $display("hand-off: result write of A %0d cycles after the doorbell", cal_a);
  for (int step = 0; step <= 48; step += 3) offsets.push_back(int'(cal_a) - 64 + step);
  foreach (offsets[i]) begin
    handoff_submit(2);
    wait_until(handoff_doorbell + longint'(offsets[i]));
    $display("reset %0d cycles after the doorbell", offsets[i]);
    reset_dut(3);
    completions_ok = 0;
    completions_error = 0;
    handoff_setup();
    handoff_submit(2);
    collect_errors();
    check_eq(handoff_write(0), cal_a, "after the reset: result write of A");
  end
  drain_check();
endtask
