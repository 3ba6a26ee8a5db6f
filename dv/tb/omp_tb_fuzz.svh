// RANDOM FAULT TEST STATE
localparam int unsigned FuzzActAbort = 0;
localparam int unsigned FuzzActLoadStart = 1;
localparam int unsigned FuzzActLoadAbort = 2;
localparam int unsigned FuzzActFault = 3;
localparam int unsigned FuzzNoJob = 1024;  // abort arguments from here on name no job

localparam int unsigned FuzzLoadOk = 0;
localparam int unsigned FuzzLoadCrc = 1;
localparam int unsigned FuzzLoadReadError = 2;
localparam int unsigned FuzzLoadAbort = 3;

// The watchdog count starts no earlier than the doorbell. The slack covers the APB write
// of the doorbell and the synchronization of the count start.
localparam int unsigned FuzzWatchdogSlack = 16;

typedef struct {
  bit              desc_error;
  bit              pilot_error;
  bit              result_error;
  bit              racing;       // on the slot a load may claim before its check
  longint unsigned rung;         // memory cycle of its doorbell
  longint unsigned aborted_at;   // memory cycle before the abort write naming it, 0 for none
  longint unsigned aborted_done; // memory cycle after that write
  logic [127:0]    entry;
} fuzz_plan_t;

typedef struct {
  longint unsigned due;
  int unsigned     kind;
  int unsigned     arg;
} fuzz_action_t;

// A double-bit fault that jobs in flight between start and stop may read.
typedef struct {
  ram_e            ram;
  int unsigned     slot;
  longint unsigned start;
  longint unsigned stop;
  bit              open;
} fuzz_window_t;

fuzz_plan_t      fuzz_plan        [int unsigned];  // by ring position
job_t            fuzz_jobs        [$];  // jobs of the round in ring order
int unsigned     fuzz_seen;  // completions collected in the round
fuzz_action_t    fuzz_actions     [$];
fuzz_window_t    fuzz_windows     [$];
log_entry_t      fuzz_job_log     [$];
log_entry_t      fuzz_rstore_log  [$];
log_entry_t      fuzz_dict_log    [$];
int unsigned     fuzz_log_count;  // entries popped in the round
int unsigned     fuzz_lost_start;
int unsigned     fuzz_lost;
int unsigned     fuzz_bits        [RamCount];  // bits of the fault armed in the round, 0 for none
int unsigned     fuzz_fault_slot;
int unsigned     fuzz_fault_bank;
int unsigned     fuzz_fault_addr;
logic     [31:0] fuzz_fault_dict_id;
bit              fuzz_load_planned;
int unsigned     fuzz_load_plan;
int unsigned     fuzz_load_beats;
int unsigned     fuzz_load_status;
bit              fuzz_loadbuf_fault;
int unsigned     fuzz_abort_writes;
longint unsigned fuzz_watchdog;
int unsigned     fuzz_source_count[32];
int unsigned     fuzz_min_m;
int unsigned     fuzz_scrub_interval;
int unsigned     fuzz_dict_readers;  // jobs that may have read the faulty dictionary word
int unsigned     fuzz_scrub_entries;

// totals over the test
int unsigned     fuzz_jobs_checked;
int unsigned     fuzz_outcomes    [int unsigned];
int unsigned     fuzz_loads_run;
int unsigned     fuzz_faults_armed;
int unsigned     fuzz_aborts_sent;
int unsigned     fuzz_admissions;
longint unsigned fuzz_worst_admission;

// SUBMISSION
// A job whose descriptor fails its check, by a bad field or by a dictionary ID the slot
// does not hold.
task fuzz_submit_broken(int unsigned slot, bit mismatch);
  logic [8:0][31:0] desc;
  logic [31:0] pilots[];
  int unsigned kmax;
  kmax = min2(Cfg.k_max, min2(slot_m[slot], slot_n[slot]));
  make_pilots(slot, 1, 0.5, 0.0, pilots);
  desc = make_desc($urandom, slot_m[slot], slot_n[slot], rand_range(1, kmax), slot, slot_id[slot],
                   pilot_buffer(sq_tail), result_buffer(sq_tail), 32'h0);
  if (mismatch) begin
    desc[3] ^= 32'h1 << ($urandom % 32);
  end else begin
    case ($urandom % 5)
      0: desc[2][7:0] = 8'd0;
      1: desc[2][9+$urandom%23] = 1'b1;
      2: desc[8] = chance(50) ? 32'h7FC0_0000 : 32'h7F80_0000;
      3: desc[8] = 32'hBF80_0000;
      default: desc[4] |= 32'h4;
    endcase
  end
  submit_desc(desc, pilots);
endtask

task fuzz_submit(int unsigned slot, bit racing);
  job_t job;
  fuzz_plan_t plan;
  int unsigned pick;
  logic [1:0] resp;
  pick = $urandom % 100;
  if (slot_state[slot] == SlotValid && pick < 5) fuzz_submit_broken(slot, 1'b0);
  else if (slot_state[slot] == SlotValid && pick < 9) fuzz_submit_broken(slot, 1'b1);
  else submit_random_job(slot);
  job = jobs.pop_back();
  plan = '{default: '0};
  plan.racing = racing;

  // AXI errors on one transfer of the job, each on its first beat
  resp = chance(50) ? RespSlverr : RespDecerr;
  pick = $urandom % 100;
  if (pick < 4) begin
    plan.desc_error = 1'b1;
    u_mem.add_error_range(sq_entry(job.pos), sq_entry(job.pos) + 15, resp, 1'b1, 1'b0, 1);
  end else if (pick < 9) begin
    plan.pilot_error = 1'b1;
    u_mem.add_error_range(job.pilot_addr, job.pilot_addr + 15, resp, 1'b1, 1'b0, 1);
  end else if (pick < 14 && job.result_in_range) begin
    plan.result_error = 1'b1;
    u_mem.add_error_range(job.result_addr, job.result_addr + 15, resp, 1'b0, 1'b1, 1);
  end
  if (chance(5)) begin
    job.cq_error = 1'b1;
    u_mem.add_error_range(cq_entry(job.pos), cq_entry(job.pos) + 15, resp, 1'b0, 1'b1, 1);
  end
  fuzz_plan[job.pos] = plan;
  fuzz_jobs.push_back(job);
endtask

// Long stretches of AW or W ready held low, beside the random withholding.
bit fuzz_stalls_on;
int unsigned fuzz_stall_round;

task fuzz_write_stalls(int unsigned round);
  while (fuzz_stalls_on && fuzz_stall_round == round) begin
    case ($urandom % 3)
      0: begin
        u_mem.aw_hold = 1'b1;
        u_mem.w_hold  = 1'b1;
      end
      1: u_mem.aw_hold = 1'b1;
      default: u_mem.w_hold = 1'b1;
    endcase
    wait_cycles(rand_range(20, 800));
    u_mem.aw_hold = 1'b0;
    u_mem.w_hold  = 1'b0;
    wait_cycles(rand_range(1, 300));
  end
endtask

// Cycles of the reads of each faulty word, printed with the round.
longint unsigned fuzz_read_cycles[RamCount][$];

task fuzz_watch_reads();
  forever begin
    @(negedge clk);
    for (int unsigned r = 0; r < RamCount; r++)
    if (faults[r].faulty && ram_rd[r] && ram_rd_addr[r] == faults[r].addr)
      fuzz_read_cycles[r].push_back(u_mem.cycle);
  end
endtask

// SHAPES
function void fuzz_shape(output int unsigned m, output int unsigned n);
  int unsigned cap;
  if (!$value$plusargs("FUZZ_ENTRIES=%d", cap)) cap = 8192;
  random_shape(m, n);
  if (m * n > cap) n = cap / m > 0 ? cap / m : 1;
endfunction

// ACTIONS
// Aborts, load starts and fault arming run from the collecting process at their due
// cycle, because the APB model serves one caller at a time.
task fuzz_schedule(longint unsigned due, int unsigned kind, int unsigned arg);
  fuzz_action_t action;
  int index;
  action = '{due, kind, arg};
  index = fuzz_actions.size();
  while (index > 0 && fuzz_actions[index-1].due > due) index--;
  fuzz_actions.insert(index, action);
endtask

task fuzz_do_actions();
  while (fuzz_actions.size() != 0 && fuzz_actions[0].due <= u_mem.cycle) begin
    fuzz_action_t action;
    action = fuzz_actions.pop_front();
    case (action.kind)
      FuzzActAbort: begin
        longint unsigned issued;
        issued = u_mem.cycle;
        u_apb.write(RegAbort, action.arg % 256);
        if (action.arg < FuzzNoJob) begin
          fuzz_plan[action.arg].aborted_at = issued;
          fuzz_plan[action.arg].aborted_done = u_mem.cycle;
        end
        fuzz_abort_writes++;
        fuzz_aborts_sent++;
      end
      FuzzActLoadStart: begin
        trigger_load();
        fuzz_loads_run++;
        if (fuzz_loadbuf_fault) fuzz_arm(RamLoadBuf, action.arg);
      end
      FuzzActLoadAbort: u_apb.write(RegLoadCtrl, LoadCtrlAbort);
      default: fuzz_arm(ram_e'(action.arg / 4), action.arg % 4);
    endcase
  end
endtask

// FAULT INJECTION
task fuzz_arm(ram_e ram, int unsigned bits);
  logic [CodeW-1:0] mask;
  int unsigned slot;
  int unsigned full;
  int unsigned atom;
  int unsigned row;
  slot = 0;
  if (fuzz_bits[ram] != 0) return;
  if (ram == RamPilot && bits == 1 && fuzz_min_m < 8) bits = 2;
  mask = random_mask(bits);
  case (ram)
    RamDict: begin
      // a full atom group of a VALID slot that no load of the round rewrites
      slot = $urandom % 2;
      if (slot_state[slot] != SlotValid || (fuzz_load_planned && slot == load_slot)) slot = 1 - slot;
      if (slot_state[slot] != SlotValid || (fuzz_load_planned && slot == load_slot)) return;
      full = (slot_n[slot] / Cfg.lanes) * Cfg.lanes;
      if (full == 0) return;
      atom = $urandom % full;
      row  = $urandom % slot_m[slot];
      dict_location(slot, slot_m[slot], row, atom, fuzz_fault_bank, fuzz_fault_addr);
      fuzz_fault_slot = slot;
      fuzz_fault_dict_id = slot_id[slot];
      arm_fault(RamDict, fuzz_fault_bank, fuzz_fault_addr, 0, mask);
    end
    RamQStore:
    arm_fault(RamQStore, 0, 0, $urandom % min2(Cfg.lanes, fuzz_min_m), mask, TrigWrite, RamQStore,
              -1, rand_range(1, 12), 1'b1);
    RamPilot:
    arm_fault(RamPilot, 0, 0, 0, mask, TrigWrite, RamPilot, -1, rand_range(1, 6), 1'b1);
    RamRStore:
    arm_fault(RamRStore, 0, 0, $urandom % 2, mask, TrigWrite, RamRStore, -1, rand_range(1, 8),
              1'b1);
    default: begin
      // never the last beat, which may be partly past the dictionary
      if (fuzz_load_beats < 3) return;
      arm_fault(RamLoadBuf, 0, 0, $urandom % LoadRowWords, mask, TrigWrite, RamLoadBuf, -1,
                rand_range(1, min2(8, fuzz_load_beats - 2)), 1'b1);
    end
  endcase
  fuzz_bits[ram] = bits;
  fuzz_faults_armed++;
  if (bits == 2) fuzz_windows.push_back('{ram, slot, u_mem.cycle, 0, 1'b1});
endtask

// A window closes once its word has been rewritten or repaired.
function void fuzz_track_windows();
  foreach (fuzz_windows[i]) begin
    ram_e ram;
    ram = fuzz_windows[i].ram;
    if (fuzz_windows[i].open && !faults[ram].armed && !faults[ram].pending &&
        !faults[ram].faulty && faults[ram].flips > 0) begin
      fuzz_windows[i].open = 1'b0;
      fuzz_windows[i].stop = u_mem.cycle;
    end
  end
endfunction

function bit fuzz_ecc_overlap(int unsigned slot, longint unsigned first, longint unsigned last);
  foreach (fuzz_windows[i]) begin
    if (fuzz_windows[i].ram == RamLoadBuf) continue;
    if (fuzz_windows[i].ram == RamDict && fuzz_windows[i].slot != slot) continue;
    if (fuzz_windows[i].start <= last && (fuzz_windows[i].open || fuzz_windows[i].stop >= first))
      return 1'b1;
  end
  return 1'b0;
endfunction

// COLLECTION
task fuzz_collect(output bit progress);
  logic [31:0] tail;
  progress = 1'b0;
  u_apb.peek(RegCqTail, tail);
  tail = tail & 32'h1FF;
  if (((tail - cq_head) & 32'h1FF) > fuzz_jobs.size() - fuzz_seen)
    fail($sformatf("CQ_TAIL %0d runs ahead of the %0d outstanding jobs", tail,
                   fuzz_jobs.size() - fuzz_seen));
  while (cq_head != tail && fuzz_seen < fuzz_jobs.size()) begin
    fuzz_plan[fuzz_jobs[fuzz_seen].pos].entry = u_mem.read128(cq_entry(cq_head));
    fuzz_seen++;
    cq_head = (cq_head + 1) % 512;
    completed++;
    progress = 1'b1;
  end
  if (progress) begin
    last_completion_cycle = cycle;
    u_apb.write(RegIrqStatus, IrqCompletion);
    u_apb.write(RegCqHead, cq_head);
  end
endtask

task fuzz_pop_log();
  logic [31:0] status;
  log_entry_t entry;
  u_apb.peek(RegErrlogStatus, status);
  fuzz_lost = status[31:16];
  for (int unsigned i = 0; i < status[4:0]; i++) begin
    u_apb.peek(RegErrlogEntry0, entry.word0);
    u_apb.peek(RegErrlogEntry1, entry.word1);
    u_apb.peek(RegErrlogEntry2, entry.word2);
    u_apb.write(RegErrlogPop, 32'h0);
    fuzz_log_count++;
    if (entry.word0[16]) fuzz_dict_log.push_back(entry);
    else if (entry.word0[28:24] == ErrSrcRStoreEcc) fuzz_rstore_log.push_back(entry);
    else fuzz_job_log.push_back(entry);
  end
endtask

task fuzz_run();
  bit progress;
  longint unsigned last_progress;
  last_progress = u_mem.cycle;
  while (fuzz_seen < fuzz_jobs.size() || fuzz_actions.size() != 0 || load_running) begin
    fuzz_do_actions();
    fuzz_track_windows();
    fuzz_collect(progress);
    fuzz_pop_log();
    poll_load();
    if (progress) last_progress = u_mem.cycle;
    if (u_mem.cycle - last_progress > 2_000_000) begin
      fail($sformatf("no completion for 2,000,000 cycles, %0d of %0d jobs of the round completed",
                     fuzz_seen, fuzz_jobs.size()));
      finish_test();
    end
    wait_cycles(rand_range(2, 16));
  end
endtask

// OUTCOMES
function longint unsigned fuzz_completion_write(job_t job, longint unsigned after);
  foreach (u_mem.events[i])
  if (u_mem.events[i].kind == AxiEventAw && u_mem.events[i].addr == cq_entry(job.pos) &&
      u_mem.events[i].cycle >= after)
    return u_mem.events[i].cycle;
  return 0;
endfunction

// Statuses the specification allows for a job, given what was planned and what the
// timing of its kills and faults left open.
function logic [15:0] fuzz_legal(job_t job, fuzz_plan_t plan, longint unsigned done_at);
  logic [15:0] legal;
  int unsigned base;
  legal = '0;
  base  = job.status;
  if (plan.desc_error) base = StatusDescReadErr;
  else if (base == StatusOk && plan.pilot_error) base = StatusPilotReadErr;
  else if (base == StatusOk && plan.result_error) base = StatusResultWriteErr;
  legal[base] = 1'b1;
  if (plan.racing && !plan.desc_error) begin
    legal[StatusDictNotReady] = 1'b1;
    if (fuzz_load_status == LoadOk) legal[StatusDictMismatch] = 1'b1;
  end
  if (plan.aborted_at != 0 && plan.aborted_at <= done_at) legal[StatusAborted] = 1'b1;
  if (fuzz_watchdog != 0 && done_at + FuzzWatchdogSlack >= plan.rung + fuzz_watchdog)
    legal[StatusWatchdog] = 1'b1;
  if (!plan.desc_error && !plan.pilot_error && job.status == StatusOk &&
      fuzz_ecc_overlap(job.slot, plan.rung, done_at))
    legal[StatusEccUncorrectable] = 1'b1;
  return legal;
endfunction

function string fuzz_legal_text(logic [15:0] legal);
  string text = "";
  for (int unsigned s = 0; s < 16; s++)
  if (legal[s]) text = {text, text == "" ? "" : " ", status_name(s)};
  return text;
endfunction

function int unsigned fuzz_source_status(int unsigned source);
  case (source)
    ErrSrcDescRead: return StatusDescReadErr;
    ErrSrcPilotRead: return StatusPilotReadErr;
    ErrSrcResultWrite: return StatusResultWriteErr;
    ErrSrcDictEcc, ErrSrcQStoreEcc, ErrSrcPilotEcc, ErrSrcRStoreEcc: return StatusEccUncorrectable;
    ErrSrcWatchdog: return StatusWatchdog;
    ErrSrcAbort: return StatusAborted;
    default: return 0;
  endcase
endfunction

function bit fuzz_first_source(int unsigned status, int unsigned source);
  case (status)
    StatusDescInvalid, StatusDictNotReady, StatusDictMismatch: return source == ErrSrcDescCheck;
    StatusEccUncorrectable:
    return source inside {ErrSrcDictEcc, ErrSrcQStoreEcc, ErrSrcPilotEcc, ErrSrcRStoreEcc};
    default: return fuzz_source_status(source) == status;
  endcase
endfunction

// The job's entries in the log: the ones in front with its ring index, and any R store
// entry, which is pushed when found and so may come early.
task fuzz_check_log(job_t job, fuzz_plan_t plan, int unsigned status, logic [15:0] legal,
                    ref log_entry_t segment[$], input int unsigned rstore, input string name);
  logic [31:0] allowed;
  logic [31:0] seen;
  allowed = '0;
  seen = '0;
  if (!plan.desc_error && (job.status != StatusOk || plan.racing)) allowed[ErrSrcDescCheck] = 1'b1;
  allowed[ErrSrcDescRead] = plan.desc_error;
  allowed[ErrSrcPilotRead] = plan.pilot_error;
  allowed[ErrSrcResultWrite] = plan.result_error;
  allowed[ErrSrcCompletionWrite] = job.cq_error;
  allowed[ErrSrcAbort] = legal[StatusAborted];
  allowed[ErrSrcWatchdog] = legal[StatusWatchdog];
  if (legal[StatusEccUncorrectable]) begin
    allowed[ErrSrcDictEcc] = 1'b1;
    allowed[ErrSrcQStoreEcc] = 1'b1;
    allowed[ErrSrcPilotEcc] = 1'b1;
  end
  // an OK job logs nothing but a failed completion write
  if (status == StatusOk) allowed = job.cq_error ? 32'h1 << ErrSrcCompletionWrite : '0;

  foreach (segment[i]) begin
    int unsigned source;
    int unsigned code;
    source = segment[i].word0[28:24];
    code = segment[i].word0[7:0];
    check_eq({segment[i].word0[31:29], segment[i].word0[23:17]}, 0, {
             name, ": error-log reserved bits"});
    check_eq(segment[i].word2, 0, {name, ": error-log detail"});
    if (!plan.desc_error) check_eq(segment[i].word1, job.tag, {name, ": error-log tag"});
    if (!allowed[source] || seen[source])
      fail($sformatf(
           "%s: error-log entry %0d has source 0x%02h (code 0x%02h), allowed here 0x%08h%s",
           name,
           i,
           source,
           code,
           allowed,
           seen[source] ? ", and it came twice" : ""
           ));
    else checks_passed++;
    seen[source] = 1'b1;
    fuzz_source_count[source]++;
    if (source == ErrSrcCompletionWrite)
      check_eq(code, status, {name, ": completion-write entry carries the status"});
    else if (source == ErrSrcDescCheck)
      check(code inside {StatusDescInvalid, StatusDictNotReady, StatusDictMismatch}, $sformatf(
            "%s: descriptor-check entry with code 0x%02h", name, code));
    else check_eq(code, fuzz_source_status(source), {name, ": error-log code of its source"});
    if (source == ErrSrcCompletionWrite)
      check(i == segment.size() - 1, {name, ": completion-write entry is not the job's last"});
  end
  if (job.cq_error) check(seen[ErrSrcCompletionWrite], {name, ": failed completion write not logged"});

  // the first fault decides the status
  if (status != StatusOk) begin
    if (rstore != 0 && status == StatusEccUncorrectable) begin
      checks_passed++;
    end else if (segment.size() == 0) begin
      if (status == StatusEccUncorrectable && fuzz_lost != fuzz_lost_start) checks_passed++;
      else fail($sformatf("%s: completed %s with no error-log entry", name, status_name(status)));
    end else begin
      if (!fuzz_first_source(status, segment[0].word0[28:24]) ||
          (segment[0].word0[28:24] != ErrSrcCompletionWrite && segment[0].word0[7:0] != status))
        fail($sformatf(
             "%s: completed %s, but its first error-log entry has source 0x%02h and code 0x%02h",
             name,
             status_name(
                 status
             ),
             segment[0].word0[28:24],
             segment[0].word0[7:0]
             ));
      else checks_passed++;
    end
  end
endtask

// Next job read after a failure. A failure between low and high bounds the read to
// AdmissionBound cycles after high, counted from the first job read after low.
task fuzz_admission(longint unsigned low, longint unsigned high, job_t job, string name);
  longint unsigned next_read;
  next_read = 0;
  foreach (u_mem.events[i]) begin
    if (u_mem.events[i].kind == AxiEventAr && u_mem.events[i].cycle > low &&
        u_mem.events[i].id inside {AxiIdDesc, AxiIdPilot}) begin
      next_read = u_mem.events[i].cycle;
      break;
    end
  end
  fuzz_admissions++;
  if (next_read == 0) begin
    for (int unsigned pos = (job.pos + 1) % 512; pos != sq_tail; pos = (pos + 1) % 512)
      check(first_event(AxiEventAr, sq_entry(pos), sq_entry(pos)) != 0, $sformatf(
            "%s: ring position %0d never fetched after the failure", name, pos));
    return;
  end
  if (next_read > high && next_read - high > fuzz_worst_admission)
    fuzz_worst_admission = next_read - high;
  if (next_read > high + AdmissionBound)
    fail($sformatf(
         "%s: next job read at %0d, %0d cycles after the failure (at %0d to %0d), bound %0d",
         name,
         next_read,
         next_read - high,
         low,
         high,
         AdmissionBound
         ));
  else checks_passed++;
endtask

task fuzz_judge(job_t job);
  fuzz_plan_t plan;
  log_entry_t segment[$];
  logic [127:0] entry;
  logic [15:0] legal;
  longint unsigned done_at;
  longint unsigned last;
  int unsigned status;
  int unsigned rstore;
  string name;
  job_t copy;

  plan = fuzz_plan[job.pos];
  entry = plan.entry;
  name = job_text(job);
  done_at = fuzz_completion_write(job, plan.rung);
  if (done_at == 0) begin
    fail({name, ": no completion-entry write seen on AW"});
    done_at = u_mem.cycle;
  end
  legal = fuzz_legal(job, plan, done_at);

  while (fuzz_job_log.size() != 0 && fuzz_job_log[0].word0[15:8] == job.pos % 256)
    segment.push_back(fuzz_job_log.pop_front());
  rstore = 0;
  for (int i = fuzz_rstore_log.size() - 1; i >= 0; i--) begin
    if (fuzz_rstore_log[i].word0[15:8] == job.pos % 256) begin
      check(legal[StatusEccUncorrectable], {name, ": R store error logged for a job that could not read one"});
      check_eq(fuzz_rstore_log[i].word0[7:0], StatusEccUncorrectable, {name, ": R store entry code"});
      if (!plan.desc_error) check_eq(fuzz_rstore_log[i].word1, job.tag, {name, ": R store entry tag"});
      fuzz_source_count[ErrSrcRStoreEcc]++;
      fuzz_rstore_log.delete(i);
      rstore++;
    end
  end

  // status, from the entry or, where the entry write failed, from the log
  if (job.cq_error) begin
    status = 8'hFF;
    foreach (segment[i])
    if (segment[i].word0[28:24] == ErrSrcCompletionWrite) status = segment[i].word0[7:0];
    if (entry[63:32] == next_sequence) fail({name, ": completion entry written although its write failed"});
    else checks_passed++;
    check(entry[95] != (job.pos < 256), {name, ": stale entry shows the current phase"});
    check_q_capture(job, status);
    next_sequence++;
  end else begin
    status = entry[79:72];
  end
  fuzz_outcomes[status]++;
  fuzz_jobs_checked++;
  if (legal[StatusEccUncorrectable] && job.slot == fuzz_fault_slot) fuzz_dict_readers++;
  $display("   %s: %s, allowed %s", name, status_name(status), fuzz_legal_text(legal));
  if (!legal[status])
    fail($sformatf(
         "%s: completed %s, allowed %s (planned%s%s%s%s%s%s)",
         name,
         status_name(
             status
         ),
         fuzz_legal_text(
             legal
         ),
         plan.desc_error ? " descriptor error" : "",
         plan.pilot_error ? " pilot error" : "",
         plan.result_error ? " result error" : "",
         job.cq_error ? " completion error" : "",
         plan.racing ? " load race" : "",
         plan.aborted_at != 0 ? $sformatf(" abort at %0d", plan.aborted_at) : ""
         ));
  else checks_passed++;

  // entry and result buffer
  copy = job;
  if (job.cq_error) begin
    if (status == StatusOk && job.result_in_range) check_result(job);
  end else if (status == StatusOk && legal[StatusOk]) begin
    check_completion(entry, copy);
  end else if (status == StatusResultWriteErr && plan.result_error && !legal[StatusWatchdog]) begin
    copy.status = StatusResultWriteErr;
    copy.result_error = 1'b1;
    check_completion(entry, copy);
  end else begin
    copy.status = status;
    copy.status_only = 1'b1;
    copy.tag_known = !plan.desc_error;
    copy.result_unknown = !(status inside {StatusDescInvalid, StatusDictNotReady,
                                           StatusDictMismatch, StatusDescReadErr,
                                           StatusPilotReadErr});
    copy.log_source = copy.result_unknown ? 0 : 1;
    check_completion(entry, copy);
  end
  if (status == StatusOk) completions_ok++;
  else completions_error++;

  fuzz_check_log(job, plan, status, legal, segment, rstore, name);

  // Next job read after a failed job. A job that failed once it had begun its result write
  // had left the array, so its failure frees no place and makes no read due.
  last = job_last_response(job, 1'b0);
  if (first_event(AxiEventAw, job.result_addr, result_end(job)) == 0) begin
    case (status)
      StatusDescReadErr, StatusPilotReadErr: fuzz_admission(last, last, job, name);
      StatusAborted:
      fuzz_admission(last > plan.aborted_at ? last : plan.aborted_at,
                     last > plan.aborted_done ? last : plan.aborted_done, job, name);
      StatusWatchdog:
      fuzz_admission(last > plan.rung + fuzz_watchdog ? last : plan.rung + fuzz_watchdog,
                     last > done_at ? last : done_at, job, name);
      default: ;
    endcase
  end
endtask

// Dictionary entries: the failed load's own, and scrubber reports of a double-bit word.
task fuzz_check_dict_log(string what);
  int unsigned load_entries;
  load_entries = 0;
  fuzz_scrub_entries = fuzz_scrub_reports();
  foreach (fuzz_dict_log[i]) begin
    logic [31:0] word0;
    int unsigned source;
    word0  = fuzz_dict_log[i].word0;
    source = word0[28:24];
    check_eq({word0[31:29], word0[23:17], word0[15:8]}, 0, {what, ": dictionary entry reserved bits and ring index"});
    if (source == ErrSrcScrubber) begin
      check(fuzz_bits[RamDict] == 2, $sformatf(
            "%s: scrubber report %08h %08h %08h with no double-bit dictionary word", what, word0,
            fuzz_dict_log[i].word1, fuzz_dict_log[i].word2));
      check_eq(word0[7:0], 8'h07, {what, ": scrubber report code"});
      check_eq(fuzz_dict_log[i].word1, fuzz_fault_dict_id, {what, ": scrubber report dictionary ID"});
      check_eq(fuzz_dict_log[i].word2, {16'(fuzz_fault_addr), 7'd0, 8'(fuzz_fault_bank),
                                        1'(fuzz_fault_slot)}, {
               what, ": scrubber report slot, bank and address"});
    end else begin
      int unsigned expected;
      case (fuzz_load_status)
        LoadCrcError: expected = ErrSrcLoadCrc;
        LoadReadError: expected = fuzz_load_plan == FuzzLoadReadError ? ErrSrcLoadRead : ErrSrcLoadBufEcc;
        LoadAborted: expected = ErrSrcLoadAbort;
        default: expected = 0;
      endcase
      check_eq(source, expected, $sformatf("%s: dictionary entry source, load status %0d", what,
                                           fuzz_load_status));
      check_eq(word0[7:0], fuzz_load_status, {what, ": load entry code"});
      check_eq(fuzz_dict_log[i].word1, load_id, {what, ": load entry dictionary ID"});
      check_eq(fuzz_dict_log[i].word2, load_slot, {what, ": load entry slot"});
      fuzz_source_count[source]++;
      load_entries++;
    end
  end
  if (fuzz_load_planned) begin
    check_eq(load_entries, fuzz_load_status != LoadOk, {what, ": entries of the load"});
  end else check_eq(load_entries, 0, {what, ": load entries with no load"});
  fuzz_dict_log.delete();
endtask

// LOAD OUTCOME
task fuzz_finish_load(string what);
  logic [31:0] status;
  bit legal;
  u_apb.read(RegLoadStatus, status);
  fuzz_load_status = status[3:0];
  case (fuzz_load_plan)
    FuzzLoadOk:
    legal = status[3:0] == LoadOk ||
        (status[3:0] == LoadReadError && fuzz_loadbuf_fault && fuzz_bits[RamLoadBuf] == 2);
    FuzzLoadCrc: legal = status[3:0] == LoadCrcError;
    FuzzLoadReadError: legal = status[3:0] == LoadReadError;
    default: legal = status[3:0] inside {LoadOk, LoadAborted};
  endcase
  check(legal, $sformatf("%s: load into slot %0d (plan %0d) ended with status %0d", what,
                         load_slot, fuzz_load_plan, status[3:0]));
  check_eq(status[8], load_slot, {what, ": LOAD_STATUS slot"});
  case (status[3:0])
    LoadOk: begin
      slot_state[load_slot] = SlotValid;
      slot_m[load_slot] = load_m;
      slot_n[load_slot] = load_n;
      slot_id[load_slot] = load_id;
      slot_words[load_slot] = load_words;
    end
    LoadAborted: slot_state[load_slot] = SlotEmpty;
    default: slot_state[load_slot] = SlotFailed;
  endcase
  check_slot_registers(load_slot);
endtask

// ROUND
task fuzz_round(int unsigned round, int unsigned jobs_max);
  int unsigned count;
  int unsigned m;
  int unsigned n;
  int unsigned lat_min;
  int unsigned racing_slot;
  int unsigned abort_count;
  int unsigned ok_rejects;
  int unsigned ran_rejects;
  int unsigned sbe_reads;
  int unsigned dbe_reads;
  int unsigned spent;
  int unsigned ok_start;
  longint unsigned rung;
  longint unsigned load_due;
  logic [31:0] value;
  logic [31:0] aborts;
  logic [31:0] ignored;
  logic [31:0] words[];
  string what;
  what = $sformatf("round %0d", round);

  fuzz_jobs.delete();
  fuzz_plan.delete();
  fuzz_actions.delete();
  fuzz_windows.delete();
  fuzz_job_log.delete();
  fuzz_rstore_log.delete();
  fuzz_dict_log.delete();
  foreach (fuzz_bits[r]) fuzz_bits[r] = 0;
  foreach (fuzz_source_count[s]) fuzz_source_count[s] = 0;
  fuzz_seen = 0;
  fuzz_dict_readers = 0;
  fuzz_log_count = 0;
  fuzz_abort_writes = 0;
  fuzz_loadbuf_fault = 1'b0;
  fuzz_load_status = LoadOk;
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();

  // slots, loaded whole where no load of the round claims them
  fuzz_load_planned = chance(45);
  racing_slot = $urandom % 2;
  for (int unsigned s = 0; s < 2; s++) begin
    if (slot_state[s] != SlotValid && !(fuzz_load_planned && s == racing_slot) && chance(85)) begin
      fuzz_shape(m, n);
      load_random_dictionary(s, m, n);
    end
  end
  if (chance(40)) random_tune(slot_m[$urandom%2]);

  // bus timing, watchdog and scrubber
  lat_min = chance(25) ? rand_range(1, 4) : rand_range(2, 120);
  u_mem.configure(lat_min, lat_min + rand_range(0, 200), chance(30) ? 0 : rand_range(1, 35));
  u_mem.b_latency_max = rand_range(1, 40);
  case ($urandom % 4)
    0: fuzz_watchdog = rand_range(1000, 20_000);
    1: fuzz_watchdog = 0;
    default: fuzz_watchdog = 32'h000F_4240;
  endcase
  u_apb.write(RegWatchdogLimit, fuzz_watchdog);
  fuzz_scrub_interval = chance(50) ? rand_range(1, 64) : 0;
  u_apb.write(RegScrubInterval, fuzz_scrub_interval);

  snap_counters();
  u_apb.peek(RegErrlogStatus, value);
  fuzz_lost_start = value[31:16];
  fuzz_lost = fuzz_lost_start;
  check_eq(value[4:0], 0, {what, ": error log empty at the start"});
  u_apb.write(RegIrqStatus, IrqCompletion | IrqError | IrqLoadDone);
  u_mem.clear_events();

  // jobs; those on the slot a load claims race its start
  count = rand_range(2, jobs_max);
  for (int unsigned j = 0; j < count; j++) begin
    int unsigned slot;
    if (fuzz_load_planned) slot = chance(30) ? racing_slot : 1 - racing_slot;
    else slot = $urandom % 2;
    fuzz_submit(slot, fuzz_load_planned && slot == racing_slot);
  end
  fuzz_min_m = Cfg.m_max;
  foreach (fuzz_jobs[j]) if (fuzz_jobs[j].m < fuzz_min_m && fuzz_jobs[j].m > 0) fuzz_min_m = fuzz_jobs[j].m;

  // the load, prepared once the racing jobs have their model results
  load_due = rand_range(0, 4000);
  if (fuzz_load_planned) begin
    fuzz_shape(m, n);
    make_dictionary(m, n, words);
    fuzz_load_plan = $urandom % 8;
    if (fuzz_load_plan > FuzzLoadAbort) fuzz_load_plan = FuzzLoadOk;
    prepare_load(racing_slot, m, n, slot_id[racing_slot] ^ (32'h1 << ($urandom % 32)), words,
                 fuzz_load_plan == FuzzLoadCrc);
    fuzz_load_beats = (m * n + 3) / 4;
    if (fuzz_load_plan == FuzzLoadReadError) begin
      longint unsigned beat;
      beat = load_src + 16 * longint'($urandom % fuzz_load_beats);
      u_mem.add_error_range(beat, beat + 15, chance(50) ? RespSlverr : RespDecerr, 1'b1, 1'b0, 1);
    end
    if (fuzz_load_plan == FuzzLoadOk && chance(35)) fuzz_loadbuf_fault = 1'b1;
  end

  // timed actions, counted from the doorbell
  rung = u_mem.cycle;
  if (fuzz_load_planned) begin
    fuzz_schedule(rung + load_due, FuzzActLoadStart, rand_range(1, 2));
    if (fuzz_load_plan == FuzzLoadAbort)
      fuzz_schedule(rung + load_due + rand_range(0, 2 * fuzz_load_beats + 1500), FuzzActLoadAbort, 0);
  end
  abort_count = chance(45) ? rand_range(1, 2) : 0;
  for (int unsigned a = 0; a < abort_count; a++) begin
    int unsigned target;
    if (chance(80)) begin
      target = fuzz_jobs[$urandom%fuzz_jobs.size()].pos;
      if (fuzz_plan[target].aborted_at == 0 && !fuzz_scheduled_abort(target))
        fuzz_schedule(rung + rand_range(0, 12_000), FuzzActAbort, target);
    end else begin
      target = fuzz_free_index();
      fuzz_schedule(rung + rand_range(0, 12_000), FuzzActAbort, FuzzNoJob + target);
    end
  end
  if (chance(55)) begin
    ram_e ram;
    case ($urandom % 20)
      0, 1, 2, 3, 4, 5, 6: ram = RamDict;
      7, 8, 9, 10: ram = RamQStore;
      11, 12, 13: ram = RamPilot;
      default: ram = RamRStore;
    endcase
    fuzz_schedule(rung + rand_range(0, 4000), FuzzActFault, 4 * ram + rand_range(1, 2));
  end

  $display("%s: %0d jobs, latency %0d to %0d, withheld %0d %%, watchdog %0d, scrub %0d, load %s, %0d actions",
           what, count, u_mem.latency_min, u_mem.latency_max, u_mem.withhold_percent, fuzz_watchdog,
           fuzz_scrub_interval, fuzz_load_planned ? $sformatf("slot %0d plan %0d M %0d N %0d", racing_slot,
           fuzz_load_plan, m, n) : "none", fuzz_actions.size());
  rung = u_mem.cycle;
  foreach (fuzz_jobs[j]) fuzz_plan[fuzz_jobs[j].pos].rung = rung;
  doorbell();
  fuzz_stalls_on = chance(25);
  fuzz_stall_round = round;
  if (fuzz_stalls_on) begin
    fork
      fuzz_write_stalls(round);
    join_none
  end
  fuzz_run();
  fuzz_stalls_on = 1'b0;
  if (fuzz_load_planned) fuzz_finish_load(what);

  // quiet the scrubber, repair what is left and take the last entries
  wait_cycles(300);
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(300);
  for (int unsigned r = 0; r < RamCount; r++) if (fuzz_bits[r] != 0) repair_fault(ram_e'(r));
  wait_cycles(8);
  fuzz_track_windows();
  fuzz_pop_log();

  // jobs in ring order
  ok_rejects  = 0;
  ran_rejects = 0;
  ok_start    = completions_ok;
  foreach (fuzz_jobs[j]) begin
    int unsigned before_ok;
    before_ok = completions_ok;
    fuzz_judge(fuzz_jobs[j]);
    if (completions_ok != before_ok) ok_rejects += fuzz_jobs[j].rejects;
    if (fuzz_jobs[j].status == StatusOk) ran_rejects += fuzz_jobs[j].rejects;
  end
  foreach (fuzz_job_log[i])
  fail($sformatf("%s: error-log entry %08h %08h %08h claimed by no job", what,
                 fuzz_job_log[i].word0, fuzz_job_log[i].word1, fuzz_job_log[i].word2));
  foreach (fuzz_rstore_log[i])
  fail($sformatf("%s: R store entry %08h %08h claimed by no job", what, fuzz_rstore_log[i].word0,
                 fuzz_rstore_log[i].word1));
  fuzz_check_dict_log(what);
  // a double-bit word that only the scrubber read must have its report
  if (fuzz_bits[RamDict] == 2 && faults[RamDict].reads != 0 && fuzz_dict_readers == 0)
    check(fuzz_scrub_entries != 0 || fuzz_lost != fuzz_lost_start, $sformatf(
          "%s: double-bit dictionary word read %0d times by the scrubber alone, no report", what,
          faults[RamDict].reads));
  $display("%s: %0d scrubber reports, %0d entries lost", what, fuzz_scrub_entries,
           fuzz_lost - fuzz_lost_start);
  check(fuzz_lost == fuzz_lost_start || fuzz_bits[RamDict] == 2 || fuzz_bits[RamRStore] == 2,
        $sformatf("%s: %0d error-log entries lost with no scrubber or R store report", what,
                  fuzz_lost - fuzz_lost_start));

  // counters against the outcomes, the log and the bus
  sbe_reads = 0;
  dbe_reads = 0;
  for (int unsigned r = 0; r < RamCount; r++) begin
    if (fuzz_bits[r] != 0) begin
      string cycles = "";
      foreach (fuzz_read_cycles[r][i]) if (i < 8) cycles = {cycles, $sformatf(" %0d", fuzz_read_cycles[r][i])};
      $display("%s: %0d-bit fault in the %s at address %0d word %0d: %0d flips, %0d reads (at%s)", what,
               fuzz_bits[r], ram_name(ram_e'(r)), faults[r].addr, faults[r].word, faults[r].flips,
               faults[r].reads, cycles);
    end
    fuzz_read_cycles[r].delete();
    if (fuzz_bits[r] == 1) sbe_reads += faults[r].reads;
    if (fuzz_bits[r] == 2) dbe_reads += faults[r].reads;
  end
  spent = 0;
  foreach (u_mem.error_ranges[i]) if (u_mem.error_ranges[i].spent) spent++;
  check_counter(0, count, "CNT_JOBS", what);
  check_counter(1, count - (completions_ok - ok_start), "CNT_JOB_ERRORS", what);
  // A scrubber read of a single-bit word counts only through its write-back, and the bank
  // ports do not tell scrubber reads from job reads, so with the scrubber on a single-bit
  // dictionary fault only bounds its counter.
  if (fuzz_scrub_interval != 0 && fuzz_bits[RamDict] == 1 && faults[RamDict].reads != 0) begin
    fuzz_count_bounds(sbe_reads, dbe_reads, faults[RamDict].reads, what);
  end else begin
    check_counter(2, sbe_reads, "CNT_ECC_CORRECTED", what);
    check_counter(3, dbe_reads, "CNT_ECC_FATAL", what);
  end
  check_counter(4, spent, "CNT_AXI_ERRORS", what);
  check_eq(spent, fuzz_source_count[ErrSrcDescRead] + fuzz_source_count[ErrSrcPilotRead] +
           fuzz_source_count[ErrSrcResultWrite] + fuzz_source_count[ErrSrcCompletionWrite] +
           fuzz_source_count[ErrSrcLoadRead], {what, ": errored transfers against AXI entries"});
  check_counter(5, fuzz_source_count[ErrSrcWatchdog], "CNT_WATCHDOG", what);
  check_counter(6, fuzz_source_count[ErrSrcAbort], "CNT_ABORTS", what);
  u_apb.peek(RegCntAborts, aborts);
  u_apb.peek(RegCntAbortsIgnored, ignored);
  check_eq((aborts - counter_start[6]) + (ignored - counter_start[7]), fuzz_abort_writes, {
           what, ": CNT_ABORTS and CNT_ABORTS_IGNORED against the abort writes"});
  u_apb.peek(RegCntPivotRejects, value);
  check(value - counter_start[8] >= ok_rejects && value - counter_start[8] <= ran_rejects,
        $sformatf("%s: CNT_PIVOT_REJECTS rose by %0d, expected %0d to %0d", what,
                  value - counter_start[8], ok_rejects, ran_rejects));
  check_counter(9, fuzz_load_planned && fuzz_load_status != LoadOk, "CNT_LOAD_FAILS", what);
  check_counter(10, fuzz_source_count[ErrSrcCompletionWrite], "CNT_COMPLETION_ERR", what);

  for (int unsigned r = 0; r < RamCount; r++) faults[r].reads = 0;

  // interrupt bits
  u_apb.peek(RegIrqStatus, value);
  check_eq(value[1], fuzz_log_count != 0 || fuzz_lost != fuzz_lost_start, {
           what, ": IRQ_STATUS.ERROR against the entries logged"});
  check_eq(value[2], fuzz_load_planned, {what, ": IRQ_STATUS.LOAD_DONE"});
  u_apb.write(RegIrqStatus, IrqError | IrqLoadDone);
  u_apb.read_check(RegStatus, 0, 32'h3, {what, ": STATUS after the round"});
  u_mem.clear_error_ranges();
endtask

// CNT_ECC_CORRECTED within the reads of a single-bit dictionary fault, CNT_ECC_FATAL exactly.
task fuzz_count_bounds(int unsigned sbe_reads, int unsigned dbe_reads, int unsigned dict_reads,
                       string what);
  logic [31:0] value;
  int unsigned exact;
  exact = sbe_reads - dict_reads;
  u_apb.peek(counter_regs[2], value);
  value = value - counter_start[2];
  check(value >= exact + 1 && value <= exact + dict_reads, $sformatf(
        "%s: CNT_ECC_CORRECTED rose by %0d, expected %0d to %0d with the scrubber on", what,
        value, exact + 1, exact + dict_reads));
  check_counter(3, dbe_reads, "CNT_ECC_FATAL", what);
endtask

function int unsigned fuzz_scrub_reports();
  int unsigned reports = 0;
  foreach (fuzz_dict_log[i]) if (fuzz_dict_log[i].word0[28:24] == ErrSrcScrubber) reports++;
  return reports;
endfunction

function bit fuzz_scheduled_abort(int unsigned pos);
  foreach (fuzz_actions[i]) if (fuzz_actions[i].kind == FuzzActAbort && fuzz_actions[i].arg == pos) return 1'b1;
  return 1'b0;
endfunction

// A ring index that no job of the round holds.
function int unsigned fuzz_free_index();
  int unsigned index;
  bit taken;
  do begin
    index = $urandom % 256;
    taken = 1'b0;
    foreach (fuzz_jobs[j]) if (fuzz_jobs[j].pos % 256 == index) taken = 1'b1;
  end while (taken);
  return index;
endfunction

// TEST
task test_fuzz();
  int unsigned rounds;
  int unsigned jobs_max;
  int unsigned m;
  int unsigned n;
  int unsigned slot;
  int unsigned k;
  logic [31:0] pilots[];
  logic [31:0] value;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
  if (!$value$plusargs("JOBS=%d", jobs_max)) jobs_max = 6;
  host_init();
  u_mem.keep_events = 1'b1;
  fork
    fuzz_watch_reads();
  join_none
  for (int unsigned s = 0; s < 2; s++) begin
    fuzz_shape(m, n);
    load_random_dictionary(s, m, n);
  end

  for (int unsigned round = 0; round < rounds; round++) begin
    fuzz_round(round, jobs_max);
  end

  // a clean job on a quiet block must complete OK, bit for bit
  u_apb.write(RegWatchdogLimit, 0);
  u_mem.configure(2, 16, 0);
  u_mem.b_latency_max = 6;
  slot = slot_state[0] == SlotValid ? 0 : 1;
  if (slot_state[slot] != SlotValid) begin
    fuzz_shape(m, n);
    load_random_dictionary(slot, m, n);
  end
  k = min2(4, min2(Cfg.k_max, min2(slot_m[slot], slot_n[slot])));
  plan_job(slot, k, pilots);
  submit_job(slot, k, 32'h0, pilots);
  check_eq(jobs[$].status, StatusOk, "clean job after the faults: model status");
  value = completions_ok;
  doorbell();
  collect_all();
  check_eq(completions_ok, value + 1, "clean job after the faults completed OK");
  u_apb.read_check(RegErrlogStatus, {fuzz_lost[15:0], 16'd0}, 32'hFFFF_001F,
                   "error log after the clean job");

  $display("fuzz: %0d rounds, %0d jobs checked, %0d loads, %0d faults armed, %0d aborts written",
           rounds, fuzz_jobs_checked, fuzz_loads_run, fuzz_faults_armed, fuzz_aborts_sent);
  foreach (fuzz_outcomes[s]) $display("fuzz: %0d jobs completed %s", fuzz_outcomes[s], status_name(s));
  $display("fuzz: %0d failures timed against the %0d-cycle bound, latest next read %0d cycles after",
           fuzz_admissions, AdmissionBound, fuzz_worst_admission);
  drain_check();
endtask
