// ERROR TEST SETUP
localparam int unsigned AdmissionBound = 2000;
localparam int unsigned CounterCount = 11;

logic [31:0] counter_regs[CounterCount] = '{
    RegCntJobs,
    RegCntJobErrors,
    RegCntEccCorrected,
    RegCntEccFatal,
    RegCntAxiErrors,
    RegCntWatchdog,
    RegCntAborts,
    RegCntAbortsIgnored,
    RegCntPivotRejects,
    RegCntLoadFails,
    RegCntCompletionErr
};
logic [31:0] counter_start[CounterCount];
logic [95:0] dictionary_log[$];  // dictionary entries met while popping job entries
longint unsigned worst_admission;
int unsigned long_k;

task error_setup(int unsigned lat_min = 20, int unsigned lat_max = 60, int unsigned withhold = 10);
  u_mem.configure(lat_min, lat_max, withhold);
  u_mem.keep_events = 1'b1;
  u_mem.clear_events();
  worst_admission = 0;
  host_init();
  load_random_dictionary(0, min2(64, Cfg.m_max), 2 * Cfg.lanes);
  load_random_dictionary(1, 16, Cfg.lanes);
  long_k = min2(24, Cfg.k_max);
endtask

// Pilots with a few paths and some noise, so the job runs to K.
task submit_healthy(int unsigned slot, int unsigned k);
  logic [31:0] pilots[];
  make_pilots(slot, min2(k, 4), 0.6, 0.02, pilots);
  submit_job(slot, k, 32'h0, pilots);
endtask

function longint unsigned sq_entry(int unsigned pos);
  return SqBase + longint'(pos % RingEntries) * DescBytes;
endfunction

function longint unsigned cq_entry(int unsigned pos);
  return CqBase + longint'(pos % RingEntries) * CompletionBytes;
endfunction

function int find_job(int unsigned pos);
  foreach (jobs[i]) if (jobs[i].pos == pos) return i;
  return -1;
endfunction

// Expectation of a job that dies before or during its run.
function void expect_fault(int unsigned pos, int unsigned status, int unsigned source,
                           bit tag_known = 1'b1);
  int index;
  index = find_job(pos);
  jobs[index].status = status;
  jobs[index].status_only = 1'b1;
  jobs[index].tag_known = tag_known;
  jobs[index].log_source = source;
endfunction

// COUNTERS
task snap_counters();
  foreach (counter_regs[i]) u_apb.peek(counter_regs[i], counter_start[i]);
endtask

task check_counter(int index, int unsigned delta, string name, string what);
  logic [31:0] value;
  u_apb.peek(counter_regs[index], value);
  check_eq(value - counter_start[index], delta, $sformatf("%s: %s increase", what, name));
endtask

task check_counters(int unsigned jobs_done, int unsigned job_errors, int unsigned axi_errors,
                    int unsigned watchdogs, int unsigned aborts, int unsigned ignored,
                    int unsigned load_fails, int unsigned completion_errors, string what);
  check_counter(0, jobs_done, "CNT_JOBS", what);
  check_counter(1, job_errors, "CNT_JOB_ERRORS", what);
  check_counter(3, 0, "CNT_ECC_FATAL", what);
  check_counter(4, axi_errors, "CNT_AXI_ERRORS", what);
  check_counter(5, watchdogs, "CNT_WATCHDOG", what);
  check_counter(6, aborts, "CNT_ABORTS", what);
  check_counter(7, ignored, "CNT_ABORTS_IGNORED", what);
  check_counter(9, load_fails, "CNT_LOAD_FAILS", what);
  check_counter(10, completion_errors, "CNT_COMPLETION_ERR", what);
endtask

// INTERRUPT
task check_error_irq(bit expected, string what);
  logic [31:0] value;
  u_apb.peek(RegIrqStatus, value);
  check_eq(value[1], expected, {what, ": IRQ_STATUS.ERROR"});
  if (expected) begin
    check(irq, {what, ": irq_o low with IRQ_STATUS.ERROR set and enabled"});
    u_apb.write(RegIrqStatus, IrqError);
  end
endtask

// ERROR LOG
task pop_log(output bit found, output logic [31:0] entry0, output logic [31:0] entry1,
             output logic [31:0] entry2);
  logic [31:0] status;
  u_apb.peek(RegErrlogStatus, status);
  found = status[4:0] != 0;
  if (!found) return;
  u_apb.peek(RegErrlogEntry0, entry0);
  u_apb.peek(RegErrlogEntry1, entry1);
  u_apb.peek(RegErrlogEntry2, entry2);
  u_apb.write(RegErrlogPop, 32'h0);
endtask

// Pops the next job entry and compares it. Dictionary entries met on the way are kept.
task expect_job_log(int unsigned source, int unsigned code, int unsigned pos, logic [31:0] tag,
                bit tag_known, string what);
  bit found;
  logic [31:0] entry0;
  logic [31:0] entry1;
  logic [31:0] entry2;
  for (int tries = 0; tries < 20; tries++) begin
    pop_log(found, entry0, entry1, entry2);
    if (!found || !entry0[16]) break;
    dictionary_log.push_back({entry2, entry1, entry0});
  end
  if (!found) begin
    fail($sformatf("%s: error log empty, expected an entry with source 0x%02h", what, source));
    return;
  end
  check_eq(entry0[28:24], source, {what, ": error-log source"});
  check_eq(entry0[7:0], code, {what, ": error-log code"});
  check_eq(entry0[15:8], pos % 256, {what, ": error-log ring index"});
  check_eq(entry0[16], 0, {what, ": error-log kind"});
  check_eq({entry0[31:29], entry0[23:17]}, 0, {what, ": error-log reserved bits"});
  if (tag_known) check_eq(entry1, tag, {what, ": error-log tag"});
  check_eq(entry2, 0, {what, ": error-log detail"});
endtask

task expect_dictionary_log(int unsigned source, int unsigned code, logic [31:0] dict_id,
                           int unsigned slot, string what);
  bit found;
  logic [95:0] entry;
  if (dictionary_log.size() > 0) begin
    entry = dictionary_log.pop_front();
  end else begin
    pop_log(found, entry[31:0], entry[63:32], entry[95:64]);
    if (!found) begin
      fail($sformatf("%s: error log empty, expected a dictionary entry", what));
      return;
    end
  end
  check_eq(entry[16], 1, {what, ": error-log kind"});
  check_eq(entry[28:24], source, {what, ": error-log source"});
  check_eq(entry[7:0], code, {what, ": error-log code"});
  check_eq(entry[15:8], 0, {what, ": error-log ring index"});
  check_eq(entry[63:32], dict_id, {what, ": error-log dictionary ID"});
  check_eq(entry[95:64], slot, {what, ": error-log detail, the slot"});
endtask

task expect_job_log_empty(string what);
  logic [31:0] status;
  u_apb.peek(RegErrlogStatus, status);
  check_eq(status, 0, {what, ": ERRLOG_STATUS, no entry left and none lost"});
  check_eq(dictionary_log.size(), 0, {what, ": dictionary entries left unclaimed"});
  dictionary_log.delete();
endtask

// COMPLETIONS
// The host takes an entry as new only by its sequence number. A stale entry must belong
// to a job whose completion write was made to fail, and its status is then found in the
// error log right after the job's own fault entry.
task collect_job(job_t job);
  logic [127:0] entry;
  string name;
  name = job_text(job);
  entry = u_mem.read128(cq_entry(job.pos));
  if (entry[63:32] != next_sequence) begin
    if (!job.cq_error)
      fail($sformatf("%s: entry at ring index %0d has sequence %0d, expected %0d", name,
                     job.pos % 256, entry[63:32], next_sequence));
    else checks_passed++;
    check(entry[95] != (job.pos < 256), {name, ": stale entry shows the current phase"});
    next_sequence++;
  end else begin
    if (job.cq_error) fail({name, ": completion entry written although its write failed"});
    check_completion(entry, job);
  end
  if (job.log_source != 0)
    expect_job_log(job.log_source, job.status, job.pos, job.tag, !job.status_only || job.tag_known,
               name);
  if (job.cq_error)
    expect_job_log(ErrSrcCompletionWrite, job.status, job.pos, job.tag,
               !job.status_only || job.tag_known, {name, " completion write"});
  if (job.status == StatusOk) completions_ok++;
  else completions_error++;
endtask

task collect_errors(longint unsigned stall_limit = 400_000);
  logic [31:0] tail;
  longint unsigned last_progress = cycle;
  while (submitted != completed) begin
    u_apb.peek(RegCqTail, tail);
    tail = tail & 32'h1FF;
    if (((tail - cq_head) & 32'h1FF) > submitted - completed)
      fail($sformatf("CQ_TAIL %0d runs ahead of the %0d outstanding jobs", tail,
                     submitted - completed));
    if (tail == cq_head) begin
      if (cycle - last_progress > stall_limit) begin
        fail($sformatf("no completion for %0d cycles, next %s", stall_limit, job_text(jobs[0])));
        finish_test();
      end
      wait_cycles(PollInterval);
      continue;
    end
    while (cq_head != tail && jobs.size() > 0) begin
      collect_job(jobs.pop_front());
      cq_head = (cq_head + 1) % 512;
      completed++;
    end
    last_progress = cycle;
    last_completion_cycle = cycle;
    u_apb.write(RegIrqStatus, IrqCompletion);
    u_apb.write(RegCqHead, cq_head);
  end
endtask

// AXI EVENTS
function bit event_in(int index, int unsigned kind, longint unsigned low, longint unsigned high);
  return u_mem.events[index].kind == kind && u_mem.events[index].addr >= low &&
      u_mem.events[index].addr <= high;
endfunction

// Cycle of the first event of a kind in an address range, 0 if there is none.
function longint unsigned first_event(int unsigned kind, longint unsigned low,
                                      longint unsigned high, longint unsigned after = 0);
  foreach (u_mem.events[i])
  if (u_mem.events[i].cycle > after && event_in(i, kind, low, high)) return u_mem.events[i].cycle;
  return 0;
endfunction

function longint unsigned last_event(int unsigned kind, longint unsigned low,
                                     longint unsigned high);
  longint unsigned last = 0;
  foreach (u_mem.events[i]) if (event_in(i, kind, low, high)) last = u_mem.events[i].cycle;
  return last;
endfunction

function longint unsigned pilot_end(job_t job);
  return job.pilot_addr + 4 * longint'(job.m) - 1;
endfunction

function longint unsigned result_end(job_t job);
  return job.result_addr + ResultBytes - 1;
endfunction

// Last response of a job's descriptor, pilot and result transfers, and of its completion
// write where asked.
function longint unsigned job_last_response(job_t job, bit with_completion);
  longint unsigned last;
  longint unsigned other;
  last = last_event(AxiEventRLast, sq_entry(job.pos), sq_entry(job.pos) + DescBytes - 1);
  other = last_event(AxiEventRLast, job.pilot_addr, pilot_end(job));
  if (other > last) last = other;
  other = last_event(AxiEventB, job.result_addr, result_end(job));
  if (other > last) last = other;
  if (with_completion) begin
    other = last_event(AxiEventB, cq_entry(job.pos), cq_entry(job.pos) + CompletionBytes - 1);
    if (other > last) last = other;
  end
  return last;
endfunction

task wait_event(int unsigned kind, longint unsigned low, longint unsigned high,
                output longint unsigned seen, input string what,
                input longint unsigned limit = 200_000);
  longint unsigned start;
  start = u_mem.cycle;
  seen  = 0;
  while (seen == 0) begin
    seen = first_event(kind, low, high);
    if (seen != 0) break;
    if (u_mem.cycle - start > limit) begin
      fail($sformatf("%s never happened within %0d cycles", what, limit));
      return;
    end
    wait_cycles(1);
  end
endtask

task wait_until(longint unsigned when);
  while (u_mem.cycle < when) wait_cycles(1);
endtask

// ADMISSION BOUND
// The next job counts as admitted when the engine issues a read for a later job: its
// descriptor read, or its pilot read where the descriptor was read earlier. That read must
// follow within AdmissionBound cycles of the failed job's last response (or of the abort
// write, whichever is later). When no read follows, every later job must have been
// fetched before that moment.
task check_admission(longint unsigned failed_at, int unsigned failed_pos, string what);
  longint unsigned next_read;
  next_read = 0;
  foreach (u_mem.events[i]) begin
    if (u_mem.events[i].kind == AxiEventAr && u_mem.events[i].cycle > failed_at &&
        u_mem.events[i].id inside {AxiIdDesc, AxiIdPilot}) begin
      next_read = u_mem.events[i].cycle;
      break;
    end
  end
  if (next_read == 0) begin
    for (int unsigned pos = (failed_pos + 1) % 512; pos != sq_tail; pos = (pos + 1) % 512) begin
      check(first_event(AxiEventAr, sq_entry(pos), sq_entry(pos)) != 0, $sformatf(
            "%s: ring position %0d never fetched after the failure at cycle %0d", what, pos,
            failed_at));
    end
    $display("%s: every later job was fetched before the failure", what);
    return;
  end
  $display("%s: next job read %0d cycles after the last response of the failed job", what,
           next_read - failed_at);
  if (next_read - failed_at > worst_admission) worst_admission = next_read - failed_at;
  check(next_read - failed_at <= AdmissionBound, $sformatf(
        "%s: next job read %0d cycles after the failure, bound %0d", what,
        next_read - failed_at, AdmissionBound));
endtask

task abort_pos(int unsigned pos, output longint unsigned when);
  u_apb.write(RegAbort, pos % 256);
  when = u_mem.cycle;
endtask

// AXI ERROR MATRIX
localparam int unsigned FaultDesc = 0;
localparam int unsigned FaultPilot = 1;
localparam int unsigned FaultResult = 2;
localparam int unsigned FaultCompletion = 3;

function string fault_name(int unsigned fault);
  case (fault)
    FaultDesc: return "descriptor read";
    FaultPilot: return "pilot read";
    FaultResult: return "result write";
    default: return "completion write";
  endcase
endfunction

// One failing job F, behind a long running job when `behind` is set, then two healthy jobs.
// Every fault hits exactly one beat, so CNT_AXI_ERRORS rises by one per failed transfer
// whether the engine counts responses or transfers.
task matrix_case(int unsigned fault, bit behind, logic [1:0] resp);
  job_t failed;
  int unsigned jobs_before;
  int unsigned errors;
  int unsigned axi_errors;
  longint unsigned failed_at;
  longint unsigned running_result;
  string what;
  what = {resp == RespSlverr ? "SLVERR " : "DECERR ", fault_name(fault)};
  if (behind) what = {what, " of the prefetched job"};
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  jobs_before = submitted;
  errors = 0;
  axi_errors = 1;

  if (behind) submit_healthy(0, long_k);
  submit_healthy(1, 3);
  failed = jobs[$];
  case (fault)
    FaultDesc: begin
      u_mem.add_error_range(sq_entry(failed.pos), sq_entry(failed.pos) + 15, resp, 1'b1, 1'b0, 1);
      expect_fault(failed.pos, StatusDescReadErr, ErrSrcDescRead, 1'b0);
      errors++;
    end
    FaultPilot: begin
      u_mem.add_error_range(failed.pilot_addr, failed.pilot_addr + 15, resp, 1'b1, 1'b0, 1);
      expect_fault(failed.pos, StatusPilotReadErr, ErrSrcPilotRead);
      errors++;
    end
    FaultResult: begin
      u_mem.add_error_range(failed.result_addr, failed.result_addr + 15, resp, 1'b0, 1'b1, 1);
      jobs[$].status = StatusResultWriteErr;
      jobs[$].result_error = 1'b1;
      jobs[$].log_source = ErrSrcResultWrite;
      errors++;
    end
    default: begin
      u_mem.add_error_range(cq_entry(failed.pos), cq_entry(failed.pos) + 15, resp, 1'b0, 1'b1, 1);
      jobs[$].cq_error = 1'b1;
      // the prefetched variant also loses its pilots, so two faults meet on one job
      if (behind) begin
        u_mem.add_error_range(failed.pilot_addr, failed.pilot_addr + 15, resp, 1'b1, 1'b0, 1);
        expect_fault(failed.pos, StatusPilotReadErr, ErrSrcPilotRead);
        errors++;
        axi_errors++;
      end
    end
  endcase
  submit_healthy(0, 2);
  submit_healthy(1, 2);
  doorbell();
  collect_errors();

  failed_at = job_last_response(failed, fault == FaultCompletion);
  check_admission(failed_at, failed.pos, what);
  if (behind && fault != FaultCompletion) begin
    running_result = first_event(AxiEventAw, ResultBase, 64'hFFFF_FFFF_FFFF);
    check(failed_at < running_result, {what, ": the fault came after the running job ended"});
  end
  check_error_irq(1'b1, what);
  check_counters(submitted - jobs_before, errors, axi_errors, 0, 0, 0, 0,
                 fault == FaultCompletion, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
endtask

// A load of slot 1 whose read gets an error while jobs run on slot 0.
task load_error_case(logic [1:0] resp);
  logic [31:0] words[];
  logic [31:0] status;
  logic [31:0] dict_id;
  longint unsigned src;
  int unsigned m;
  int unsigned n;
  int unsigned jobs_before;
  string what;
  what = $sformatf("%s on a dictionary-load read", resp == RespSlverr ? "SLVERR" : "DECERR");
  $display("case: %s", what);
  m = 16;
  n = Cfg.lanes;
  snap_counters();
  jobs_before = submitted;
  make_dictionary(m, n, words);
  src = DictBase + DictStride * 15;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  u_mem.add_error_range(src + longint'(m * n * 2), src + longint'(m * n * 2) + 15, resp, 1'b1,
                        1'b0, 1);
  dict_id = $urandom;

  submit_healthy(0, 4);
  submit_healthy(0, 2);
  doorbell();
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {n[15:0], m[15:0]});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, crc_of_words(words));
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
  slot_state[1] = SlotLoading;
  submit_healthy(0, 3);
  doorbell();
  wait_load(status);
  check_eq(status, LoadReadError | (1 << 8), {what, ": LOAD_STATUS"});
  slot_state[1] = SlotFailed;
  check_slot_registers(1);
  check_slot_registers(0);
  u_apb.read_check(RegIrqStatus, IrqLoadDone, IrqLoadDone, {what, ": IRQ_STATUS.LOAD_DONE"});
  u_apb.write(RegIrqStatus, IrqLoadDone);

  // slot 1 refuses jobs, slot 0 keeps serving
  begin
    logic [31:0] pilots[];
    pilots = new[m];
    foreach (pilots[i]) pilots[i] = $urandom;
    submit_job(1, 2, 32'h0, pilots);
    jobs[$].log_source = ErrSrcDescCheck;
  end
  submit_healthy(0, 2);
  doorbell();
  collect_errors();
  expect_dictionary_log(ErrSrcLoadRead, LoadReadError, dict_id, 1, what);
  check_error_irq(1'b1, what);
  check_counters(submitted - jobs_before, 1, 1, 0, 0, 0, 1, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();

  // a good load brings the slot back
  load_random_dictionary(1, 16, Cfg.lanes);
endtask

task test_axi_error_matrix();
  logic [1:0] resp;
  error_setup();
  for (int round = 0; round < 2; round++) begin
    resp = round == 0 ? RespSlverr : RespDecerr;
    matrix_case(FaultDesc, 1'b0, resp);
    matrix_case(FaultDesc, 1'b1, resp);
    matrix_case(FaultPilot, 1'b0, resp);
    matrix_case(FaultPilot, 1'b1, resp);
    matrix_case(FaultResult, 1'b0, resp);
    matrix_case(FaultCompletion, 1'b0, resp);
    matrix_case(FaultCompletion, 1'b1, resp);
    load_error_case(resp);
  end
  $display("axi_error_matrix: worst admission %0d cycles after the last response",
           worst_admission);
  drain_check();
endtask

// PILOT ERROR ON THE PREFETCHED JOB
// The job behind a long job loses its pilots. The next job must be fetched while the long
// job still computes, not after it.
task test_pilot_error_prefetched();
  job_t running;
  job_t failed;
  longint unsigned failed_at;
  longint unsigned next_read;
  longint unsigned running_result;
  error_setup(100, 300, 25);
  for (int round = 0; round < 2; round++) begin
    snap_counters();
    u_mem.clear_events();
    submit_healthy(0, long_k);
    running = jobs[$];
    submit_healthy(1, 2);
    failed = jobs[$];
    u_mem.add_error_range(failed.pilot_addr, pilot_end(failed), round ? RespDecerr : RespSlverr,
                          1'b1, 1'b0, 1);
    expect_fault(failed.pos, StatusPilotReadErr, ErrSrcPilotRead);
    submit_healthy(1, 3);
    submit_healthy(0, 2);
    doorbell();
    collect_errors();

    failed_at = job_last_response(failed, 1'b0);
    next_read = first_event(AxiEventAr, 0, 64'hFFFF_FFFF_FFFF, failed_at);
    running_result = first_event(AxiEventAw, running.result_addr, result_end(running));
    check_admission(failed_at, failed.pos, "pilot error on the prefetched job");
    check(next_read != 0 && next_read < running_result, $sformatf(
          "next job fetched at %0d, only after the running job ended at %0d", next_read,
          running_result));
    check_error_irq(1'b1, "pilot error on the prefetched job");
    check_counters(4, 1, 1, 0, 0, 0, 0, 0, "pilot error on the prefetched job");
    expect_job_log_empty("pilot error on the prefetched job");
    u_mem.clear_error_ranges();
  end
  drain_check();
endtask

// ABORTS
task test_abort_prefetched();
  job_t running;
  job_t victim;
  longint unsigned pilots_in;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  longint unsigned next_read;
  error_setup(40, 120, 10);
  for (int round = 0; round < 2; round++) begin
    string what;
    what = $sformatf("abort of the prefetched job, round %0d", round);
    snap_counters();
    u_mem.clear_events();
    submit_healthy(0, long_k);
    running = jobs[$];
    submit_healthy(1, 3);
    victim = jobs[$];
    expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
    submit_healthy(1, 2);
    submit_healthy(0, 3);
    doorbell();

    // round 0 aborts once the pilots are in, round 1 as soon as its descriptor is read
    if (round == 0)
      wait_event(AxiEventRLast, victim.pilot_addr, pilot_end(victim), pilots_in, what);
    else
      wait_event(AxiEventRLast, sq_entry(victim.pos), sq_entry(victim.pos) + DescBytes - 1,
                 pilots_in, what);
    wait_cycles(round == 0 ? 200 : 5);
    abort_pos(victim.pos, aborted_at);
    collect_errors();

    failed_at = job_last_response(victim, 1'b0);
    if (aborted_at > failed_at) failed_at = aborted_at;
    check_admission(failed_at, victim.pos, what);
    next_read = first_event(AxiEventAr, 0, 64'hFFFF_FFFF_FFFF, failed_at);
    check(next_read < first_event(AxiEventAw, running.result_addr, result_end(running)),
          {what, ": next job fetched only after the running job ended"});
    check_error_irq(1'b1, what);
    check_counters(4, 1, 0, 0, 1, 0, 0, 0, what);
    expect_job_log_empty(what);
  end
  drain_check();
endtask

task test_abort_prefetched_pilots();
  job_t victim;
  job_t next;
  longint unsigned issued;
  longint unsigned aborted_at;
  longint unsigned victim_last;
  longint unsigned next_pilots;
  error_setup(20, 40, 0);
  for (int round = 0; round < 3; round++) begin
    string what;
    what = $sformatf("late pilots of an aborted prefetched job, round %0d", round);
    snap_counters();
    u_mem.clear_events();
    submit_healthy(0, long_k);
    submit_healthy(1 - round % 2, 3);
    victim = jobs[$];
    u_mem.add_delay_range(victim.pilot_addr, pilot_end(victim), 300, 1'b1, 1'b0);
    expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
    submit_healthy(1 - round % 2, 3);
    next = jobs[$];
    submit_healthy(0, 2);
    doorbell();

    wait_event(AxiEventAr, victim.pilot_addr, pilot_end(victim), issued, what);
    wait_cycles(8 + round);
    abort_pos(victim.pos, aborted_at);
    collect_errors();

    victim_last = job_last_response(victim, 1'b0);
    next_pilots = first_event(AxiEventAr, next.pilot_addr, pilot_end(next));
    check(victim_last > aborted_at, {what, ": the victim's pilots came before the abort"});
    check(next_pilots > victim_last, $sformatf(
          "%s: next job's pilot read at %0d before the aborted job's last beat at %0d", what,
          next_pilots, victim_last));
    check_admission(victim_last, victim.pos, what);
    check_error_irq(1'b1, what);
    check_counters(4, 1, 0, 0, 1, 0, 0, 0, what);
    expect_job_log_empty(what);
    u_mem.clear_delay_ranges();
  end
  drain_check();
endtask

// Abort of the running job, of a job whose result is final, and of indices with no job.
task test_abort_running();
  job_t victim;
  job_t completing;
  longint unsigned seen;
  longint unsigned aborted_at;
  longint unsigned failed_at;
  error_setup(20, 60, 10);

  // running job
  snap_counters();
  u_mem.clear_events();
  submit_healthy(0, long_k);
  victim = jobs[$];
  expect_fault(victim.pos, StatusAborted, ErrSrcAbort);
  submit_healthy(1, 2);
  submit_healthy(0, 2);
  submit_healthy(1, 3);
  doorbell();
  wait_event(AxiEventRLast, victim.pilot_addr, pilot_end(victim), seen, "running job pilots");
  wait_cycles(1500);
  abort_pos(victim.pos, aborted_at);
  collect_errors();
  failed_at = job_last_response(victim, 1'b0);
  if (aborted_at > failed_at) failed_at = aborted_at;
  check_admission(failed_at, victim.pos, "abort of the running job");
  check_error_irq(1'b1, "abort of the running job");
  check_counters(4, 1, 0, 0, 1, 0, 0, 0, "abort of the running job");
  expect_job_log_empty("abort of the running job");

  // result final and being written: the abort is ignored
  snap_counters();
  u_mem.clear_events();
  submit_healthy(0, 8);
  completing = jobs[$];
  u_mem.add_delay_range(completing.result_addr, completing.result_addr + 15, 3000, 1'b0, 1'b1);
  submit_healthy(1, 2);
  doorbell();
  wait_event(AxiEventAw, completing.result_addr, result_end(completing), seen,
             "result write of the completing job");
  wait_cycles(20);
  abort_pos(completing.pos, aborted_at);

  // indices with no live job while the other job runs
  abort_pos(victim.pos, aborted_at);
  abort_pos(completing.pos + 100, aborted_at);
  collect_errors();
  check_error_irq(1'b0, "aborts that name no live job");
  check_counters(2, 0, 0, 0, 0, 3, 0, 0, "aborts that name no live job");
  expect_job_log_empty("aborts that name no live job");
  u_mem.clear_delay_ranges();

  // an idle engine
  snap_counters();
  abort_pos(completing.pos + 1, aborted_at);
  wait_cycles(20);
  check_counters(0, 0, 0, 0, 0, 1, 0, 0, "abort on an idle engine");
  drain_check();
endtask

// KILL DURING BACK SUBSTITUTION
// Timing is calibrated on one pair of jobs with a fixed read latency. Identical jobs then
// run with the same timing, so the kill can be placed against the first job's result write,
// which follows its back substitution. B runs in the array meanwhile.
task backsub_pair(int unsigned k, ref logic [31:0] pilots_a[], output job_t first,
                  output job_t second);
  logic [31:0] pilots_b[];
  submit_job(0, k, 32'h0, pilots_a);
  first = jobs[$];
  make_pilots(1, 1, 0.6, 0.02, pilots_b);
  submit_job(1, 1, 32'h0, pilots_b);
  second = jobs[$];
endtask

task test_abort_backsub();
  logic [31:0] pilots[];
  job_t first;
  job_t second;
  longint unsigned pilots_in;
  longint unsigned result_at;
  longint unsigned span;
  longint unsigned aborted_at;
  logic [31:0] first_status;
  int unsigned k;
  int unsigned kills;
  int signed offsets[3] = '{-300, -120, -30};
  error_setup(20, 20, 0);
  k = min2(16, Cfg.k_max);
  make_pilots(0, 6, 0.6, 0.02, pilots);

  // calibration
  u_mem.clear_events();
  backsub_pair(k, pilots, first, second);
  doorbell();
  collect_errors();
  pilots_in = first_event(AxiEventRLast, first.pilot_addr, pilot_end(first));
  result_at = first_event(AxiEventAw, first.result_addr, result_end(first));
  span = result_at - pilots_in;
  $display("back substitution: result write %0d cycles after the pilots", span);

  // aborts
  kills = 0;
  foreach (offsets[i]) begin
    string what;
    what = $sformatf("abort %0d cycles before the result write", -offsets[i]);
    snap_counters();
    u_mem.clear_events();
    backsub_pair(k, pilots, first, second);
    doorbell();
    wait_event(AxiEventRLast, first.pilot_addr, pilot_end(first), pilots_in, what);
    // signed sum, since an int next to an unsigned longint is zero-extended
    wait_until(longint'(pilots_in) + longint'(span) + longint'(offsets[i]) - 3);
    abort_pos(first.pos, aborted_at);
    wait_entry(first_status);
    if (first_status[15:8] == StatusAborted) begin
      expect_fault(first.pos, StatusAborted, ErrSrcAbort);
      kills++;
    end
    $display("%s: first job %s", what, status_name(first_status[15:8]));
    collect_errors();
    check_counters(2, jobs_errors_of(first_status), 0, 0, first_status[15:8] == StatusAborted,
                   first_status[15:8] != StatusAborted, 0, 0, what);
    expect_job_log_empty(what);
  end
  check(kills > 0, "no abort landed before the end of the back substitution");

  // watchdog expiry at the same points, counted from the pilots
  kills = 0;
  foreach (offsets[i]) begin
    string what;
    what = $sformatf("watchdog %0d cycles before the result write", -offsets[i]);
    snap_counters();
    u_mem.clear_events();
    u_apb.write(RegWatchdogLimit, 32'(longint'(span) + longint'(offsets[i])));
    backsub_pair(k, pilots, first, second);
    doorbell();
    wait_event(AxiEventRLast, first.pilot_addr, pilot_end(first), pilots_in, what);
    wait_entry(first_status);
    if (first_status[15:8] == StatusWatchdog) begin
      expect_fault(first.pos, StatusWatchdog, ErrSrcWatchdog);
      kills++;
    end
    $display("%s: first job %s", what, status_name(first_status[15:8]));
    collect_errors();
    check_counters(2, jobs_errors_of(first_status), 0, first_status[15:8] == StatusWatchdog, 0,
                   0, 0, 0, what);
    expect_job_log_empty(what);
  end
  check(kills > 0, "no watchdog expiry landed before the end of the back substitution");
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

function int unsigned jobs_errors_of(logic [31:0] status_word);
  return status_word[15:8] != StatusOk;
endfunction

// Status of the oldest outstanding job, read from its completion entry once written.
task wait_entry(output logic [31:0] status_word);
  logic [127:0] entry;
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(PollInterval);
    entry = u_mem.read128(cq_entry(jobs[0].pos));
    if (cycle - start > 400_000) begin
      fail({job_text(jobs[0]), ": completion entry never written"});
      break;
    end
  end while (entry[63:32] != next_sequence);
  status_word = entry[95:64];
endtask

// WATCHDOG
task test_watchdog_expiry();
  job_t slow;
  longint unsigned slow_last;
  longint unsigned completion_at;
  error_setup(20, 60, 10);
  u_apb.write(RegWatchdogLimit, 5000);

  // pilot read outstanding at expiry
  for (int round = 0; round < 2; round++) begin
    string what;
    what = round == 0 ? "watchdog with a pilot read outstanding" :
        "watchdog with a result write outstanding";
    snap_counters();
    u_mem.clear_events();
    submit_healthy(1, 3);
    slow = jobs[$];
    if (round == 0) begin
      u_mem.add_delay_range(slow.pilot_addr, pilot_end(slow), 20_000, 1'b1, 1'b0);
    end else begin
      u_mem.add_delay_range(slow.result_addr, result_end(slow), 20_000, 1'b0, 1'b1);
      jobs[$].result_unknown = 1'b1;
    end
    expect_fault(slow.pos, StatusWatchdog, ErrSrcWatchdog);
    submit_healthy(1, 2);
    submit_healthy(0, 3);
    submit_healthy(1, 2);
    doorbell();
    collect_errors();

    slow_last = job_last_response(slow, 1'b0);
    completion_at = first_event(AxiEventAw, cq_entry(slow.pos), cq_entry(slow.pos) + 15);
    check(completion_at > slow_last, $sformatf(
          "%s: completion written at %0d before the last response at %0d", what, completion_at,
          slow_last));
    check_admission(slow_last, slow.pos, what);
    check_error_irq(1'b1, what);
    check_counters(4, 1, 0, 1, 0, 0, 0, 0, what);
    expect_job_log_empty(what);
    u_mem.clear_delay_ranges();
  end
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

// 64 jobs back to back with the limit just above the run of one job alone.
task test_watchdog_b2b();
  job_t single;
  longint unsigned own_run;
  int unsigned limit;
  int unsigned count;
  int unsigned k;
  if (!$value$plusargs("JOBS=%d", count)) count = 64;
  error_setup(100, 300, 25);
  k = min2(8, Cfg.k_max);
  u_apb.write(RegWatchdogLimit, 0);

  // one job alone, from its descriptor to its completion
  u_mem.clear_events();
  submit_healthy(0, k);
  single = jobs[$];
  doorbell();
  collect_errors();
  own_run = last_event(AxiEventB, cq_entry(single.pos), cq_entry(single.pos) + 15) -
      first_event(AxiEventRLast, sq_entry(single.pos), sq_entry(single.pos) + DescBytes - 1);
  limit = own_run + own_run / 8;
  $display("watchdog_b2b: one job runs %0d cycles, limit %0d", own_run, limit);
  u_apb.write(RegWatchdogLimit, limit);

  snap_counters();
  for (int unsigned j = 0; j < count; j++) submit_healthy(0, k);
  doorbell();
  collect_errors();
  check_counters(count, 0, 0, 0, 0, 0, 0, 0, "back-to-back jobs under the watchdog");
  check_error_irq(1'b0, "back-to-back jobs under the watchdog");
  expect_job_log_empty("back-to-back jobs under the watchdog");
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

task test_watchdog_slow_predecessor();
  job_t slow;
  error_setup(20, 60, 10);
  u_apb.write(RegWatchdogLimit, 50_000);
  snap_counters();
  u_mem.clear_events();
  submit_healthy(0, 8);
  slow = jobs[$];
  u_mem.add_delay_range(slow.result_addr, slow.result_addr + 15, 60_000, 1'b0, 1'b1);
  expect_fault(slow.pos, StatusWatchdog, ErrSrcWatchdog);
  jobs[$].result_unknown = 1'b1;
  submit_healthy(1, 3);
  submit_healthy(0, 4);
  doorbell();
  collect_errors();
  check_counters(3, 1, 0, 1, 0, 0, 0, 0, "slow predecessor");
  check_error_irq(1'b1, "slow predecessor");
  expect_job_log_empty("slow predecessor");
  u_mem.clear_delay_ranges();
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask

// COMPLETION WRITE ERROR IN THE SECOND LAP
task test_completion_write_error();
  logic [31:0] pilots[];
  int unsigned first_lap;
  error_setup(2, 10, 10);
  load_random_dictionary(0, 8, 16);
  first_lap = RingEntries + 4 - submitted;

  // first lap and a little more
  while (first_lap > 0) begin
    int unsigned batch;
    batch = min2(first_lap, 24);
    for (int unsigned j = 0; j < batch; j++) begin
      make_pilots(0, 1, 0.5, 0.01, pilots);
      submit_job(0, rand_range(1, 2), 32'h0, pilots);
    end
    doorbell();
    collect_errors();
    first_lap -= batch;
  end

  // second lap: an OK job and a refused job lose their completion entries
  snap_counters();
  u_mem.clear_events();
  for (int unsigned j = 0; j < 8; j++) begin
    make_pilots(0, 1, 0.5, 0.01, pilots);
    if (j == 5) begin
      logic [8:0][31:0] desc;
      desc = make_desc($urandom, 8, 16, 0, 0, slot_id[0], pilot_buffer(sq_tail),
                       result_buffer(sq_tail), 32'h0);
      submit_desc(desc, pilots);
      jobs[$].log_source = ErrSrcDescCheck;
    end else begin
      submit_job(0, 2, 32'h0, pilots);
    end
    if (j == 2 || j == 5) begin
      u_mem.add_error_range(cq_entry(jobs[$].pos), cq_entry(jobs[$].pos) + 15,
                            j == 2 ? RespSlverr : RespDecerr, 1'b0, 1'b1, 1);
      jobs[$].cq_error = 1'b1;
    end
  end
  check(jobs[0].pos >= RingEntries, "completion errors fall outside the second lap");
  doorbell();
  collect_errors();
  check_error_irq(1'b1, "completion write errors");
  check_counters(8, 1, 2, 0, 0, 0, 0, 2, "completion write errors");
  expect_job_log_empty("completion write errors");
  u_mem.clear_error_ranges();

  // the ring keeps going
  for (int unsigned j = 0; j < 4; j++) begin
    make_pilots(0, 1, 0.5, 0.01, pilots);
    submit_job(0, 1, 32'h0, pilots);
  end
  doorbell();
  collect_errors();
  drain_check();
endtask

// RESULT WRITE BACKPRESSURE
bit write_stalls_on;

task write_stalls();
  while (write_stalls_on) begin
    case ($urandom % 3)
      0: begin
        u_mem.aw_hold = 1'b1;
        u_mem.w_hold  = 1'b1;
      end
      1: u_mem.aw_hold = 1'b1;
      default: u_mem.w_hold = 1'b1;
    endcase
    wait_cycles(rand_range(500, 4000));
    u_mem.aw_hold = 1'b0;
    u_mem.w_hold  = 1'b0;
    wait_cycles(rand_range(1, 40));
  end
endtask

task test_result_backpressure();
  int unsigned k;
  int unsigned stalls_before;
  error_setup(20, 60, 0);
  k = min2(32, Cfg.k_max);
  snap_counters();
  for (int pair = 0; pair < 3; pair++) begin
    submit_healthy(0, k);
    submit_healthy(1, 1);
  end
  stalls_before = u_mem.write_stall_cycles;
  write_stalls_on = 1'b1;
  fork
    write_stalls();
  join_none
  doorbell();
  collect_errors();
  write_stalls_on = 1'b0;
  wait_cycles(4100);
  $display("result_backpressure: writes held off for %0d cycles",
           u_mem.write_stall_cycles - stalls_before);
  check(u_mem.write_stall_cycles - stalls_before > 6 * 500,
        "result writes were hardly held off, the test missed its window");
  check_counters(6, 0, 0, 0, 0, 0, 0, 0, "result backpressure");
  check_error_irq(1'b0, "result backpressure");
  drain_check();
endtask

// RESET IN MID-TRAFFIC
// The doorbell is posted one edge before the release, so its setup phase is the first
// cycle after reset.
task reset_with_doorbell(int unsigned cycles, int unsigned tail);
  fork
    reset_dut(cycles);
    begin
      @(posedge clk);
      repeat (cycles - 1) @(posedge clk);
      u_apb.write(RegSqTail, tail);
    end
  join
endtask

task test_reset_traffic();
  logic [31:0] words[];
  logic [31:0] value;
  longint unsigned seen;
  int unsigned count;
  int unsigned m;
  m = min2(64, Cfg.m_max);
  for (int round = 0; round < 2; round++) begin
    error_setup(20, 80, 20);

    // a long load of slot 1 streams beside the jobs on slot 0
    make_dictionary(m, 4 * Cfg.lanes, words);
    foreach (words[i]) u_mem.write32(DictBase + longint'(i) * 4, words[i]);
    u_apb.write(RegLoadSrcLo, DictBase[31:0]);
    u_apb.write(RegLoadSrcHi, 0);
    u_apb.write(RegLoadShape, {16'(4 * Cfg.lanes), 16'(m)});
    u_apb.write(RegLoadCrc, crc_of_words(words));
    u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
    wait_event(AxiEventRLast, DictBase, DictBase + 64'hFFFFF, seen, "first load read");
    for (int j = 0; j < 6; j++) submit_healthy(0, 4);
    doorbell();
    wait_event(AxiEventRLast, jobs[0].pilot_addr, pilot_end(jobs[0]), seen, "first job pilots");
    wait_cycles(rand_range(1, 1500));
    u_apb.read_check(RegStatus, 32'h3, 32'h3, "STATUS busy with jobs and a load");

    count = rand_range(1, 5);
    $display("reset at cycle %0d with %0d jobs outstanding and a load running", cycle,
             submitted - completed);
    reset_with_doorbell(rand_range(1, 6), count);
    completions_ok = 0;
    completions_error = 0;
    u_apb.read_check(RegSqTail, count, 32'hFFFF_FFFF, "SQ_TAIL written in the first cycle");
    reset_values("after reset in mid-traffic");

    // the early doorbell is served once the ring is set up and the engine enabled
    host_init(1'b0);
    load_random_dictionary(0, 16, Cfg.lanes);
    for (int unsigned j = 0; j < count; j++) submit_healthy(0, 3);
    u_apb.write(RegCtrl, 32'h1);
    collect_errors();
    for (int j = 0; j < 3; j++) submit_healthy(0, 2);
    doorbell();
    collect_errors();
    drain_check();
    reset_dut(3);
  end
endtask

task reset_values(string what);
  u_apb.read_check(RegCtrl, 0, 32'hFFFF_FFFF, {"CTRL ", what});
  u_apb.read_check(RegStatus, 0, 32'hFFFF_FFFF, {"STATUS ", what});
  u_apb.read_check(RegSqBaseLo, 0, 32'hFFFF_FFFF, {"SQ_BASE_LO ", what});
  u_apb.read_check(RegSqBaseHi, 0, 32'hFFFF_FFFF, {"SQ_BASE_HI ", what});
  u_apb.read_check(RegSqHead, 0, 32'hFFFF_FFFF, {"SQ_HEAD ", what});
  u_apb.read_check(RegCqBaseLo, 0, 32'hFFFF_FFFF, {"CQ_BASE_LO ", what});
  u_apb.read_check(RegCqBaseHi, 0, 32'hFFFF_FFFF, {"CQ_BASE_HI ", what});
  u_apb.read_check(RegCqTail, 0, 32'hFFFF_FFFF, {"CQ_TAIL ", what});
  u_apb.read_check(RegCqHead, 0, 32'hFFFF_FFFF, {"CQ_HEAD ", what});
  u_apb.read_check(RegIrqStatus, 0, 32'hFFFF_FFFF, {"IRQ_STATUS ", what});
  u_apb.read_check(RegIrqEnable, 0, 32'hFFFF_FFFF, {"IRQ_ENABLE ", what});
  u_apb.read_check(RegWatchdogLimit, 32'h000F_4240, 32'hFFFF_FFFF, {"WATCHDOG_LIMIT ", what});
  u_apb.read_check(RegPivotThreshold, 32'h3A80_0000, 32'hFFFF_FFFF, {"PIVOT_THRESHOLD ", what});
  u_apb.read_check(RegRejectLimit, 4, 32'hFFFF_FFFF, {"REJECT_LIMIT ", what});
  u_apb.read_check(RegStallRatio, 0, 32'hFFFF_FFFF, {"STALL_RATIO ", what});
  u_apb.read_check(RegCqSequence, 1, 32'hFFFF_FFFF, {"CQ_SEQUENCE ", what});
  u_apb.read_check(RegLoadSrcLo, 0, 32'hFFFF_FFFF, {"LOAD_SRC_LO ", what});
  u_apb.read_check(RegLoadShape, 0, 32'hFFFF_FFFF, {"LOAD_SHAPE ", what});
  u_apb.read_check(RegLoadCrc, 0, 32'hFFFF_FFFF, {"LOAD_CRC ", what});
  u_apb.read_check(RegLoadStatus, 0, 32'hFFFF_FFFF, {"LOAD_STATUS ", what});
  u_apb.read_check(RegSlot0State, SlotEmpty, 32'hFFFF_FFFF, {"SLOT0_STATE ", what});
  u_apb.read_check(RegSlot1State, SlotEmpty, 32'hFFFF_FFFF, {"SLOT1_STATE ", what});
  u_apb.read_check(RegErrlogStatus, 0, 32'hFFFF_FFFF, {"ERRLOG_STATUS ", what});
  foreach (counter_regs[i])
    u_apb.read_check(counter_regs[i], 0, 32'hFFFF_FFFF, $sformatf("counter 0x%03h %s",
                     counter_regs[i], what));
  u_apb.read_check(RegScrubInterval, 0, 32'hFFFF_FFFF, {"SCRUB_INTERVAL ", what});
endtask
