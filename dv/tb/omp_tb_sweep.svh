// ABORT SWEEP
// Aborts of a running job at 40 offsets, 3 cycles apart, each followed by a clean job on
// the same slot. The window starts a third into the run, so it spans the atom search, MGS
// and reorthogonalization steps of an iteration whatever the lane count.
task test_abort_sweep();
  job_t victim;
  job_t clean;
  longint unsigned pilots_in;
  longint unsigned span;
  longint unsigned first;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  logic [31:0] victim_status;
  int unsigned k;
  int unsigned kills;
  bit aborted;
  u_mem.configure(20, 60, 10);
  u_mem.keep_events = 1'b1;
  u_mem.clear_events();
  worst_admission = 0;
  host_init();
  load_random_dictionary(0, min2(64, Cfg.m_max), min2(128, Cfg.n_max));
  k = min2(8, Cfg.k_max);

  // calibration
  u_mem.clear_events();
  submit_healthy(0, k);
  clean = jobs[$];
  doorbell();
  collect_errors();
  span = first_event(AxiEventAw, clean.result_addr, result_end(clean)) -
      first_event(AxiEventRLast, clean.pilot_addr, pilot_end(clean));
  first = span / 3;
  $display("abort sweep: result write %0d cycles after the pilots, first abort at %0d", span,
           first);
  check(first + 3 * 39 + 100 < span, $sformatf(
        "job too short for the sweep, result write %0d cycles after the pilots", span));

  // aborts
  kills = 0;
  for (int unsigned i = 0; i < 40; i++) begin
    string what;
    longint unsigned offset;
    offset = first + 3 * i;
    what = $sformatf("abort %0d cycles after the pilots", offset);
    snap_counters();
    u_mem.clear_events();
    submit_healthy(0, k);
    victim = jobs[$];
    submit_healthy(0, min2(3, k));
    clean = jobs[$];
    doorbell();

    wait_event(AxiEventRLast, victim.pilot_addr, pilot_end(victim), pilots_in, what);
    wait_until(pilots_in + offset);
    abort_pos(victim.pos, aborted_at);
    wait_entry(victim_status);
    aborted = victim_status[15:8] == StatusAborted;
    if (aborted) begin
      expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
      kills++;
    end
    $display("%s: job %s", what, status_name(victim_status[15:8]));
    // The result write is the first point at which the abort can be ignored.
    if (offset + 50 < span)
      check(aborted, $sformatf("%s: job completed %s while still running", what,
                               status_name(victim_status[15:8])));
    collect_errors();

    if (aborted) begin
      failed_at = job_last_response(victim, 1'b0);
      if (aborted_at > failed_at) failed_at = aborted_at;
      check_admission(failed_at, victim.pos, what);
    end
    check_error_irq(jobs_errors_of(victim_status) != 0, what);
    check_counters(2, jobs_errors_of(victim_status), 0, 0, aborted, !aborted, 0, 0, what);
    expect_job_log_empty(what);
  end

  $display("abort sweep: %0d of 40 aborts landed, worst admission %0d cycles", kills,
           worst_admission);
  drain_check();
endtask
