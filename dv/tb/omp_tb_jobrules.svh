// AXI PORT MONITOR
// Started after the first reset of every run, and the descriptor reads are tallied at its
// end. Sampled at the falling edge, where every valid and ready holds the value that the next
// rising edge takes.
localparam int unsigned MaxWritesOpen = 4;

int unsigned writes_open;
int unsigned most_writes_open;
bit readies_up;  // RREADY seen high since the last reset

typedef struct {
  bit              write;
  logic [3:0]      id;
  longint unsigned addr;
  int unsigned     beats;
} burst_t;

burst_t bursts[$];  // every AR and AW, oldest first
int unsigned descriptor_reads[RingEntries];
bit port_monitor_on;
longint unsigned monitor_sq_base = SqBase;

task port_monitor();
  if (port_monitor_on) return;
  port_monitor_on = 1'b1;
  writes_open = 0;
  most_writes_open = 0;
  foreach (descriptor_reads[i]) descriptor_reads[i] = 0;
  fork
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        writes_open = 0;
        readies_up = 1'b0;
        foreach (descriptor_reads[i]) descriptor_reads[i] = 0;
        continue;
      end

      // the engine leaves reset a few edges after rst_ni, so BREADY is judged from RREADY
      if (axi_req.r_ready) readies_up = 1'b1;
      if (readies_up && !axi_req.b_ready) fail("BREADY low out of reset");
      if (!readies_up && axi_req.b_ready) fail("BREADY high before RREADY after reset");
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        note_read(axi_req.ar);
        bursts.push_back('{1'b0, axi_req.ar.id, longint'(axi_req.ar.addr), int'(axi_req.ar.len) + 1});
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        writes_open++;
        bursts.push_back('{1'b1, axi_req.aw.id, longint'(axi_req.aw.addr), int'(axi_req.aw.len) + 1});
      end
      if (axi_rsp.b_valid && axi_req.b_ready && writes_open > 0) writes_open--;
      if (writes_open > most_writes_open) most_writes_open = writes_open;
      if (writes_open > MaxWritesOpen)
        fail($sformatf("%0d write bursts outstanding, at most %0d allowed", writes_open,
                       MaxWritesOpen));
    end
  join_none
endtask

function void note_read(axi_ax_t ar);
  longint unsigned addr;
  bit in_ring;
  addr = longint'(ar.addr);
  in_ring = addr >= monitor_sq_base && addr < monitor_sq_base + RingEntries * DescBytes;
  if (in_ring) begin
    if (ar.id != AxiIdDesc || ar.len != DescBeats - 1 || addr % DescBytes != 0)
      fail($sformatf("descriptor read at 0x%0h: id %0d len %0d, expected id %0d, 4 beats", addr,
                     ar.id, ar.len, AxiIdDesc));
    else descriptor_reads[(addr-monitor_sq_base)/DescBytes]++;
  end else if (ar.id == AxiIdDesc) begin
    fail($sformatf("read with the descriptor ID outside the submission ring at 0x%0h", addr));
  end
endfunction

// An existing test, named by +INNER, runs under the port monitor.
task test_monitored();
  string inner;
  if (!$value$plusargs("INNER=%s", inner)) inner = "random";
  port_monitor();
  case (inner)
    "random": test_random();
    "back_to_back": test_back_to_back();
    "backpressure": test_backpressure();
    "axi_error_matrix": test_axi_error_matrix();
    "burst_write_errors": test_burst_write_errors();
    "result_write_splits": test_result_write_splits();
    "reset_traffic": test_reset_traffic();
    "fuzz": test_fuzz();
    default: fail($sformatf("test %s is not run under the port monitor", inner));
  endcase
endtask

// Every ring index was read once for every time it was submitted since reset.
task check_descriptor_reads(string what);
  int unsigned expected;
  int unsigned wrong = 0;
  for (int unsigned i = 0; i < RingEntries; i++) begin
    expected = submitted / RingEntries + (i < submitted % RingEntries);
    if (descriptor_reads[i] != expected) begin
      if (wrong < 4)
        fail($sformatf("%s: ring index %0d read %0d times, submitted %0d times", what, i,
                       descriptor_reads[i], expected));
      wrong++;
    end
  end
  check(wrong == 0, $sformatf("%s: every descriptor read exactly once", what));
endtask

// COMPLETION ENTRY OF A JOB THAT NEVER FINISHED
// Status, tag (zero after a failed descriptor read), stop NONE and zero counts.
task check_dead_entry(job_t job, int unsigned status, bit tag_zero, string what);
  logic [127:0] entry;
  entry = u_mem.read128(cq_entry(job.pos));
  check_eq(entry[79:72], status, {what, ": completion status"});
  check_eq(entry[31:0], tag_zero ? 0 : job.tag, {what, ": completion tag"});
  check_eq(entry[83:80], 0, {what, ": completion stop reason"});
  check_eq(entry[111:104], 0, {what, ": completion support size"});
  check_eq(entry[119:112], 0, {what, ": completion iteration count"});
  check_eq(entry[127:120], 0, {what, ": completion rejection count"});
  check_eq({entry[94:84], entry[71:64]}, 0, {what, ": completion reserved bits"});
  check_eq(entry[103:96], job.pos % 256, {what, ": completion ring index"});
endtask

// Result writes of a job end, with their B responses, before its completion entry is written.
task check_write_order(job_t job, string what);
  longint unsigned result_done;
  longint unsigned entry_write;
  result_done = last_event(AxiEventB, job.result_addr, result_end(job));
  entry_write = first_event(AxiEventAw, cq_entry(job.pos), cq_entry(job.pos) + 15);
  check(entry_write != 0, {what, ": completion entry never written"});
  if (result_done != 0)
    check(entry_write > result_done, $sformatf(
          "%s: completion AW at %0d before the result's last B at %0d", what, entry_write,
          result_done));
endtask

// Takes the oldest job off the books without reading its entry, for writes whose bytes the
// memory model does not keep.
task skip_oldest_job();
  void'(jobs.pop_front());
  next_sequence++;
  cq_head = (cq_head + 1) % 512;
  completed++;
  completions_ok++;
  u_apb.write(RegCqHead, cq_head);
  u_apb.write(RegIrqStatus, IrqCompletion);
endtask

// DEAD JOBS
// Every outcome that ends a job before its result: the completion entry and nothing else.
task dead_case(int unsigned kind, int unsigned beat, string what);
  job_t victim;
  longint unsigned low;
  longint unsigned aborted_at;
  longint unsigned seen;
  int unsigned status;
  int unsigned axi_errors;
  int unsigned aborts;
  int unsigned watchdogs;
  logic [1:0] resp;
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  resp = beat % 2 ? RespDecerr : RespSlverr;
  axi_errors = 0;
  aborts = 0;
  watchdogs = 0;
  // kind 3 kills the long job itself, and kind 4 puts a short job first to stay below the limit
  submit_healthy(0, kind == 4 ? 2 : long_k);
  victim = jobs[$];
  submit_healthy(1, 3);
  if (kind != 3) victim = jobs[$];
  case (kind)
    0: begin
      low = sq_entry(victim.pos) + 16 * longint'(beat);
      u_mem.add_error_range(low, low + 15, resp, 1'b1, 1'b0, 1);
      status = StatusDescReadErr;
      expect_fault(victim.pos, status, ErrSrcDescRead, 1'b0);
      axi_errors = 1;
    end
    1: begin
      low = victim.pilot_addr + 16 * longint'(beat);
      u_mem.add_error_range(low, low + 15, resp, 1'b1, 1'b0, 1);
      status = StatusPilotReadErr;
      expect_fault(victim.pos, status, ErrSrcPilotRead);
      axi_errors = 1;
    end
    2, 3: begin
      status = StatusAborted;
      expect_fault(victim.pos, status, ErrSrcAbort);
      aborts = 1;
    end
    default: begin
      u_mem.add_delay_range(victim.pilot_addr, pilot_end(victim), 30_000, 1'b1, 1'b0);
      status = StatusWatchdog;
      expect_fault(victim.pos, status, ErrSrcWatchdog);
      watchdogs = 1;
    end
  endcase
  submit_healthy(1, 2);
  doorbell();

  // the prefetched job once its pilots are in, the running job well into its run
  if (kind == 2 || kind == 3) begin
    wait_event(AxiEventRLast, victim.pilot_addr, pilot_end(victim), seen, what);
    wait_cycles(kind == 2 ? 50 : 1500);
    abort_pos(victim.pos, aborted_at);
  end
  collect_errors();

  check_dead_entry(victim, status, kind == 0, what);
  check_result_untouched(victim);
  check_error_irq(1'b1, what);
  check_counters(3, 1, axi_errors, watchdogs, aborts, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();
endtask

// EXOKAY on one transfer of a lone job. The memory model keeps no bytes of a write that it
// answers with anything but OKAY, so a write case checks the counters and the log only.
task exokay_case(int unsigned fault, string what);
  job_t job;
  logic [31:0] tail;
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  submit_healthy(1, 3);
  job = jobs[$];
  case (fault)
    FaultDesc:
    u_mem.add_error_range(sq_entry(job.pos), sq_entry(job.pos) + DescBytes - 1, RespExokay, 1'b1,
                          1'b0, 1);
    FaultPilot:
    u_mem.add_error_range(job.pilot_addr, pilot_end(job), RespExokay, 1'b1, 1'b0, 1);
    FaultResult: begin
      u_mem.add_error_range(job.result_addr, result_end(job), RespExokay, 1'b0, 1'b1, 1);
      jobs[$].result_in_range = 1'b0;
    end
    default:
    u_mem.add_error_range(cq_entry(job.pos), cq_entry(job.pos) + 15, RespExokay, 1'b0, 1'b1, 1);
  endcase
  doorbell();
  if (fault == FaultCompletion) begin
    wait_register(RegCqTail, (cq_head + 1) % 512, 32'h1FF, what);
    skip_oldest_job();
  end else begin
    collect_errors();
  end
  check_error_irq(1'b0, what);
  check_counters(1, 0, 0, 0, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
endtask

task test_dead_entries();
  error_setup(20, 60, 10);
  port_monitor();
  for (int beat = 0; beat < DescBeats; beat++)
  dead_case(0, beat, $sformatf("descriptor read error on beat %0d", beat));
  dead_case(1, 0, "pilot read error on the first beat");
  dead_case(1, 3, "pilot read error on the last beat");
  dead_case(2, 0, "abort of the prefetched job");
  dead_case(3, 0, "abort of the running job");
  u_apb.write(RegWatchdogLimit, 4000);
  dead_case(4, 0, "watchdog with the pilots outstanding");
  u_apb.write(RegWatchdogLimit, 0);
  exokay_case(FaultDesc, "EXOKAY on a descriptor read");
  exokay_case(FaultPilot, "EXOKAY on a pilot read");
  exokay_case(FaultResult, "EXOKAY on a result write");
  exokay_case(FaultCompletion, "EXOKAY on a completion write");
  check_descriptor_reads("dead entries");
  drain_check();
endtask

// WATCHDOG DURING THE RESULT WRITE
// A lone job is timed with a fixed read latency. The same job then runs with its result's
// B response held back and the limit past its clean run, so the count can only expire
// while the result write waits for its B.
task test_watchdog_result_write();
  logic [31:0] pilots[];
  logic [127:0] header;
  job_t clean;
  job_t slow;
  longint unsigned rung;
  longint unsigned clean_b;
  longint unsigned slow_aw;
  longint unsigned slow_b;
  longint unsigned entry_aw;
  int unsigned limit;
  int unsigned k;
  string what;
  what = "watchdog in the result write";
  error_setup(12, 12, 0);
  port_monitor();
  k = min2(12, Cfg.k_max);
  make_pilots(0, 4, 0.6, 0.02, pilots);

  u_mem.clear_events();
  submit_job(0, k, 32'h0, pilots);
  clean = jobs[$];
  rung = u_mem.cycle;
  doorbell();
  collect_errors();
  clean_b = last_event(AxiEventB, clean.result_addr, result_end(clean)) - rung;
  check(clean.status == StatusOk && clean.support > 1, {what, ": calibration job must run"});
  limit = clean_b + 1500;
  $display("%s: clean result B %0d cycles after the doorbell, limit %0d", what, clean_b, limit);

  snap_counters();
  u_mem.clear_events();
  u_apb.write(RegWatchdogLimit, limit);
  submit_job(0, k, 32'h0, pilots);
  slow = jobs[$];
  u_mem.add_delay_range(slow.result_addr, result_end(slow), 40_000, 1'b0, 1'b1);
  jobs[$].status = StatusWatchdog;
  jobs[$].result_error = 1'b1;
  jobs[$].log_source = ErrSrcWatchdog;
  submit_healthy(1, 2);
  doorbell();
  collect_errors();

  slow_aw = first_event(AxiEventAw, slow.result_addr, result_end(slow));
  slow_b = last_event(AxiEventB, slow.result_addr, result_end(slow));
  entry_aw = first_event(AxiEventAw, cq_entry(slow.pos), cq_entry(slow.pos) + 15);
  check(slow_aw != 0 && slow_b > slow_aw + 30_000, {what, ": the result B was not held"});
  check(entry_aw > slow_b, {what, ": completion written before the result's B"});

  // header as far as the specification fixes it
  header = u_mem.read128(slow.result_addr);
  check_eq(header[31:0], slow.tag, {what, ": result tag"});
  check(header[39:32] inside {StatusOk, StatusWatchdog}, $sformatf(
        "%s: result header status 0x%02h, expected OK or WATCHDOG", what, header[39:32]));
  check_eq(header[43:40], slow.stop, {what, ": result stop reason"});
  check_eq(header[55:48], slow.support, {what, ": result support"});
  check_eq(header[63:56], slow.iterations, {what, ": result iterations"});
  check_eq(header[95:64], slow.energy, {what, ": result final energy"});
  check_eq(header[103:96], slow.rejects, {what, ": result rejections"});

  check_admission(slow_b, slow.pos, what);
  check_error_irq(1'b1, what);
  check_counters(2, 1, 0, 1, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_delay_ranges();
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

// COMPLETION TAIL AGAINST THE ENTRY'S B RESPONSE
// CQ_TAIL, CQ_SEQUENCE and IRQ_STATUS.COMPLETION must not move while the first entry's B
// is held back. Reads are judged only when the B had not arrived by the end of the read.
task test_completion_b_held();
  job_t first;
  job_t done[$];
  longint unsigned seen;
  logic [31:0] value;
  int unsigned judged;
  int unsigned tail0;
  string what;
  what = "completion B held";
  error_setup(10, 40, 10);
  port_monitor();
  u_mem.b_latency_max = 60;

  for (int round = 0; round < 4; round++) begin
    snap_counters();
    u_mem.clear_events();
    tail0 = cq_head;
    submit_healthy(1, 1 + round);
    first = jobs[$];
    u_mem.add_delay_range(cq_entry(first.pos), cq_entry(first.pos) + 15, 5000, 1'b0, 1'b1);
    submit_healthy(1, 2);
    submit_healthy(0, 2);
    u_apb.write(RegIrqStatus, IrqCompletion);
    doorbell();
    wait_event(AxiEventAw, cq_entry(first.pos), cq_entry(first.pos) + 15, seen, what);
    judged = 0;
    while (first_event(AxiEventB, cq_entry(first.pos), cq_entry(first.pos) + 15) == 0) begin
      logic [31:0] tail;
      logic [31:0] sequence_now;
      logic [31:0] irq_status;
      u_apb.peek(RegCqTail, tail);
      u_apb.peek(RegCqSequence, sequence_now);
      u_apb.peek(RegIrqStatus, irq_status);
      if (first_event(AxiEventB, cq_entry(first.pos), cq_entry(first.pos) + 15) != 0) break;
      check_eq(tail & 32'h1FF, tail0, {what, ": CQ_TAIL before the entry's B"});
      check_eq(sequence_now, next_sequence, {what, ": CQ_SEQUENCE before the entry's B"});
      check_eq(irq_status[0], 0, {what, ": IRQ_STATUS.COMPLETION before the entry's B"});
      judged++;
      wait_cycles(40);
    end
    check(judged > 20, $sformatf("%s: only %0d reads while the B was held", what, judged));
    done = jobs;
    collect_errors();
    foreach (done[i]) check_write_order(done[i], $sformatf("%s, job %0d", what, done[i].pos));
    check_counters(3, 0, 0, 0, 0, 0, 0, 0, what);
    u_mem.clear_delay_ranges();
  end
  $display("%s: at most %0d write bursts outstanding", what, most_writes_open);
  check_descriptor_reads(what);
  drain_check();
endtask

// WRITES UNDER SLOW B RESPONSES
// Results placed across 4 KiB and completions whose B comes late, so writes pile up.
task test_write_pileup();
  job_t done[$];
  error_setup(10, 30, 0);
  port_monitor();
  u_mem.b_latency_max = 400;
  u_mem.clear_events();
  for (int j = 0; j < 24; j++) begin
    logic [31:0] pilots[];
    logic [8:0][31:0] desc;
    longint unsigned result_addr;
    make_pilots(1, 1, 0.6, 0.0, pilots);
    result_addr = ResultBase + longint'(j) * 64'h2000 + 64'h1000 - 16 * longint'(1 + j % 2);
    desc = make_desc($urandom, slot_m[1], slot_n[1], 1 + j % 3, 1, slot_id[1],
                     pilot_buffer(sq_tail), result_addr, 32'h0);
    submit_desc(desc, pilots);
  end
  done = jobs;
  doorbell();
  collect_errors();
  foreach (done[i]) check_write_order(done[i], $sformatf("write pile-up, job %0d", done[i].pos));
  $display("write pile-up: at most %0d write bursts outstanding", most_writes_open);
  check(most_writes_open >= 2, "write pile-up: writes never overlapped");
  check_descriptor_reads("write pile-up");
  drain_check();
endtask

// CONSUMED JOBS WITHOUT A COMPLETION
// The first job's result B is held, so no completion can be written. Seven jobs behind it
// lose their pilots, and each failure makes the next descriptor read due. With eight jobs
// short of a completion no ninth may be consumed.
task test_consumed_limit();
  job_t blocker;
  job_t victims[$];
  logic [31:0] head;
  logic [31:0] tail;
  logic [31:0] tail_after;
  longint unsigned seen;
  int unsigned most;
  string what;
  what = "consumed limit";
  error_setup(20, 60, 10);
  port_monitor();
  snap_counters();
  u_mem.clear_events();

  submit_healthy(0, 4);
  blocker = jobs[$];
  u_mem.add_delay_range(blocker.result_addr, result_end(blocker), 8000, 1'b0, 1'b1);
  for (int j = 0; j < 7; j++) begin
    submit_healthy(1, 2);
    u_mem.add_error_range(jobs[$].pilot_addr, jobs[$].pilot_addr + 15, RespSlverr, 1'b1, 1'b0, 1);
    expect_fault(jobs[$].pos, StatusPilotReadErr, ErrSrcPilotRead);
    victims.push_back(jobs[$]);
  end
  for (int j = 0; j < 3; j++) submit_healthy(j % 2, 2);
  doorbell();

  // wait until the blocker's result write has begun, then watch the ring
  wait_event(AxiEventAw, blocker.result_addr, result_end(blocker), seen, what);
  most = 0;
  while (first_event(AxiEventB, blocker.result_addr, result_end(blocker)) == 0) begin
    u_apb.peek(RegCqTail, tail);
    u_apb.peek(RegSqHead, head);
    u_apb.peek(RegCqTail, tail_after);
    if (tail == tail_after && tail[8:0] == blocker.pos) begin
      if (((head - tail) & 32'h1FF) > most) most = (head - tail) & 32'h1FF;
      if (((head - tail) & 32'h1FF) > 8)
        fail($sformatf("%s: %0d jobs consumed without a completion", what, (head - tail) & 32'h1FF
                       ));
    end
    wait_cycles(100);
  end
  $display("%s: at most %0d consumed jobs without a completion", what, most);
  check_eq(most, 8, {what, ": consumed jobs short of a completion while the first is held"});
  collect_errors();
  foreach (victims[i]) begin
    // after the last victim eight jobs lack a completion, so no read is due
    if (i + 1 < victims.size())
      check_admission(job_last_response(victims[i], 1'b0), victims[i].pos, $sformatf(
                      "%s, victim %0d", what, i));
    check_dead_entry(victims[i], StatusPilotReadErr, 1'b0, $sformatf("%s, victim %0d", what, i));
  end
  check_error_irq(1'b1, what);
  check_counters(11, 7, 7, 0, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_delay_ranges();
  u_mem.clear_error_ranges();
  check_descriptor_reads(what);
  drain_check();
endtask

// DESCRIPTOR FIELDS PAST THEIR WIDTHS
// Values that a narrow field would wrap into a legal descriptor, and limits met exactly.
task test_desc_widths();
  logic [8:0][31:0] base;
  logic [8:0][31:0] desc;
  int unsigned m0;
  int unsigned n0;
  logic [31:0] pilots[];
  u_mem.configure(2, 20, 10);
  host_init();
  port_monitor();
  m0 = 20;
  n0 = 12;
  load_random_dictionary(0, m0, n0);
  load_random_dictionary(1, 16, 40);
  base = make_desc(32'h0, m0, n0, 3, 0, slot_id[0], pilot_buffer(0), result_buffer(0), 32'h0);

  // M, N and K with a high bit set over a legal value
  for (int b = 9; b < 16; b++) begin
    desc = fresh(base);
    desc[1][15:0] = m0 | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("M with bit %0d set", b));
  end
  for (int b = 11; b < 16; b++) begin
    desc = fresh(base);
    desc[1][31:16] = n0 | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("N with bit %0d set", b));
  end
  for (int b = 6; b < 8; b++) begin
    desc = fresh(base);
    desc[2][7:0] = 3 | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("K with bit %0d set", b));
  end
  for (int b = 10; b < 31; b++) begin
    desc = fresh(base);
    desc[2][b] = 1'b1;
    submit_case(desc, StatusDescInvalid, $sformatf("reserved bit %0d", b));
  end
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();

  // addresses
  for (int b = 0; b < 4; b++) begin
    desc = fresh(base);
    desc[4] = desc[4] | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("pilot address bit %0d", b));
    desc = fresh(base);
    desc[6] = desc[6] | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("result address bit %0d", b));
  end
  for (int b = 16; b < 32; b++) begin
    desc = fresh(base);
    desc[7] = desc[7] | (1 << b);
    submit_case(desc, StatusDescInvalid, $sformatf("result address bit %0d", b + 32));
  end
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();

  // limits met exactly
  desc = fresh(base);
  desc[2][7:0] = n0;
  submit_case(desc, StatusOk, "K equal to N");
  desc = fresh(base);
  desc[2][7:0] = n0 + 1;
  submit_case(desc, StatusDescInvalid, "K one above N");
  desc = fresh(base);
  desc[1] = {16'(40), 16'(16)};
  desc[2] = {23'd0, 1'b1, 8'd16};
  desc[3] = slot_id[1];
  submit_case(desc, StatusOk, "K equal to M");
  desc = fresh(base);
  desc[1] = {16'(40), 16'(16)};
  desc[2] = {23'd0, 1'b1, 8'd17};
  desc[3] = slot_id[1];
  submit_case(desc, StatusDescInvalid, "K one above M");
  desc = fresh(base);
  desc[1] = {16'(Cfg.n_max), 16'(SlotEntries / Cfg.n_max)};
  submit_case(desc, StatusDictMismatch, "M times N_MAX at the slot size");
  desc = fresh(base);
  desc[1] = {16'(SlotEntries / Cfg.m_max), 16'(Cfg.m_max)};
  submit_case(desc, StatusDictMismatch, "M_MAX times N at the slot size");
  desc = fresh(base);
  desc[1] = {16'(1017), 16'(129)};
  submit_case(desc, StatusDescInvalid, "M 129, N 1017, above the slot size");
  desc = fresh(base);
  desc[1] = {16'(515), 16'(255)};
  submit_case(desc, StatusDescInvalid, "M 255, N 515, above the slot size");
  desc = fresh(base);
  desc[8] = 32'h7F7F_FFFF;
  submit_case(desc, StatusOk, "largest finite threshold");
  desc = fresh(base);
  desc[8] = 32'h807F_FFFF;
  submit_case(desc, StatusDescInvalid, "largest negative subnormal threshold");
  desc = fresh(base);
  desc[5] = 32'h0000_FFFF;
  desc[4] = 32'hFFFF_F000;
  submit_case(desc, StatusOk, "pilot address in the top 4 KiB below 2^48");
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();
  check_descriptor_reads("descriptor widths");
  drain_check();
endtask

// ABORTS OF JOBS NOT YET RUNNING
// An index that is in the ring but not fetched names no live job. A job whose descriptor
// read is still outstanding is live and ends ABORTED with its own tag.
task test_abort_early();
  job_t first;
  job_t victim;
  longint unsigned issued;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  string what;
  error_setup(20, 40, 0);
  port_monitor();

  what = "abort of an unfetched entry";
  $display("case: %s", what);
  snap_counters();
  u_apb.write(RegCtrl, 0);
  submit_healthy(1, 2);
  first = jobs[$];
  submit_healthy(0, 2);
  doorbell();
  wait_cycles(200);
  u_apb.read_check(RegSqHead, first.pos, 32'h1FF, {what, ": SQ_HEAD with ENABLE clear"});
  abort_pos(first.pos, aborted_at);
  abort_pos(first.pos + 1, aborted_at);
  wait_cycles(20);
  u_apb.write(RegCtrl, 1);
  collect_errors();
  check_error_irq(1'b0, what);
  check_counters(2, 0, 0, 0, 0, 2, 0, 0, what);
  expect_job_log_empty(what);

  for (int round = 0; round < 2; round++) begin
    what = round == 0 ? "abort during a lone descriptor read" :
        "abort during the descriptor read behind a running job";
    $display("case: %s", what);
    snap_counters();
    u_mem.clear_events();
    if (round == 1) submit_healthy(0, long_k);
    submit_healthy(1, 3);
    victim = jobs[$];
    u_mem.add_delay_range(sq_entry(victim.pos), sq_entry(victim.pos) + DescBytes - 1, 400, 1'b1,
                          1'b0);
    expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
    submit_healthy(1, 2);
    doorbell();
    wait_event(AxiEventAr, sq_entry(victim.pos), sq_entry(victim.pos), issued, what);
    wait_cycles(10);
    abort_pos(victim.pos, aborted_at);
    collect_errors();
    failed_at = job_last_response(victim, 1'b0);
    check(failed_at > aborted_at, {what, ": descriptor arrived before the abort"});
    check_admission(failed_at, victim.pos, what);
    check_dead_entry(victim, StatusAborted, 1'b0, what);
    check_result_untouched(victim);
    check_error_irq(1'b1, what);
    check_counters(2 + round, 1, 0, 0, 1, 0, 0, 0, what);
    expect_job_log_empty(what);
    u_mem.clear_delay_ranges();
  end
  check_descriptor_reads("early aborts");
  drain_check();
endtask

// ENABLE CLEARED WHILE JOBS ARE QUEUED
// Descriptor reads stop once the write has taken effect, fetched jobs complete, and setting
// ENABLE again fetches the rest, each entry once.
task test_enable_toggle();
  longint unsigned cleared_at;
  longint unsigned late;
  logic [31:0] head;
  logic [31:0] head_later;
  // AR ready never withheld, so every descriptor AR is taken in the cycle it is raised
  error_setup(20, 60, 0);
  port_monitor();
  for (int round = 0; round < 6; round++) begin
    string what;
    what = $sformatf("ENABLE cleared, round %0d", round);
    u_mem.clear_events();
    for (int j = 0; j < 10; j++) begin
      if (j % 3 == 2) submit_refused_job(1);
      else submit_healthy(j % 2, 1 + j % 3);
    end
    doorbell();
    wait_cycles(round * 150);
    u_apb.write(RegCtrl, 0);
    cleared_at = u_mem.cycle;
    wait_cycles(4000);
    u_apb.peek(RegSqHead, head);
    late = first_event(AxiEventAr, SqBase, SqBase + RingEntries * DescBytes - 1, cleared_at + 2);
    check(late == 0, $sformatf("%s: descriptor read %0d cycles after the ENABLE write", what,
                               late - cleared_at));
    collect_until(((sq_tail - head) & 32'h1FF));
    wait_cycles(1000);
    u_apb.peek(RegSqHead, head_later);
    check_eq(head_later, head, {what, ": SQ_HEAD moved with ENABLE clear"});
    u_apb.read_check(RegStatus, 0, 32'h1, {what, ": STATUS.BUSY with only unfetched entries"});
    u_apb.write(RegCtrl, 1);
    collect_all();
  end
  check_descriptor_reads("ENABLE toggle");
  drain_check();
endtask

// DOORBELL WRITTEN AGAIN
// Every doorbell is written three times back to back while the fetcher runs, over more than
// two laps of mostly fast-failing descriptors. No entry may be read twice or lost.
task test_doorbell_repeat();
  u_mem.configure(1, 6, 0);
  u_apb.set_gaps(0, 0);
  host_init();
  port_monitor();
  load_random_dictionary(0, 8, Cfg.lanes);
  while (submitted < 2 * RingEntries + 40) begin
    int unsigned batch;
    batch = rand_range(1, 6);
    for (int j = 0; j < batch; j++) begin
      if (chance(15)) begin
        logic [31:0] pilots[];
        make_pilots(0, 1, 0.5, 0.0, pilots);
        submit_job(0, 1, 32'h0, pilots);
      end else begin
        submit_refused_job(0);
      end
    end
    doorbell();
    doorbell();
    doorbell();
    collect_until(rand_range(0, 8));
  end
  collect_all();
  check_descriptor_reads("doorbell repeats");
  drain_check();
endtask

// INTERRUPT-DRIVEN HOST
// The host sleeps on irq_o and clears COMPLETION before it reads CQ_TAIL, with transfers
// back to back. Every completion after the clear must raise irq_o again.
task test_irq_host();
  logic [31:0] tail;
  logic [31:0] value;
  longint unsigned asleep;
  int unsigned wakeups;
  u_mem.configure(1, 6, 0);
  u_apb.set_gaps(0, 0);
  host_init(1'b0);
  u_apb.write(RegIrqEnable, IrqCompletion);
  u_apb.write(RegCtrl, 1);
  port_monitor();
  load_random_dictionary(0, 8, Cfg.lanes);
  wakeups = 0;
  for (int round = 0; round < 40; round++) begin
    int unsigned batch;
    batch = rand_range(1, 5);
    for (int j = 0; j < batch; j++) submit_refused_job(0);
    doorbell();
    while (submitted != completed) begin
      asleep = cycle;
      while (!irq && cycle - asleep < 20_000) wait_cycles(1);
      if (!irq) begin
        u_apb.peek(RegCqTail, tail);
        fail($sformatf("irq_o low for 20,000 cycles with CQ_TAIL %0d and %0d entries taken",
                       tail & 32'h1FF, cq_head));
        finish_test();
      end
      wakeups++;
      wait_cycles(rand_range(0, 3));
      u_apb.write(RegIrqStatus, IrqCompletion);
      u_apb.peek(RegCqTail, tail);
      while (cq_head != (tail & 32'h1FF)) begin
        check_completion(u_mem.read128(cq_entry(cq_head)), jobs.pop_front());
        completions_error++;
        cq_head = (cq_head + 1) % 512;
        completed++;
      end
      u_apb.write(RegCqHead, cq_head);
    end
  end
  $display("irq host: %0d jobs, %0d wakeups", submitted, wakeups);
  u_apb.read(RegIrqStatus, value);
  if (value[0]) u_apb.write(RegIrqStatus, IrqCompletion);
  wait_cycles(2);
  check(!irq, "irq_o high after the last COMPLETION was cleared");
  drain_check();
endtask

// KILL RACES
// One job on slot 1 whose pilot read is either held back past a short watchdog limit or
// answered with SLVERR. An abort is placed `offset` cycles after the pilot AR, and the
// offset where the outcome changes is found by bisection, so the rounds next to it meet the
// expiry or the retirement in or near one cycle. Every round must be one of the two
// outcomes with its own counters and log, never a mix.
localparam int unsigned RaceWatchdog = 0;
localparam int unsigned RaceReadError = 1;

// Resumes at the falling edge of cycle `when`, so a transfer posted now has its setup
// phase in cycle `when` + 1.
task at_cycle(longint unsigned when);
  @(negedge clk);
  while (u_mem.cycle < when) @(negedge clk);
endtask

task race_round(int unsigned kind, int unsigned offset, ref logic [31:0] pilots[],
                output bit aborted);
  job_t victim;
  longint unsigned issued;
  longint unsigned aborted_at;
  logic [31:0] status_word;
  logic [31:0] watchdogs;
  bit found;
  logic [31:0] entry0;
  logic [31:0] entry1;
  logic [31:0] entry2;
  string what;
  what = $sformatf("%s race, abort %0d cycles after the pilot AR",
                   kind == RaceWatchdog ? "watchdog" : "read error", offset);
  snap_counters();
  u_mem.clear_events();
  submit_job(1, 2, 32'h0, pilots);
  victim = jobs[$];
  if (kind == RaceWatchdog)
    u_mem.add_delay_range(victim.pilot_addr, pilot_end(victim), 3000, 1'b1, 1'b0);
  else u_mem.add_error_range(victim.pilot_addr, victim.pilot_addr + 15, RespSlverr, 1'b1, 1'b0, 1);
  doorbell();
  wait_event(AxiEventAr, victim.pilot_addr, pilot_end(victim), issued, what);
  at_cycle(issued + offset - 1);
  abort_pos(victim.pos, aborted_at);
  wait_entry(status_word);
  aborted = status_word[15:8] == StatusAborted;

  if (aborted) begin
    expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
  end else if (kind == RaceWatchdog) begin
    check_eq(status_word[15:8], StatusWatchdog, {what, ": status, ABORTED or WATCHDOG"});
    expect_fault(victim.pos, StatusWatchdog, ErrSrcWatchdog);
  end else begin
    check_eq(status_word[15:8], StatusPilotReadErr, {what, ": status, ABORTED or PILOT_READ_ERR"});
    expect_fault(victim.pos, StatusPilotReadErr, ErrSrcPilotRead);
  end
  collect_errors();
  check_dead_entry(victim, status_word[15:8], 1'b0, what);

  // a killed job's read error follows the abort in the log
  if (aborted && kind == RaceReadError)
    expect_job_log(ErrSrcPilotRead, StatusPilotReadErr, victim.pos, victim.tag, 1'b1, {
                   what, ", second entry"});

  // an expiry in the abort's own cycle may be logged and counted, but then both
  u_apb.peek(RegCntWatchdog, watchdogs);
  if (aborted && kind == RaceWatchdog && watchdogs != counter_start[5]) begin
    expect_job_log(ErrSrcWatchdog, StatusWatchdog, victim.pos, victim.tag, 1'b1, {
                   what, ", expiry entry"});
    check_counters(1, 1, 0, 1, 1, 0, 0, 0, what);
  end else begin
    check_counters(1, 1, kind == RaceReadError, !aborted && kind == RaceWatchdog, aborted,
                   !aborted, 0, 0, what);
  end
  check_error_irq(1'b1, what);
  expect_job_log_empty(what);
  u_mem.clear_delay_ranges();
  u_mem.clear_error_ranges();
  $display("%s: %s", what, status_name(status_word[15:8]));
endtask

task race_sweep(int unsigned kind, int unsigned low, int unsigned high, ref logic [31:0] pilots[]);
  bit aborted;
  int unsigned edge_offset;
  race_round(kind, low, pilots, aborted);
  check(aborted, $sformatf("race kind %0d: abort at %0d did not kill the job", kind, low));
  race_round(kind, high, pilots, aborted);
  check(!aborted, $sformatf("race kind %0d: abort at %0d still killed the job", kind, high));
  while (high - low > 1) begin
    int unsigned middle;
    middle = (low + high) / 2;
    race_round(kind, middle, pilots, aborted);
    if (aborted) low = middle;
    else high = middle;
  end
  edge_offset = high;
  for (int unsigned offset = edge_offset - 2; offset <= edge_offset + 2; offset++) begin
    race_round(kind, offset, pilots, aborted);
    check(aborted == (offset < edge_offset), $sformatf(
          "race kind %0d: abort at %0d gave %s, the edge was found at %0d", kind, offset,
          aborted ? "ABORTED" : "the other status", edge_offset));
  end
  $display("race kind %0d: last kill at offset %0d", kind, edge_offset - 1);
endtask

task test_kill_races();
  logic [31:0] pilots[];
  error_setup(30, 30, 0);
  u_apb.set_gaps(0, 0);
  u_mem.b_latency_max = 1;
  port_monitor();
  make_pilots(1, 2, 0.6, 0.02, pilots);
  u_apb.write(RegWatchdogLimit, 800);
  race_sweep(RaceWatchdog, 10, 2500, pilots);
  u_apb.write(RegWatchdogLimit, 0);
  race_sweep(RaceReadError, 3, 200, pilots);
  drain_check();
endtask

// INTERRUPT TIMING
// Lone one-iteration jobs with fixed memory timing repeat cycle for cycle, so a register
// read or write can be placed on any cycle counted from the completion entry's B response.
// A transfer posted at the falling edge of cycle n has its setup phase in n + 1, and a write
// then takes effect in n + 3.
longint unsigned completion_delay;  // doorbell write to the completion B

task timed_round(ref logic [31:0] pilots[], output longint unsigned predicted);
  submit_job(0, 1, 32'h0, pilots);
  doorbell();
  predicted = u_mem.cycle + completion_delay;
endtask

// Waits for the newest job's completion B and checks it came on its predicted cycle.
task check_b(longint unsigned predicted, string what);
  longint unsigned b;
  wait_event(AxiEventB, cq_entry(jobs[$].pos), cq_entry(jobs[$].pos) + 15, b, what);
  check_eq(b, predicted, {what, ": completion B on its predicted cycle"});
endtask

task late_check(longint unsigned when, string what);
  check(u_mem.cycle < when, $sformatf("%s: cycle %0d already passed", what, when));
endtask

task test_completion_irq_timing();
  logic [31:0] pilots[];
  logic [31:0] value;
  longint unsigned predicted;
  longint unsigned b;
  longint unsigned now;
  int tail_step;
  int irq_step;
  int irq_high;
  string what;
  u_mem.configure(8, 8, 0);
  u_mem.b_latency_max = 1;
  u_mem.keep_events = 1'b1;
  u_apb.set_gaps(0, 0);
  host_init();
  port_monitor();
  load_random_dictionary(0, 8, Cfg.lanes);
  make_pilots(0, 1, 0.6, 0.0, pilots);

  // calibration
  completion_delay = 0;
  u_mem.clear_events();
  timed_round(pilots, now);
  wait_event(AxiEventB, cq_entry(jobs[$].pos), cq_entry(jobs[$].pos) + 15, b, "completion B");
  completion_delay = b - now;
  $display("irq timing: completion B %0d cycles after the doorbell", completion_delay);
  collect_all();

  // first cycle in which CQ_TAIL reads the new value, then IRQ_STATUS.COMPLETION
  tail_step = -1;
  for (int step = 0; step < 16 && tail_step < 0; step++) begin
    u_mem.clear_events();
    timed_round(pilots, predicted);
    late_check(predicted + step, "CQ_TAIL probe");
    at_cycle(predicted + step);
    u_apb.peek(RegCqTail, value);
    check_b(predicted, "CQ_TAIL probe");
    if ((value & 32'h1FF) != cq_head) tail_step = step;
    collect_all();
  end
  irq_step = -1;
  for (int step = 0; step < 16 && irq_step < 0; step++) begin
    u_mem.clear_events();
    timed_round(pilots, predicted);
    at_cycle(predicted + step);
    u_apb.peek(RegIrqStatus, value);
    check_b(predicted, "COMPLETION probe");
    if (value[0]) irq_step = step;
    collect_all();
  end
  $display("irq timing: CQ_TAIL new from B + %0d, COMPLETION set from B + %0d", tail_step + 1,
           irq_step + 1);
  check(tail_step >= 0, "CQ_TAIL never moved within 16 cycles of the completion B");
  check_eq(irq_step, tail_step, "COMPLETION set in the cycle CQ_TAIL moves");

  // irq_o rises in the cycle after the bit is set
  u_mem.clear_events();
  timed_round(pilots, predicted);
  irq_high = -1;
  for (int step = 0; step < 20 && irq_high < 0; step++) begin
    at_cycle(predicted + step);
    if (irq) irq_high = step;
  end
  check_eq(irq_high, tail_step + 2, "irq_o rises in the cycle after COMPLETION is set");

  // irq_o falls in the cycle after a W1C takes effect
  at_cycle(u_mem.cycle + 4);
  now = u_mem.cycle;
  u_apb.write(RegIrqStatus, IrqCompletion);
  at_cycle(now + 3);
  check(irq, "irq_o low in the cycle the W1C takes effect");
  at_cycle(now + 4);
  check(!irq, "irq_o high in the cycle after the W1C took effect");
  collect_all();

  // W1C placed around the set: the bit survives a clear in its own cycle or earlier
  for (int step = tail_step - 5; step <= tail_step + 1; step++) begin
    bit expected;
    longint unsigned post;
    expected = step + 3 <= tail_step + 1;
    what = $sformatf("W1C taking effect at B + %0d, COMPLETION set at B + %0d", step + 3,
                     tail_step + 1);
    u_mem.clear_events();
    timed_round(pilots, predicted);
    post = longint'(predicted) + longint'(step);
    late_check(post, what);
    at_cycle(post);
    u_apb.write(RegIrqStatus, IrqCompletion);
    at_cycle(predicted + tail_step + 8);
    u_apb.peek(RegIrqStatus, value);
    check_b(predicted, what);
    check_eq(value[0], expected, {what, ": IRQ_STATUS.COMPLETION"});
    wait_cycles(2);
    check_eq(irq, expected, {what, ": irq_o"});
    collect_all();
  end
  drain_check();
endtask

// ABORTS OF DEAD JOBS
// Jobs that already failed wait behind a running job for their completions. They are not
// live, so aborts of them are ignored. ABORT carries the index in [7:0] and the rest of the
// word is ignored. A second abort of a killed job is ignored too.
task test_abort_dead();
  job_t running;
  job_t invalid;
  job_t pilot_fail;
  job_t victim;
  longint unsigned seen;
  string what;
  what = "aborts of dead jobs";
  error_setup(20, 60, 10);
  port_monitor();
  snap_counters();
  u_mem.clear_events();

  submit_healthy(0, long_k);
  running = jobs[$];
  submit_refused_job(1);
  invalid = jobs[$];
  jobs[$].log_source = ErrSrcDescCheck;
  submit_healthy(1, 2);
  pilot_fail = jobs[$];
  u_mem.add_error_range(pilot_fail.pilot_addr, pilot_fail.pilot_addr + 15, RespSlverr, 1'b1,
                        1'b0, 1);
  expect_fault(pilot_fail.pos, StatusPilotReadErr, ErrSrcPilotRead);
  submit_healthy(1, 3);
  victim = jobs[$];
  expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
  submit_healthy(0, 2);
  doorbell();

  wait_event(AxiEventRLast, victim.pilot_addr, pilot_end(victim), seen, what);
  wait_cycles(20);
  u_apb.write(RegAbort, 32'hFFFF_FF00 | (invalid.pos % 256));
  u_apb.write(RegAbort, 32'h0000_0100 | (pilot_fail.pos % 256));
  u_apb.write(RegAbort, 32'hA5A5_A500 | (victim.pos % 256));
  u_apb.write(RegAbort, victim.pos % 256);
  check(first_event(AxiEventAw, running.result_addr, result_end(running)) == 0, {
        what, ": the first job finished before the aborts, the case proves nothing"});
  collect_errors();

  check_dead_entry(pilot_fail, StatusPilotReadErr, 1'b0, what);
  check_dead_entry(victim, StatusAborted, 1'b0, what);
  check_error_irq(1'b1, what);
  check_counters(5, 3, 1, 0, 1, 3, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  drain_check();
endtask

// WATCHDOG LIMIT CHANGED UNDER A RUNNING COUNT
// The job waits for its held-back pilots. The limit is lowered below the count already run,
// raised before expiry, or set to zero before expiry.
task limit_case(int unsigned first_limit, int unsigned later_limit, int unsigned change_after,
                int unsigned pilot_delay, bit expires, string what);
  job_t job;
  longint unsigned issued;
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  u_apb.write(RegWatchdogLimit, first_limit);
  submit_healthy(1, 2);
  job = jobs[$];
  u_mem.add_delay_range(job.pilot_addr, pilot_end(job), pilot_delay, 1'b1, 1'b0);
  if (expires) expect_fault(job.pos, StatusWatchdog, ErrSrcWatchdog);
  submit_healthy(0, 2);
  doorbell();
  wait_event(AxiEventAr, job.pilot_addr, pilot_end(job), issued, what);
  at_cycle(issued + change_after);
  u_apb.write(RegWatchdogLimit, later_limit);
  collect_errors();
  if (expires) check_dead_entry(job, StatusWatchdog, 1'b0, what);
  check_error_irq(expires, what);
  check_counters(2, expires, 0, expires, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_delay_ranges();
  u_apb.write(RegWatchdogLimit, 0);
endtask

task test_watchdog_limit_change();
  error_setup(20, 40, 0);
  port_monitor();
  limit_case(1_000_000, 1000, 3000, 20_000, 1'b1, "limit lowered below the running count");
  limit_case(2000, 1_000_000, 500, 6000, 1'b0, "limit raised before expiry");
  limit_case(2000, 0, 500, 6000, 1'b0, "watchdog disabled before expiry");
  limit_case(2000, 2000, 500, 6000, 1'b1, "limit rewritten with its own value");
  drain_check();
endtask

// A refused job whose buffers lie apart from those of the ring index, so it can be queued
// while an older job with the same index still waits to be checked.
task submit_refused_apart(int unsigned slot);
  logic [8:0][31:0] desc;
  logic [31:0] pilots[];
  pilots = new[slot_m[slot]];
  foreach (pilots[i]) pilots[i] = 32'd0;
  desc = make_desc($urandom, slot_m[slot], slot_n[slot], 0, slot, slot_id[slot],
                   pilot_buffer(sq_tail) + 64'h0100_0000, result_buffer(sq_tail) + 64'h0100_0000,
                   32'h0);
  submit_desc(desc, pilots);
endtask

// RING LIMITS AWAY FROM ZERO
// Pointers are first moved to 300, so the full rings straddle the pointer wrap. The
// completion ring is then held full and handed back one entry at a time, with garbage in
// the unused pointer bits, while the submission ring is kept full behind it.
task test_ring_limits();
  logic [31:0] value;
  logic [31:0] pilots[];
  u_mem.configure(1, 8, 10);
  host_init();
  port_monitor();
  load_random_dictionary(0, 8, Cfg.lanes);
  while (submitted < 300) begin
    for (int j = 0; j < 50; j++) submit_refused_job(0);
    doorbell();
    collect_all();
  end

  // a full submission ring across the wrap
  u_apb.write(RegCtrl, 0);
  for (int j = 0; j < RingEntries; j++) begin
    if (j % 37 == 3) begin
      make_pilots(0, 1, 0.5, 0.0, pilots);
      submit_job(0, 1, 32'h0, pilots);
    end else begin
      submit_refused_job(0);
    end
  end
  u_apb.write(RegSqTail, 32'hFFFF_FE00 | sq_tail);
  u_apb.read_check(RegSqTail, sq_tail, 32'hFFFF_FFFF, "SQ_TAIL 256 ahead across the wrap");
  u_apb.write(RegSqTail, (sq_tail + 1) % 512, 1'b1);
  u_apb.read_check(RegSqTail, sq_tail, 32'hFFFF_FFFF, "SQ_TAIL after a write 257 ahead");
  u_apb.write(RegCtrl, 1);
  wait_register(RegCqTail, sq_tail, 32'h1FF, "256 completions across the wrap");

  // every completion place is taken, so nothing more is consumed
  u_apb.write(RegCqHead, (cq_head + 257) % 512, 1'b1);
  for (int j = 0; j < 40; j++) submit_refused_apart(0);
  doorbell();
  wait_cycles(3000);
  u_apb.read_check(RegSqHead, (cq_head + 256) % 512, 32'h1FF, "SQ_HEAD with the completion ring full");

  // one place at a time
  while (completed != submitted) begin
    logic [31:0] head;
    job_t job;
    int unsigned refill;
    u_apb.peek(RegCqTail, value);
    if ((value & 32'h1FF) == cq_head) begin
      wait_cycles(8);
      continue;
    end
    job = jobs.pop_front();
    check_completion(u_mem.read128(cq_entry(cq_head)), job);
    completions_error += job.status != StatusOk;
    completions_ok += job.status == StatusOk;
    cq_head = (cq_head + 1) % 512;
    completed++;
    u_apb.write(RegCqHead, {$urandom, 9'd0} | cq_head);
    u_apb.peek(RegSqHead, head);
    if (((head - cq_head) & 32'h1FF) > RingEntries)
      fail($sformatf("SQ_HEAD %0d is %0d past CQ_HEAD %0d", head & 32'h1FF,
                     (head - cq_head) & 32'h1FF, cq_head));
    else checks_passed++;
    refill = RingEntries - ((sq_tail - head) & 32'h1FF);
    if (submitted < 900 && refill > 0 && chance(30)) begin
      for (int j = 0; j < refill && j < 4; j++) submit_refused_apart(0);
      u_apb.write(RegSqTail, {$urandom, 9'd0} | sq_tail);
    end
  end
  u_apb.write(RegIrqStatus, IrqCompletion | IrqError);
  check_descriptor_reads("ring limits");
  drain_check();
endtask

// SQ_HEAD AGAINST THE DESCRIPTOR READ
// SQ_HEAD moves only when the descriptor read has ended, and STATUS.BUSY is set while it
// is outstanding, also when the read then fails on its last beat.
task test_head_timing();
  job_t job;
  longint unsigned issued;
  logic [31:0] head;
  logic [31:0] status;
  int unsigned judged;
  error_setup(20, 40, 0);
  port_monitor();
  for (int round = 0; round < 2; round++) begin
    string what;
    what = round == 0 ? "slow descriptor read" : "slow descriptor read that fails";
    snap_counters();
    u_mem.clear_events();
    submit_healthy(1, 2);
    job = jobs[$];
    u_mem.add_delay_range(sq_entry(job.pos), sq_entry(job.pos) + DescBytes - 1, 1500, 1'b1, 1'b0);
    if (round == 1) begin
      u_mem.add_error_range(sq_entry(job.pos) + 48, sq_entry(job.pos) + 63, RespDecerr, 1'b1,
                            1'b0, 1);
      expect_fault(job.pos, StatusDescReadErr, ErrSrcDescRead, 1'b0);
    end
    doorbell();
    wait_event(AxiEventAr, sq_entry(job.pos), sq_entry(job.pos), issued, what);
    judged = 0;
    while (1) begin
      u_apb.peek(RegSqHead, head);
      u_apb.peek(RegStatus, status);
      if (first_event(AxiEventRLast, sq_entry(job.pos), sq_entry(job.pos)) != 0) break;
      check_eq(head & 32'h1FF, job.pos, {what, ": SQ_HEAD before the read ended"});
      check_eq(status[0], 1, {what, ": STATUS.BUSY while the descriptor is read"});
      judged++;
      wait_cycles(30);
    end
    check(judged > 10, $sformatf("%s: only %0d reads during the descriptor read", what, judged));
    collect_errors();
    if (round == 1) check_dead_entry(job, StatusDescReadErr, 1'b1, what);
    check_counters(1, round, round, 0, 0, 0, 0, 0, what);
    check_error_irq(round, what);
    expect_job_log_empty(what);
    u_mem.clear_delay_ranges();
    u_mem.clear_error_ranges();
  end
  drain_check();
endtask

// TWO FAULTS IN ONE JOB'S WRITES
// A result write and the completion entry of the same job both fail. Then a result split
// at 4 KiB loses its header burst while its second burst's B is held past the watchdog, so
// the expiry is found first and the write error follows it.
task test_write_fault_pairs();
  logic [31:0] pilots[];
  job_t failed;
  job_t clean;
  longint unsigned boundary;
  longint unsigned rung;
  longint unsigned clean_b;
  int unsigned k;
  string what;
  error_setup(12, 12, 0);
  port_monitor();

  what = "result and completion writes of one job fail";
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  submit_healthy(1, 3);
  failed = jobs[$];
  u_mem.add_error_range(failed.result_addr, failed.result_addr + 15, RespSlverr, 1'b0, 1'b1, 1);
  u_mem.add_error_range(cq_entry(failed.pos), cq_entry(failed.pos) + 15, RespDecerr, 1'b0, 1'b1,
                        1);
  jobs[$].status = StatusResultWriteErr;
  jobs[$].result_error = 1'b1;
  jobs[$].log_source = ErrSrcResultWrite;
  jobs[$].cq_error = 1'b1;
  submit_healthy(0, 2);
  doorbell();
  collect_errors();
  check_error_irq(1'b1, what);
  check_counters(2, 1, 2, 0, 0, 0, 0, 1, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();

  // calibration with the same placement
  what = "watchdog before a failing split result write";
  $display("case: %s", what);
  k = min2(12, Cfg.k_max);
  make_pilots(0, 4, 0.6, 0.02, pilots);
  boundary = ResultBase + 64'h0010_0000;
  u_mem.clear_events();
  submit_desc(make_desc($urandom, slot_m[0], slot_n[0], k, 0, slot_id[0], pilot_buffer(sq_tail),
                        boundary - 16, 32'h0), pilots);
  clean = jobs[$];
  rung = u_mem.cycle;
  doorbell();
  collect_errors();
  clean_b = last_event(AxiEventB, clean.result_addr, result_end(clean)) - rung;
  check(count_events(AxiEventAw, clean.result_addr, result_end(clean)) == 2, {
        what, ": calibration result in two bursts"});

  snap_counters();
  u_mem.clear_events();
  u_apb.write(RegWatchdogLimit, clean_b + 1500);
  submit_desc(make_desc($urandom, slot_m[0], slot_n[0], k, 0, slot_id[0], pilot_buffer(sq_tail),
                        boundary - 16 + 64'h2_0000, 32'h0), pilots);
  failed = jobs[$];
  u_mem.add_error_range(failed.result_addr, failed.result_addr + 15, RespSlverr, 1'b0, 1'b1, 1);
  u_mem.add_delay_range(failed.result_addr + 16, result_end(failed), 40_000, 1'b0, 1'b1);
  jobs[$].status = StatusWatchdog;
  jobs[$].result_error = 1'b1;
  jobs[$].log_source = ErrSrcWatchdog;
  submit_healthy(1, 2);
  doorbell();
  collect_errors();
  expect_job_log(ErrSrcResultWrite, StatusResultWriteErr, failed.pos, failed.tag, 1'b1, {
                 what, ", second entry"});
  check_error_irq(1'b1, what);
  check_counters(2, 1, 1, 1, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

// KILLS AROUND THE END OF A JOB
// A lone job with fixed memory timing is killed by an abort placed around the end of its
// back substitution, or by a watchdog limit placed around the end of its run, and the edges
// between outcomes are found by bisection. A job killed before its result is final writes
// no result beat, one killed by the watchdog in its result write writes every beat, and
// one that finished writes its result and ignores the abort.
localparam int unsigned EndDead = 0;  // killed, nothing written
localparam int unsigned EndWritten = 1;  // WATCHDOG with the result written in full
localparam int unsigned EndOk = 2;

function string end_name(int unsigned outcome);
  case (outcome)
    EndDead: return "killed before the result";
    EndWritten: return "killed in the result write";
    default: return "finished";
  endcase
endfunction

task check_no_result_beat(job_t job, string what);
  int unsigned written = 0;
  for (int unsigned i = 0; i <= job.support + 1; i++)
  if (u_mem.read128(job.result_addr + 16 * longint'(i)) != {16{Poison}}) written++;
  check_eq(written, 0, {what, ": result beats written by a job killed before its result"});
endtask

// One round. `kind` 0 aborts `value` cycles after the pilots are in, kind 1 runs with
// WATCHDOG_LIMIT `value`. With `next_pilots` given, a short job on slot 1 follows and runs
// in the array during the first job's back substitution.
task end_round(int unsigned kind, int unsigned value, ref logic [31:0] pilots[],
               output int unsigned outcome, input bit with_next = 1'b0);
  job_t job;
  longint unsigned pilots_in;
  longint unsigned aborted_at;
  logic [31:0] status_word;
  logic [127:0] header;
  string what;
  what = kind == 0 ? $sformatf("abort %0d cycles after the pilots", value) :
      $sformatf("watchdog limit %0d", value);
  snap_counters();
  u_mem.clear_events();
  if (kind == 1) u_apb.write(RegWatchdogLimit, value);
  submit_job(0, min2(8, Cfg.k_max), 32'h0, pilots);
  job = jobs[$];
  if (with_next) submit_job(1, 2, 32'h0, next_pilots);
  doorbell();
  if (kind == 0) begin
    wait_event(AxiEventRLast, job.pilot_addr, pilot_end(job), pilots_in, what);
    at_cycle(pilots_in + value - 1);
    abort_pos(job.pos, aborted_at);
  end
  wait_entry(status_word);

  outcome = EndOk;
  if (status_word[15:8] != StatusOk) begin
    check_eq(status_word[15:8], kind == 0 ? StatusAborted : StatusWatchdog, {what, ": status"});
    header = u_mem.read128(job.result_addr);
    outcome = header == {16{Poison}} ? EndDead : EndWritten;
    check(kind == 1 || outcome == EndDead, {what, ": ABORTED job wrote its result header"});
  end
  case (outcome)
    EndDead: begin
      expect_fault(job.pos, status_word[15:8], kind == 0 ? ErrSrcAbort : ErrSrcWatchdog);
      check_no_result_beat(job, what);
    end
    EndWritten: begin
      jobs[0].status = StatusWatchdog;
      jobs[0].result_error = 1'b1;
      jobs[0].log_source = ErrSrcWatchdog;
      check(header[39:32] inside {StatusOk, StatusWatchdog}, {what, ": result header status"});
      check_eq({header[103:96], header[95:64], header[63:40], header[31:0]}, {
               8'(job.rejects), job.energy, 8'(job.iterations), 8'(job.support), 4'd0,
               4'(job.stop), job.tag}, {what, ": result header"});
    end
    default: ;
  endcase
  collect_errors();
  if (outcome == EndDead) check_dead_entry(job, status_word[15:8], 1'b0, what);
  check_counters(1 + with_next, outcome != EndOk, 0, kind == 1 && outcome != EndOk,
                 kind == 0 && outcome != EndOk, kind == 0 && outcome == EndOk, 0, 0, what);
  check_error_irq(outcome != EndOk, what);
  expect_job_log_empty(what);
  if (kind == 1) u_apb.write(RegWatchdogLimit, 0);
  $display("%s: %s", what, end_name(outcome));
endtask

// Smallest value in (low, high] whose outcome is above `below`, given that low gives at
// most `below` and high more.
task end_edge(int unsigned kind, int unsigned below, int unsigned low, int unsigned high,
              ref logic [31:0] pilots[], output int unsigned edge_value,
              input bit with_next = 1'b0);
  int unsigned outcome;
  while (high - low > 1) begin
    int unsigned middle;
    middle = (low + high) / 2;
    end_round(kind, middle, pilots, outcome, with_next);
    if (outcome <= below) low = middle;
    else high = middle;
  end
  edge_value = high;
endtask

logic [31:0] next_pilots[];

task test_end_races();
  logic [31:0] pilots[];
  job_t job;
  longint unsigned rung;
  longint unsigned pilots_in;
  longint unsigned result_aw;
  longint unsigned entry_b;
  int unsigned outcome;
  int unsigned dead_edge;
  int unsigned ok_edge;
  error_setup(20, 20, 0);
  u_apb.set_gaps(0, 0);
  u_mem.b_latency_max = 1;
  port_monitor();
  make_pilots(0, 6, 0.6, 0.02, pilots);
  make_pilots(1, 1, 0.6, 0.02, next_pilots);

  // calibration
  u_mem.clear_events();
  submit_job(0, min2(8, Cfg.k_max), 32'h0, pilots);
  job = jobs[$];
  rung = u_mem.cycle;
  doorbell();
  collect_errors();
  pilots_in = first_event(AxiEventRLast, job.pilot_addr, pilot_end(job));
  result_aw = first_event(AxiEventAw, job.result_addr, result_end(job));
  entry_b = last_event(AxiEventB, cq_entry(job.pos), cq_entry(job.pos) + 15);
  $display("end races: pilots in at %0d, result AW at %0d, completion B at %0d after the doorbell",
           pilots_in - rung, result_aw - rung, entry_b - rung);

  // abort against the end of the back substitution
  end_round(0, 10, pilots, outcome);
  check_eq(outcome, EndDead, "abort early in the run");
  end_round(0, result_aw - pilots_in + 40, pilots, outcome);
  check_eq(outcome, EndOk, "abort after the result write began");
  end_edge(0, EndDead, 10, result_aw - pilots_in + 40, pilots, ok_edge);
  for (int unsigned value = ok_edge - 3; value <= ok_edge + 2; value++) begin
    end_round(0, value, pilots, outcome);
    check(outcome == (value < ok_edge ? EndDead : EndOk), $sformatf(
          "abort %0d cycles after the pilots: %s, edge found at %0d", value, end_name(outcome),
          ok_edge));
  end
  $display("end races: an abort %0d cycles after the pilots is the first one ignored", ok_edge);

  // the same with the next job in the array during the back substitution
  end_edge(0, EndDead, 10, result_aw - pilots_in + 40, pilots, ok_edge, 1'b1);
  for (int unsigned value = ok_edge - 3; value <= ok_edge + 2; value++) begin
    end_round(0, value, pilots, outcome, 1'b1);
    check(outcome == (value < ok_edge ? EndDead : EndOk), $sformatf(
          "abort %0d cycles after the pilots, next job behind: %s, edge found at %0d", value,
          end_name(outcome), ok_edge));
  end
  $display("end races: with a job behind, an abort %0d cycles after the pilots is ignored",
           ok_edge);

  // watchdog against the end of the run and the result write
  end_round(1, 100, pilots, outcome);
  check_eq(outcome, EndDead, "watchdog limit of 100");
  end_round(1, entry_b - rung + 400, pilots, outcome);
  check_eq(outcome, EndOk, "watchdog limit past the whole job");
  end_edge(1, EndDead, 100, entry_b - rung + 400, pilots, dead_edge);
  end_edge(1, EndWritten, dead_edge - 1, entry_b - rung + 400, pilots, ok_edge);
  for (int unsigned value = dead_edge - 2; value <= ok_edge + 2; value++) begin
    int unsigned expected;
    if (value > dead_edge + 2 && value + 2 < ok_edge) value = ok_edge - 2;
    expected = value < dead_edge ? EndDead : value < ok_edge ? EndWritten : EndOk;
    end_round(1, value, pilots, outcome);
    check(outcome == expected, $sformatf("watchdog limit %0d: %s, edges found at %0d and %0d",
                                         value, end_name(outcome), dead_edge, ok_edge));
  end
  $display("end races: limits from %0d kill in the result write, from %0d the job finishes",
           dead_edge, ok_edge);
  drain_check();
endtask

// RINGS AND BUFFERS ACROSS 4 GiB AND AT THE TOP OF THE ADDRESS SPACE
// Both rings straddle a 4 GiB boundary half way, every pilot and result buffer straddles
// one, and the dictionaries are loaded across 4 GiB and from the last bytes below 2^48.
// The host helpers keep their rings at SqBase and CqBase, so each descriptor is copied to
// the moved ring and each completion is read from it.
localparam longint unsigned HighSq = 64'h0000_0001_FFFF_E000;
localparam longint unsigned HighCq = 64'h0000_0002_FFFF_F800;
localparam longint unsigned AddressTop = 64'h0001_0000_0000_0000;

task load_at(int unsigned slot, int unsigned m, int unsigned n, longint unsigned src);
  logic [31:0] words[];
  logic [31:0] status;
  logic [31:0] dict_id;
  make_dictionary(m, n, words);
  dict_id = $urandom;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  omp_model_dict_shape(slot, m, n);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {16'(n), 16'(m)});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, omp_model_dict_crc(slot));
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (slot << 8));
  wait_load(status);
  check_eq(status, LoadOk | (slot << 8), $sformatf("load of slot %0d from 0x%0h", slot, src));
  u_apb.write(RegIrqStatus, IrqLoadDone);
  slot_words[slot] = words;
  slot_state[slot] = SlotValid;
  slot_m[slot] = m;
  slot_n[slot] = n;
  slot_id[slot] = dict_id;
endtask

// Copies the newest descriptor into the moved ring.
task move_descriptor();
  longint unsigned from;
  longint unsigned to;
  from = SqBase + longint'(jobs[$].pos % RingEntries) * DescBytes;
  to   = HighSq + longint'(jobs[$].pos % RingEntries) * DescBytes;
  for (int b = 0; b < DescBytes; b += 4) u_mem.write32(to + b, u_mem.read32(from + b));
endtask

task collect_moved(int unsigned left);
  logic [31:0] tail;
  longint unsigned start;
  start = cycle;
  while (submitted - completed > left) begin
    u_apb.peek(RegCqTail, tail);
    if ((tail & 32'h1FF) == cq_head) begin
      if (cycle - start > 400_000) begin
        fail($sformatf("no completion for 400,000 cycles, next %s", job_text(jobs[0])));
        finish_test();
      end
      wait_cycles(PollInterval);
      continue;
    end
    while (cq_head != (tail & 32'h1FF)) begin
      job_t job;
      job = jobs.pop_front();
      check_completion(u_mem.read128(HighCq + longint'(cq_head % RingEntries) * CompletionBytes),
                       job);
      if (job.status == StatusOk) completions_ok++;
      else completions_error++;
      cq_head = (cq_head + 1) % 512;
      completed++;
    end
    start = cycle;
    u_apb.write(RegIrqStatus, IrqCompletion | IrqError);
    u_apb.write(RegCqHead, cq_head);
  end
endtask

task submit_straddling(int unsigned slot, int unsigned k);
  logic [31:0] pilots[];
  longint unsigned boundary;
  longint unsigned pilot_addr;
  longint unsigned result_addr;
  // each job its own pair of 4 GiB boundaries, so no buffer is shared
  boundary = longint'(8 + 2 * (submitted % 2048)) << 32;
  pilot_addr = boundary - 16 * longint'(1 + submitted % 3);
  result_addr = boundary + (64'h1 << 32) - 16 * longint'(1 + submitted % 4);
  make_pilots(slot, min2(k, 3), 0.6, 0.02, pilots);
  submit_desc(make_desc($urandom, slot_m[slot], slot_n[slot], k, slot, slot_id[slot], pilot_addr,
                        result_addr, 32'h0), pilots);
  move_descriptor();
endtask

task test_high_addresses();
  logic [31:0] pilots[];
  u_mem.configure(10, 40, 10);
  host_init(1'b0);
  port_monitor();
  monitor_sq_base = HighSq;
  u_mem.fill(HighCq, CompletionBytes * RingEntries, 8'h00);
  u_apb.write(RegSqBaseLo, HighSq[31:0]);
  u_apb.write(RegSqBaseHi, {16'd0, HighSq[47:32]});
  u_apb.write(RegCqBaseLo, HighCq[31:0]);
  u_apb.write(RegCqBaseHi, {16'd0, HighCq[47:32]});
  u_apb.write(RegCtrl, 1);

  load_at(0, 16, 2 * Cfg.lanes, 64'h0000_0004_FFFF_F800);
  load_at(1, 12, Cfg.lanes, AddressTop - 12 * Cfg.lanes * 4);

  // past both halves of both rings, and a little beyond a lap
  while (submitted < 300) begin
    int unsigned batch;
    batch = rand_range(1, 6);
    for (int j = 0; j < batch; j++) begin
      if (chance(40)) begin
        submit_refused_job(j % 2);
        move_descriptor();
      end else begin
        submit_straddling(j % 2, rand_range(1, 3));
      end
    end
    doorbell();
    collect_moved(rand_range(0, 4));
  end
  collect_moved(0);

  // pilots, then a result, that end exactly at 2^48, one job after the other because the
  // result's poison fill covers the pilots
  make_pilots(1, 2, 0.6, 0.02, pilots);
  submit_desc(make_desc($urandom, slot_m[1], slot_n[1], 2, 1, slot_id[1],
                        AddressTop - 16 * ((slot_m[1] + 3) / 4), ResultBase, 32'h0), pilots);
  move_descriptor();
  doorbell();
  collect_moved(0);
  make_pilots(1, 2, 0.6, 0.02, pilots);
  submit_desc(make_desc($urandom, slot_m[1], slot_n[1], 2, 1, slot_id[1], PilotBase,
                        AddressTop - 16 * 3, 32'h0), pilots);
  move_descriptor();
  doorbell();
  collect_moved(0);

  check_descriptor_reads("high addresses");
  u_apb.read_check(RegCqTail, cq_head, 32'h1FF, "CQ_TAIL after the drain");
  u_apb.read_check(RegSqHead, sq_tail, 32'h1FF, "SQ_HEAD after the drain");
  u_apb.read_check(RegCntJobs, completed, 32'hFFFF_FFFF, "CNT_JOBS after the drain");
endtask

// RESET WITH THE JOB PATH FULL
// Reset lands while eight consumed jobs wait behind a held result B, while a result burst
// waits for W ready half way, while a descriptor read is outstanding, and while a
// completion entry waits for its B. The engine must come back clean and run new jobs, with
// nothing of the old ones written or counted.
task reset_state_round(int unsigned state);
  job_t first;
  longint unsigned seen;
  string what;
  case (state)
    0: what = "reset with eight jobs short of a completion";
    1: what = "reset in the middle of a result burst";
    2: what = "reset with a descriptor read outstanding";
    default: what = "reset with a completion B outstanding";
  endcase
  $display("case: %s", what);
  error_setup(20, 60, 10);
  u_mem.clear_events();
  submit_healthy(0, 6);
  first = jobs[$];
  case (state)
    0: begin
      u_mem.add_delay_range(first.result_addr, result_end(first), 40_000, 1'b0, 1'b1);
      for (int j = 0; j < 9; j++) begin
        submit_healthy(1, 2);
        u_mem.add_error_range(jobs[$].pilot_addr, jobs[$].pilot_addr + 15, RespSlverr, 1'b1,
                              1'b0, 1);
      end
    end
    2: begin
      submit_healthy(1, 2);
      u_mem.add_delay_range(sq_entry(jobs[$].pos), sq_entry(jobs[$].pos) + DescBytes - 1, 40_000,
                            1'b1, 1'b0);
    end
    3: u_mem.add_delay_range(cq_entry(first.pos), cq_entry(first.pos) + 15, 40_000, 1'b0, 1'b1);
    default: ;
  endcase
  doorbell();
  if (state == 1) begin
    wait_event(AxiEventAw, first.result_addr, result_end(first), seen, what);
    u_mem.w_hold = 1'b1;
    wait_cycles(30);
  end else if (state == 3) begin
    wait_event(AxiEventAw, cq_entry(first.pos), cq_entry(first.pos), seen, what);
    wait_cycles(30);
  end else begin
    wait_event(AxiEventAw, first.result_addr, result_end(first), seen, what);
    wait_cycles(state == 0 ? 3000 : 200);
  end

  reset_dut(rand_range(1, 6));
  u_mem.w_hold = 1'b0;
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();
  completions_ok = 0;
  completions_error = 0;
  reset_values({"after the ", what});

  error_setup(20, 60, 10);
  for (int j = 0; j < 4; j++) submit_healthy(j % 2, 1 + j);
  submit_refused_job(0);
  doorbell();
  collect_errors();
  check_descriptor_reads(what);
  drain_check();
  reset_dut(3);
endtask

task test_reset_states();
  port_monitor();
  for (int state = 0; state < 4; state++) reset_state_round(state);
endtask

// KILLS DURING THE DESCRIPTOR READ
// The watchdog counts while a job's descriptor read is outstanding, so a slow read is caught.
// When that read then fails, the job carries tag 0 whatever its status, and the read error
// follows the kill in the log. The last case aborts a job whose completion write then fails,
// which must still set IRQ_STATUS.COMPLETION.
task descriptor_kill(int unsigned kind, string what);
  job_t victim;
  longint unsigned issued;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  logic [31:0] value;
  bit read_fails;
  bit by_abort;
  $display("case: %s", what);
  read_fails = kind inside {1, 2};
  by_abort = kind inside {2, 3};
  snap_counters();
  u_mem.clear_events();
  u_apb.write(RegIrqStatus, IrqCompletion | IrqError);
  u_apb.write(RegWatchdogLimit, by_abort ? 0 : 2000);
  submit_healthy(1, 2);
  victim = jobs[$];
  if (kind != 3)
    u_mem.add_delay_range(sq_entry(victim.pos), sq_entry(victim.pos) + DescBytes - 1, 6000, 1'b1,
                          1'b0);
  if (read_fails)
    u_mem.add_error_range(sq_entry(victim.pos) + 32, sq_entry(victim.pos) + 47, RespDecerr, 1'b1,
                          1'b0, 1);
  if (kind == 3) begin
    u_mem.add_delay_range(victim.pilot_addr, pilot_end(victim), 2000, 1'b1, 1'b0);
    u_mem.add_error_range(cq_entry(victim.pos), cq_entry(victim.pos) + 15, RespSlverr, 1'b0, 1'b1,
                          1);
    jobs[$].cq_error = 1'b1;
  end
  expect_fault(victim.pos, by_abort ? StatusAborted : StatusWatchdog,
               by_abort ? ErrSrcAbort : ErrSrcWatchdog, !read_fails);
  submit_healthy(0, 2);
  doorbell();
  if (by_abort) begin
    wait_event(AxiEventAr, sq_entry(victim.pos), sq_entry(victim.pos), issued, what);
    if (kind == 3) wait_event(AxiEventAr, victim.pilot_addr, pilot_end(victim), issued, what);
    wait_cycles(40);
    abort_pos(victim.pos, aborted_at);
  end
  if (kind == 3) begin
    wait_register(RegCqTail, (cq_head + 1) % 512, 32'h1FF, what);
    u_apb.peek(RegIrqStatus, value);
    check_eq(value[0], 1, {what, ": IRQ_STATUS.COMPLETION for a completion whose write failed"});
  end
  collect_errors();

  if (read_fails)
    expect_job_log(ErrSrcDescRead, StatusDescReadErr, victim.pos, 0, 1'b0, {what, ", read entry"});
  if (kind != 3) check_dead_entry(victim, by_abort ? StatusAborted : StatusWatchdog, read_fails,
                                  what);
  failed_at = job_last_response(victim, kind == 3);
  if (by_abort && aborted_at > failed_at) failed_at = aborted_at;
  check_admission(failed_at, victim.pos, what);
  check_error_irq(1'b1, what);
  check_counters(2, 1, read_fails || kind == 3, !by_abort, by_abort, 0, 0, kind == 3, what);
  expect_job_log_empty(what);
  u_mem.clear_delay_ranges();
  u_mem.clear_error_ranges();
  u_apb.write(RegWatchdogLimit, 0);
endtask

task test_descriptor_kills();
  error_setup(20, 40, 0);
  port_monitor();
  descriptor_kill(0, "watchdog during a slow descriptor read");
  descriptor_kill(1, "watchdog during a descriptor read that then fails");
  descriptor_kill(2, "abort during a descriptor read that then fails");
  descriptor_kill(3, "abort of a job whose completion write then fails");
  check_descriptor_reads("descriptor kills");
  drain_check();
endtask

// TRANSFER SIZES
// Beats of every transfer against the sizes the memory layouts give, with shapes whose M
// and M * N are not multiples of four and buffers placed across 4 KiB.
function int unsigned beats_in(bit write, logic [3:0] id, longint unsigned low,
                               longint unsigned high, output int unsigned count);
  int unsigned total = 0;
  count = 0;
  foreach (bursts[i]) begin
    if (bursts[i].write == write && bursts[i].addr >= low && bursts[i].addr <= high) begin
      if (bursts[i].id != id)
        fail($sformatf("%s burst at 0x%0h with id %0d, expected %0d", write ? "write" : "read",
                       bursts[i].addr, bursts[i].id, id));
      total += bursts[i].beats;
      count++;
    end
  end
  return total;
endfunction

task check_job_transfers(job_t job, string what);
  int unsigned count;
  int unsigned beats;
  beats = beats_in(1'b0, AxiIdDesc, sq_entry(job.pos), sq_entry(job.pos) + DescBytes - 1, count);
  check_eq(beats, DescBeats, {what, ": descriptor beats"});
  check_eq(count, 1, {what, ": descriptor bursts"});
  if (job.status == StatusOk) begin
    beats = beats_in(1'b0, AxiIdPilot, job.pilot_addr, job.pilot_addr + 4 * job.m - 1, count);
    check_eq(beats, (job.m + 3) / 4, {what, ": pilot beats"});
    beats = beats_in(1'b1, AxiIdWrite, job.result_addr, job.result_addr + ResultBytes - 1, count);
    check_eq(beats, 1 + job.support, {what, ": result beats"});
  end
  beats = beats_in(1'b1, AxiIdWrite, cq_entry(job.pos), cq_entry(job.pos) + 15, count);
  check_eq(beats, 1, {what, ": completion beats"});
endtask

task test_transfer_sizes();
  int unsigned shapes[4][2] = '{'{13, 31}, '{18, 45}, '{7, 2 * Cfg.lanes + 1}, '{1, 3}};
  job_t done[$];
  u_mem.configure(10, 40, 15);
  host_init();
  port_monitor();
  foreach (shapes[s]) begin
    logic [31:0] words[];
    longint unsigned src;
    int unsigned count;
    int unsigned m;
    int unsigned n;
    int unsigned beats;
    m = shapes[s][0];
    n = shapes[s][1];
    bursts.delete();
    make_dictionary(m, n, words);
    src = DictBase + longint'(s) * DictStride + 64'h1000 - 16 * longint'(1 + s);
    foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
    omp_model_dict_shape(s % 2, m, n);
    foreach (words[i]) omp_model_dict_word(s % 2, i, words[i]);
    u_apb.write(RegLoadSrcLo, src[31:0]);
    u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
    u_apb.write(RegLoadShape, {16'(n), 16'(m)});
    u_apb.write(RegLoadDictId, 32'h7000 + s);
    u_apb.write(RegLoadCrc, omp_model_dict_crc(s % 2));
    u_apb.write(RegLoadCtrl, LoadCtrlStart | ((s % 2) << 8));
    begin
      logic [31:0] status;
      wait_load(status);
      check_eq(status, LoadOk | ((s % 2) << 8), $sformatf("load of M %0d N %0d", m, n));
    end
    u_apb.write(RegIrqStatus, IrqLoadDone);
    slot_words[s % 2] = words;
    slot_state[s % 2] = SlotValid;
    slot_m[s % 2] = m;
    slot_n[s % 2] = n;
    slot_id[s % 2] = 32'h7000 + s;
    beats = beats_in(1'b0, AxiIdLoad, src, src + 4 * longint'(m * n) - 1, count);
    check_eq(beats, (m * n + 3) / 4, $sformatf("load of M %0d N %0d: beats", m, n));

    bursts.delete();
    done.delete();
    for (int j = 0; j < 6; j++) begin
      logic [31:0] pilots[];
      longint unsigned pilot_addr;
      longint unsigned result_addr;
      int unsigned k;
      k = rand_range(1, min2(m, min2(n, 4)));
      make_pilots(s % 2, min2(k, 2), 0.6, 0.02, pilots);
      pilot_addr = pilot_buffer(sq_tail) + 64'h0010_0000;
      pilot_addr = pilot_addr - pilot_addr % 4096 + 4096 - 16 * longint'(1 + j % 3);
      result_addr = result_buffer(sq_tail) + 64'h0010_0000;
      result_addr = result_addr - result_addr % 4096 + 4096 - 16 * longint'(1 + j % 2);
      submit_desc(make_desc($urandom, m, n, k, s % 2, slot_id[s % 2], pilot_addr, result_addr,
                            32'h0), pilots);
      done.push_back(jobs[$]);
    end
    doorbell();
    collect_all();
    foreach (done[j]) check_job_transfers(done[j], $sformatf("M %0d N %0d, %s", m, n,
                                                             job_text(done[j])));
  end
  check_descriptor_reads("transfer sizes");
  drain_check();
endtask

// DOORBELL AND ENABLE AROUND THE FETCH
// With fixed memory timing, a second entry's doorbell, or an ENABLE clear and set back to
// back, is placed on each cycle around the end of the first entry's descriptor read, where
// the fetcher compares head and tail. Every entry is read once and completes once.
task test_doorbell_sweep();
  longint unsigned issued;
  u_mem.configure(8, 8, 0);
  u_mem.b_latency_max = 1;
  u_mem.keep_events = 1'b1;
  u_apb.set_gaps(0, 0);
  host_init();
  port_monitor();
  load_random_dictionary(0, 8, Cfg.lanes);
  for (int round = 0; round < 2; round++) begin
    for (int offset = 0; offset < 24; offset++) begin
      u_mem.clear_events();
      submit_refused_job(0);
      doorbell();
      wait_event(AxiEventAr, sq_entry(jobs[$].pos), sq_entry(jobs[$].pos), issued, "descriptor AR");
      submit_refused_job(0);
      if (round == 1) submit_refused_job(0);
      at_cycle(issued + offset);
      if (round == 0) begin
        doorbell();
      end else begin
        doorbell();
        u_apb.write(RegCtrl, 0);
        u_apb.write(RegCtrl, 1);
      end
      collect_all();
    end
  end
  check_descriptor_reads("doorbell sweep");
  drain_check();
endtask
