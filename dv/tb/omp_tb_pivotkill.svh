// KILLS DURING A PIVOT TEST
// Job A (slot 0, M 4, N 8, K 4) is killed by an abort or its watchdog while its pivot tests
// run, and job B (K 3) on the same dictionary follows it. In part 1 the two run alone. In
// part 2 job E (slot 1, K_MAX atoms of a K_MAX by K_MAX dictionary) runs ahead of them, so
// A's first pivot test waits in the LS unit for the whole of E's back substitution. Read and
// B latencies are fixed, read data is not interleaved and the APB port has no gaps, so every
// round repeats the calibration round up to the kill. The hazard of a kill in a pivot test
// can be one cycle wide, so the kill walks over A's run one cycle at a time.
localparam int unsigned PivotReadLatency = 20;
localparam int unsigned PivotWriteLatency = 10;
// A kill this many cycles ahead of A's result write in the calibration round must land.
localparam int unsigned PivotKillMargin = 50;
// Part 1 ends once B's result write has stopped following the kill for this many rounds.
localparam int unsigned PivotSettle = 16;
// Part 2's default abort window around E's result write
localparam int unsigned PivotServedBefore = 16;
localparam int unsigned PivotServedAfter = 15;
// The lowest limit written after E's result write. It must lie at or below A's count at
// that write, so that lower limits would all expire in the same cycle.
localparam int unsigned PivotLowestLimit = 32;
// Rounds in a row in which A keeps its own result before the full limit sweep ends
localparam int unsigned PivotKeptRounds = 4;

localparam int unsigned PivotLong = 0;
localparam int unsigned PivotVictim = 1;
localparam int unsigned PivotNext = 2;

localparam int unsigned PivotByAbort = 0;
localparam int unsigned PivotByLimit = 1;

logic [31:0] pivot_words[2][];
logic [31:0] pivot_pilots[3][];
int unsigned pivot_slot[3];
int unsigned pivot_k[3];
job_t pivot_job[3];
longint unsigned pivot_doorbell;
longint unsigned pivot_first_pilots;  // pilots of the round's first job in the calibration round
longint unsigned pivot_limit_at;  // limit write after E's result write

task pivot_setup();
  int unsigned long_n;
  u_mem.configure(PivotReadLatency, PivotReadLatency, 0);
  u_mem.b_latency_min = PivotWriteLatency;
  u_mem.b_latency_max = PivotWriteLatency;
  u_mem.interleave = 1'b0;
  u_mem.keep_events = 1'b1;
  u_apb.set_gaps(0, 0);
  worst_admission = 0;
  host_init();
  u_apb.write(RegWatchdogLimit, 0);

  long_n = Cfg.k_max > Cfg.lanes ? Cfg.k_max : Cfg.lanes;
  make_dictionary(4, 8, pivot_words[0]);
  make_dictionary(Cfg.k_max, long_n, pivot_words[1]);
  load_dictionary(0, 4, 8, $urandom, pivot_words[0]);
  load_dictionary(1, Cfg.k_max, long_n, $urandom, pivot_words[1]);

  pivot_slot = '{1, 0, 0};
  pivot_k = '{Cfg.k_max, 4, 3};
  make_pilots(1, 8, 0.6, 0.05, pivot_pilots[PivotLong]);
  make_pilots(0, 3, 0.6, 0.02, pivot_pilots[PivotVictim]);
  make_pilots(0, 2, 0.5, 0.02, pivot_pilots[PivotNext]);
endtask

// Submits A and B, with E ahead of them in part 2, and rings once.
task pivot_submit(bit with_long);
  for (int unsigned j = with_long ? PivotLong : PivotVictim; j <= PivotNext; j++) begin
    submit_job(pivot_slot[j], pivot_k[j], 32'h0, pivot_pilots[j]);
    pivot_job[j] = jobs[$];
  end
  u_mem.clear_events();
  doorbell();
  pivot_doorbell = u_mem.cycle;
endtask

// Cycle of the round's first event of a kind on a range, counted from the doorbell
function longint unsigned pivot_event(int unsigned kind, longint unsigned low,
                                      longint unsigned high);
  longint unsigned seen;
  seen = first_event(kind, low, high, pivot_doorbell);
  return seen == 0 ? 0 : seen - pivot_doorbell;
endfunction

function longint unsigned pivot_pilots_in(int unsigned j);
  return pivot_event(AxiEventRLast, pivot_job[j].pilot_addr, pilot_end(pivot_job[j]));
endfunction

function longint unsigned pivot_result_write(int unsigned j);
  return pivot_event(AxiEventAw, pivot_job[j].result_addr, result_end(pivot_job[j]));
endfunction

function longint unsigned pivot_descriptor_read(int unsigned j);
  return pivot_event(AxiEventAr, sq_entry(pivot_job[j].pos), sq_entry(pivot_job[j].pos));
endfunction

function int unsigned pivot_count(int unsigned kind, longint unsigned low, longint unsigned high);
  int unsigned count = 0;
  foreach (u_mem.events[i]) if (event_in(i, kind, low, high)) count++;
  return count;
endfunction

// E's count stops at the last B of its result write, so only from then on can a limit meet
// A alone.
task pivot_after_long_result(string what);
  longint unsigned low;
  longint unsigned high;
  longint unsigned start;
  low   = pivot_job[PivotLong].result_addr;
  high  = result_end(pivot_job[PivotLong]);
  start = u_mem.cycle;
  while (pivot_count(AxiEventAw, low, high) == 0 ||
         pivot_count(AxiEventB, low, high) != pivot_count(AxiEventAw, low, high)) begin
    if (u_mem.cycle - start > 400_000) begin
      fail({what, ": E's result write never ended"});
      return;
    end
    wait_cycles(1);
  end
endtask

// Waits for A's completion entry, which follows that of E in part 2.
task pivot_victim_entry(output logic [127:0] entry);
  int ahead;
  longint unsigned start;
  ahead = find_job(pivot_job[PivotVictim].pos);
  start = cycle;
  do begin
    wait_cycles(PollInterval);
    entry = u_mem.read128(cq_entry(pivot_job[PivotVictim].pos));
  end while (entry[63:32] != next_sequence + ahead && cycle - start < 400_000);
  check(cycle - start < 400_000, {job_text(pivot_job[PivotVictim]), ": no completion"});
endtask

// Sets A's expectation from its entry. A killed before its result is final completes with
// the kill's status, stop NONE and no counts, and writes no result. A watchdog expiry during
// the result write completes as OK but with WATCHDOG. Any other status than these or OK
// fails.
task pivot_outcome(int unsigned kind, string what, output bit killed, output bit late);
  logic [127:0] entry;
  int unsigned status;
  int unsigned kill_status;
  int index;
  job_t victim;
  victim = pivot_job[PivotVictim];
  kill_status = kind == PivotByAbort ? StatusAborted : StatusWatchdog;
  pivot_victim_entry(entry);
  status = entry[79:72];
  killed = status == kill_status;
  late = killed && kind == PivotByLimit && entry[83:80] != StopNone;
  index = find_job(victim.pos);
  if (late) begin
    jobs[index].status = StatusWatchdog;
    jobs[index].result_error = 1'b1;
    jobs[index].log_source = ErrSrcWatchdog;
  end else if (killed) begin
    expect_fault(victim.pos, kill_status, kind == PivotByAbort ? ErrSrcAbort : ErrSrcWatchdog);
    check_dead_entry(victim, kill_status, 1'b0, what);
  end else if (status != StatusOk) begin
    fail($sformatf("%s: A completed %s, expected %s or OK", what, status_name(status),
                   status_name(kill_status)));
  end
endtask

// Header of a result written in full by a job whose watchdog expired meanwhile
task pivot_late_header(job_t job, string what);
  logic [127:0] beat;
  beat = u_mem.read128(job.result_addr);
  check_eq(beat[31:0], job.tag, {what, ": result tag"});
  check(beat[39:32] inside {StatusOk, StatusWatchdog}, $sformatf(
        "%s: result status %s, expected OK or WATCHDOG", what, status_name(beat[39:32])));
  check_eq(beat[43:40], job.stop, {what, ": result stop reason"});
  check_eq(beat[55:48], job.support, {what, ": result support"});
  check_eq(beat[63:56], job.iterations, {what, ": result iterations"});
  check_eq(beat[95:64], job.energy, {what, ": result final energy"});
  check_eq(beat[103:96], job.rejects, {what, ": result rejections"});
endtask

// One round with a kill of A. An abort is written `point` cycles after the doorbell. A
// limit of `point` is written before the doorbell in part 1 and after E's result write in
// part 2. The watchdog is turned off again as soon as A's completion entry is written, so
// B never meets it. Every job's completion is checked against the model in ring order.
task pivot_round(bit with_long, int unsigned kind, longint unsigned point, string what,
                 output bit killed, output longint unsigned next_read,
                 output longint unsigned next_write);
  longint unsigned seen;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  bit late;
  string outcome;
  job_t victim;
  snap_counters();
  if (kind == PivotByLimit && !with_long) u_apb.write(RegWatchdogLimit, 32'(point));
  pivot_submit(with_long);
  victim = pivot_job[PivotVictim];

  if (kind == PivotByAbort) begin
    wait_until(pivot_doorbell + point);
    abort_pos(victim.pos, aborted_at);
  end else begin
    if (with_long) begin
      pivot_after_long_result(what);
      u_apb.write(RegWatchdogLimit, 32'(point));
      pivot_limit_at = u_mem.cycle;
    end
    wait_event(AxiEventAw, cq_entry(victim.pos), cq_entry(victim.pos) + 15, seen, what);
    u_apb.write(RegWatchdogLimit, 0);
  end

  pivot_outcome(kind, what, killed, late);
  collect_errors();
  if (late) pivot_late_header(victim, what);
  check_eq(pivot_pilots_in(with_long ? PivotLong : PivotVictim), pivot_first_pilots, {
           what, ": first pilots in, cycles after the doorbell, against the calibration round"});
  next_read  = pivot_descriptor_read(PivotNext);
  next_write = pivot_result_write(PivotNext);

  if (killed) begin
    failed_at = job_last_response(victim, 1'b0);
    if (kind == PivotByAbort && aborted_at > failed_at) failed_at = aborted_at;
    // The count cannot reach the limit before the limit is written, or in part 1 before
    // `point` cycles after the doorbell, so the bound is taken from there.
    if (kind == PivotByLimit && with_long && pivot_limit_at > failed_at) failed_at = pivot_limit_at;
    if (kind == PivotByLimit && !with_long && pivot_doorbell + point > failed_at)
      failed_at = pivot_doorbell + point;
    check_admission(failed_at, victim.pos, what);
  end
  check_error_irq(killed, what);
  check_counters(with_long ? 3 : 2, killed, 0, killed && kind == PivotByLimit,
                 killed && kind == PivotByAbort, !killed && kind == PivotByAbort, 0, 0, what);
  expect_job_log_empty(what);

  outcome = killed ? status_name(kind == PivotByAbort ? StatusAborted : StatusWatchdog) : "OK";
  if (late) outcome = {outcome, " during its result write"};
  $display("%s: A %s, B's descriptor read %0d and result write %0d cycles after the doorbell",
           what, outcome, next_read, next_write);
endtask

function string pivot_point_text(string part, int unsigned kind, longint unsigned point);
  if (kind == PivotByAbort)
    return $sformatf("%s, abort of A %0d cycles after the doorbell", part, point);
  return $sformatf("%s, limit %0d", part, point);
endfunction

// Sweeps the abort, or the limit of part 1, from `first` to `last`. With `settle` set, the
// sweep ends early once B's result write has stopped moving with the kill for PivotSettle
// rounds, because A has then left the array and its pivot tests are behind it. Every kill
// ahead of `must_kill` must land, and once A keeps its result no later kill may land.
task pivot_sweep(bit with_long, int unsigned kind, longint unsigned first, longint unsigned last,
                 longint unsigned must_kill, bit settle, string part);
  bit kept;
  bit killed;
  bit moved;
  int unsigned kills;
  int unsigned still;
  longint unsigned point;
  longint unsigned next_read;
  longint unsigned next_write;
  longint unsigned last_write;
  kept = 1'b0;
  moved = 1'b0;
  kills = 0;
  still = 0;
  last_write = 0;
  for (point = first; point <= last; point++) begin
    string what;
    what = pivot_point_text(part, kind, point);
    pivot_round(with_long, kind, point, what, killed, next_read, next_write);
    if (killed) begin
      kills++;
      check(!kept, {what, ": A killed although an earlier kill found its result final"});
    end else begin
      kept = 1'b1;
    end
    if (point < must_kill)
      check(killed, {what, ": A kept its result although it was still running"});

    if (next_write > last_write && point != first) begin
      moved = 1'b1;
      still = 0;
    end else if (moved) begin
      still++;
    end
    last_write = next_write;
    if (settle && still == PivotSettle) break;
  end
  if (point > last) point = last;
  if (settle) check(still == PivotSettle, $sformatf(
        "%s: B's result write still moved with the kill at the end of the sweep", part));
  $display("%s, %s sweep from %0d to %0d: %0d kills", part,
           kind == PivotByAbort ? "abort" : "limit", first, point, kills);
endtask

// A's start on the array, found from the ports. Until then A is only prefetched, and a kill
// frees its place at once, so B's descriptor is read right after the abort. From then on B
// waits for E to leave. The probes are ordinary checked rounds.
task pivot_find_start(longint unsigned low, longint unsigned high, output longint unsigned start);
  bit killed;
  longint unsigned next_read;
  longint unsigned next_write;
  while (high - low > 1) begin
    longint unsigned middle;
    middle = (low + high) / 2;
    pivot_round(1'b1, PivotByAbort, middle, pivot_point_text("part 2, start probe", PivotByAbort,
                                                             middle), killed, next_read, next_write);
    check(killed, $sformatf("part 2, start probe at %0d: A not killed", middle));
    if (next_read < middle + 64) low = middle;
    else high = middle;
  end
  start = high;
  $display("part 2: A on the array from %0d cycles after the doorbell", start);
endtask

// Part 2's limits are written after E's result write, when A's count has already run for a
// while. The two lowest limits must expire in the cycle of the write, so B's timing must not
// differ between them. The full sweep then goes on until A keeps its own result.
task pivot_long_limit_sweep(bit full);
  bit killed;
  int unsigned kept_rounds;
  int unsigned kills;
  longint unsigned point;
  longint unsigned next_read;
  longint unsigned next_write;
  longint unsigned first_write;
  string what;
  kept_rounds = 0;
  kills = 0;
  point = PivotLowestLimit;
  while (kept_rounds < PivotKeptRounds && point < PivotLowestLimit + 4000 &&
         (full || point <= PivotLowestLimit + 1)) begin
    what = pivot_point_text("part 2 after E's result write", PivotByLimit, point);
    pivot_round(1'b1, PivotByLimit, point, what, killed, next_read, next_write);
    if (point == PivotLowestLimit) begin
      check(killed, {what, ": A survived the lowest limit"});
      first_write = next_write;
    end
    if (point == PivotLowestLimit + 1)
      check_eq(next_write, first_write, {
               what, ": B's result write moved, so A's count was below the lowest limit"});
    if (killed) begin
      kills++;
      check(kept_rounds == 0, {what, ": A killed although an earlier limit found its result final"});
    end else begin
      kept_rounds++;
    end
    point++;
  end
  if (full) check_eq(kept_rounds, PivotKeptRounds, "part 2: rounds with A's own result at the end");
  $display("part 2, limit sweep from %0d to %0d: %0d kills", PivotLowestLimit, point - 1, kills);
endtask

// A round of part 2 costs E's whole run, about 13,000 cycles, so by default part 2 sweeps
// only the end of E's back substitution, where A's waiting pivot test is served, and the two
// lowest limits. +PIVOT_FULL sweeps every cycle from A's start on the array to its result
// write and every limit up to A's end. +PIVOT_PART picks one part, and +PIVOT_FIRST and
// +PIVOT_LAST narrow part 2's abort sweep.
task test_kill_in_pivot();
  int unsigned part;
  bit full;
  longint unsigned victim_pilots;
  longint unsigned victim_write;
  longint unsigned long_write;
  longint unsigned first;
  longint unsigned last;
  if (!$value$plusargs("PIVOT_PART=%d", part)) part = 0;
  full = $test$plusargs("PIVOT_FULL");
  pivot_setup();
  port_monitor();

  // PART 1
  if (part != 2) begin
    pivot_submit(1'b0);
    collect_errors();
    victim_pilots = pivot_pilots_in(PivotVictim);
    victim_write = pivot_result_write(PivotVictim);
    pivot_first_pilots = victim_pilots;
    $display("part 1: A %s after %0d iterations and %0d rejections, B %s", stop_name(
             pivot_job[PivotVictim].stop), pivot_job[PivotVictim].iterations,
             pivot_job[PivotVictim].rejects, stop_name(pivot_job[PivotNext].stop));
    $display("part 1: A's pilots in %0d and its result write %0d cycles after the doorbell",
             victim_pilots, victim_write);
    check(pivot_job[PivotVictim].iterations >= 2, "part 1: A has fewer than two pivot tests");
    pivot_sweep(1'b0, PivotByAbort, victim_pilots, victim_write + 8,
                victim_write - PivotKillMargin, 1'b1, "part 1");
    pivot_sweep(1'b0, PivotByLimit, victim_pilots, victim_write + 8,
                victim_write - PivotKillMargin, 1'b1, "part 1");
  end

  // PART 2
  if (part != 1) begin
    pivot_submit(1'b1);
    collect_errors();
    pivot_first_pilots = pivot_pilots_in(PivotLong);
    victim_pilots = pivot_pilots_in(PivotVictim);
    long_write = pivot_result_write(PivotLong);
    victim_write = pivot_result_write(PivotVictim);
    $display("part 2: E %s with %0d atoms, A %s after %0d iterations", stop_name(
             pivot_job[PivotLong].stop), pivot_job[PivotLong].support, stop_name(
             pivot_job[PivotVictim].stop), pivot_job[PivotVictim].iterations);
    $display("part 2: A's pilots in %0d, E's result write %0d, A's result write %0d %s",
             victim_pilots, long_write, victim_write, "cycles after the doorbell");
    check(pivot_job[PivotLong].stop == StopKReached && pivot_job[PivotLong].support == Cfg.k_max,
          "part 2: E does not run to K_MAX");
    check(victim_pilots < long_write && long_write < victim_write,
          "part 2: calibration events out of order");

    if (full) begin
      pivot_find_start(victim_pilots, long_write - 64, first);
      first = first - 16;
      last  = victim_write + 8;
    end else begin
      first = long_write - PivotServedBefore;
      last  = long_write + PivotServedAfter;
    end
    void'($value$plusargs("PIVOT_FIRST=%d", first));
    void'($value$plusargs("PIVOT_LAST=%d", last));
    pivot_sweep(1'b1, PivotByAbort, first, last, victim_write - PivotKillMargin, 1'b0, "part 2");
    pivot_long_limit_sweep(full);
  end
  drain_check();
endtask
