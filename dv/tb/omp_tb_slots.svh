// BANK BACKDOOR
task bank_flip(int unsigned bank, int unsigned addr, logic [38:0] mask);
  bank_flips[bank].push_back('{addr, mask});
endtask

// Flips and copies are served at the falling edge, so wait past it.
task bank_sync();
  @(negedge clk);
  @(posedge clk);
endtask

task bank_snapshot(int unsigned first, int unsigned count, ref logic [38:0] image[][]);
  bank_copy_first = first;
  bank_copy_count = count;
  for (int b = 0; b < Cfg.lanes; b++) bank_copy_pending[b] = 1'b1;
  bank_sync();
  image = new[Cfg.lanes];
  for (int b = 0; b < Cfg.lanes; b++) image[b] = bank_copy[b];
endtask

task bank_compare(int unsigned first, ref logic [38:0] image[][], input string what);
  logic [38:0] now[][];
  int unsigned differ;
  differ = 0;
  bank_snapshot(first, image[0].size(), now);
  for (int b = 0; b < Cfg.lanes; b++)
  for (int unsigned i = 0; i < image[b].size(); i++)
  if (now[b][i] !== image[b][i]) begin
    differ++;
    if (differ <= 8)
      $display("      bank %0d address %0d: expected %010h, seen %010h", b, first + i, image[b][i],
               now[b][i]);
  end
  check(differ == 0, $sformatf("%s: %0d words differ from the backdoor copy", what, differ));
endtask

function void clear_read_marks();
  for (int b = 0; b < Cfg.lanes; b++)
  for (int a = 0; a < BankDepth; a++) bank_read_mark[b][a] = 1'b0;
endfunction

function bit all_read(int unsigned first, int unsigned count);
  for (int b = 0; b < Cfg.lanes; b++)
  for (int unsigned a = first; a < first + count; a++) if (!bank_read_mark[b][a]) return 1'b0;
  return 1'b1;
endfunction

// Waits until every bank has read each address of the range since the marks were cleared.
task wait_sweep(int unsigned first, int unsigned count, string what);
  longint unsigned start = cycle;
  clear_read_marks();
  while (!all_read(first, count)) begin
    wait_cycles(256);
    if (cycle - start > 4_000_000) begin
      fail($sformatf("%s: addresses %0d to %0d not all read in %0d cycles", what, first,
                     first + count - 1, cycle - start));
      return;
    end
  end
  $display("%s: sweep of addresses %0d to %0d took %0d cycles", what, first, first + count - 1,
           cycle - start);
endtask

function longint unsigned bank_write_total();
  longint unsigned total = 0;
  for (int b = 0; b < Cfg.lanes; b++) total += bank_writes[b];
  return total;
endfunction

// Loaded extent of a slot in whole bank words, the words every bank holds.
function int unsigned full_words(int unsigned m, int unsigned n);
  return (m * n) / Cfg.lanes;
endfunction

// LOADS BESIDE JOBS
int unsigned     load_slot;
int unsigned     load_m;
int unsigned     load_n;
logic     [31:0] load_id;
logic     [31:0] load_words      [];
bit              load_running = 1'b0;
longint unsigned load_start_cycle;
longint unsigned load_end_cycle;
longint unsigned load_src;

// Writes the source words and the LOAD registers other than LOAD_CTRL. The model takes
// the new contents at once, so jobs meant for the old contents must be submitted first.
task prepare_load(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                  ref logic [31:0] words[], input bit corrupt_crc = 1'b0);
  logic [31:0] crc;
  load_src = DictBase + longint'(load_count % 16) * DictStride + longint'($urandom % 256) * 16;
  load_count++;
  foreach (words[i]) u_mem.write32(load_src + longint'(i) * 4, words[i]);
  omp_model_dict_shape(slot, m, n);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  crc = omp_model_dict_crc(slot);
  if (corrupt_crc) crc = crc ^ (32'h1 << ($urandom % 32));
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, load_src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, load_src[47:32]});
  u_apb.write(RegLoadShape, {n[15:0], m[15:0]});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, crc);
  load_slot  = slot;
  load_m     = m;
  load_n     = n;
  load_id    = dict_id;
  load_words = words;
endtask

task trigger_load();
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (load_slot << 8));
  load_start_cycle = cycle;
  load_running = 1'b1;
  slot_state[load_slot] = SlotLoading;
endtask

task start_load(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                ref logic [31:0] words[], input bit corrupt_crc = 1'b0);
  prepare_load(slot, m, n, dict_id, words, corrupt_crc);
  trigger_load();
endtask

// Polls LOAD_STATUS once and records the end of the running load.
task poll_load();
  logic [31:0] status;
  if (!load_running) return;
  u_apb.peek(RegLoadStatus, status);
  if (status[3:0] != LoadBusy) begin
    load_running   = 1'b0;
    load_end_cycle = cycle;
  end
endtask

// Checks the outcome of the last load and brings the host's view of the slot up to date.
task finish_load(int unsigned expected);
  logic [31:0] status;
  logic [31:0] irq_status;
  longint unsigned start = cycle;
  while (load_running) begin
    wait_cycles(PollInterval);
    poll_load();
    if (cycle - start > 4_000_000) begin
      fail("dictionary load never finished");
      load_running = 1'b0;
    end
  end
  u_apb.read(RegLoadStatus, status);
  check_eq(status, expected | (load_slot << 8), $sformatf(
           "LOAD_STATUS of the load into slot %0d, M %0d N %0d", load_slot, load_m, load_n));
  u_apb.read(RegIrqStatus, irq_status);
  check(irq_status[2], "IRQ_STATUS.LOAD_DONE not set at the end of a load");
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.read_check(RegStatus, 0, 32'h2, "STATUS.LOAD_BUSY after the load");
  case (expected)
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

// COMPLETIONS WITH A FREE OUTCOME
// A job listed in not_ready_allowed may complete DICT_NOT_READY instead of its model result,
// and one in abort_allowed may complete ABORTED. The outcome is recorded per ring position.
bit          not_ready_allowed[int unsigned];
bit          abort_allowed    [int unsigned];
int unsigned outcome          [int unsigned];

task collect_free(output bit progress);
  logic [31:0] tail;
  progress = 1'b0;
  u_apb.peek(RegCqTail, tail);
  tail = tail & 32'h1FF;
  while (cq_head != tail) begin
    logic [127:0] entry;
    job_t job;
    int unsigned status;
    entry = u_mem.read128(CqBase + longint'(cq_head % RingEntries) * CompletionBytes);
    if (jobs.size() == 0) begin
      fail($sformatf("completion at ring position %0d with no job outstanding", cq_head));
    end else begin
      job = jobs.pop_front();
      status = entry[79:72];
      if (not_ready_allowed.exists(job.pos) && status == StatusDictNotReady && job.status == StatusOk)
      begin
        job.status = StatusDictNotReady;
        job.stop = 0;
        job.support = 0;
        job.iterations = 0;
        job.rejects = 0;
      end
      if (abort_allowed.exists(job.pos) && status == StatusAborted) begin
        job.status = StatusAborted;
        job.status_only = 1'b1;
        if (job.result_in_range) check_result_untouched(job);
      end
      outcome[job.pos] = status;
      check_completion(entry, job);
      if (job.status == StatusOk) completions_ok++;
      else completions_error++;
    end
    cq_head = (cq_head + 1) % 512;
    completed++;
    progress = 1'b1;
    last_completion_cycle = cycle;
  end
  if (progress) begin
    u_apb.write(RegIrqStatus, IrqCompletion);
    u_apb.write(RegCqHead, cq_head);
  end else begin
    wait_cycles(PollInterval);
  end
endtask

// Collects completions down to `left` outstanding and, with `with_load`, waits for the load.
task run_until(int unsigned left, bit with_load = 1'b0);
  bit progress;
  longint unsigned last_progress = cycle;
  while (submitted - completed > left || (with_load && load_running)) begin
    if (submitted - completed > left) begin
      collect_free(progress);
      if (progress) last_progress = cycle;
    end else begin
      wait_cycles(PollInterval);
    end
    if (with_load) poll_load();
    if (cycle - last_progress > 3_000_000 && submitted - completed > left) begin
      fail($sformatf("no completion for 3,000,000 cycles with %0d jobs outstanding",
                     submitted - completed));
      finish_test();
    end
  end
endtask

// ERROR LOG
typedef struct {
  logic [31:0] word0;
  logic [31:0] word1;
  logic [31:0] word2;
} log_entry_t;

log_entry_t log_entries[$];

task read_log();
  logic [31:0] status;
  log_entry_t entry;
  u_apb.read(RegErrlogStatus, status);
  for (int i = 0; i < status[4:0]; i++) begin
    u_apb.read(RegErrlogEntry0, entry.word0);
    u_apb.read(RegErrlogEntry1, entry.word1);
    u_apb.read(RegErrlogEntry2, entry.word2);
    u_apb.write(RegErrlogPop, 0);
    log_entries.push_back(entry);
  end
  u_apb.read_check(RegErrlogStatus, 0, 32'h1F, "error log empty after popping every entry");
endtask

// Takes the oldest held entry of the given kind and source and checks the rest of it.
task expect_log(bit kind, int unsigned source, int unsigned code, int unsigned ring,
                logic [31:0] word1, logic [31:0] word2, string what);
  foreach (log_entries[i]) begin
    if (log_entries[i].word0[16] == kind && log_entries[i].word0[28:24] == source) begin
      check_eq(log_entries[i].word0, {3'd0, 5'(source), 7'd0, kind, 8'(ring), 8'(code)}, {
               what, ": error-log entry word 0"});
      check_eq(log_entries[i].word1, word1, {what, ": error-log entry word 1"});
      check_eq(log_entries[i].word2, word2, {what, ": error-log entry word 2"});
      log_entries.delete(i);
      return;
    end
  end
  fail($sformatf("%s: no error-log entry of kind %0d and source 0x%02h", what, kind, source));
endtask

task expect_log_empty(string what);
  foreach (log_entries[i])
  fail($sformatf("%s: unexpected error-log entry %08h %08h %08h", what, log_entries[i].word0,
                 log_entries[i].word1, log_entries[i].word2));
  if (log_entries.size() == 0) checks_passed++;
  log_entries.delete();
endtask

task read_counter(logic [31:0] addr, output logic [31:0] value);
  u_apb.read(addr, value);
endtask

// LOAD BESIDE JOBS
task test_load_beside_jobs();
  int unsigned count;
  int unsigned m;
  int unsigned k;
  longint unsigned start;
  longint unsigned per_job;
  logic [31:0] pilots[];
  logic [31:0] words[];
  if (!$value$plusargs("JOBS=%d", count)) count = 64;
  m = min2(128, Cfg.m_max);
  k = min2(16, Cfg.k_max);
  u_mem.configure(100, 300, 25);
  host_init();
  load_random_dictionary(0, m, 512);
  for (int unsigned j = 0; j < count; j++) begin
    make_pilots(0, k, 0.7, 0.05, pilots);
    submit_job(0, k, 32'h0, pilots);
  end
  make_dictionary(m, 512, words);
  prepare_load(1, m, 512, 32'h5107_0001, words);

  start = cycle;
  doorbell();
  trigger_load();
  run_until(0, 1'b1);
  finish_load(LoadOk);
  per_job = (last_completion_cycle - start) / count;
  $display("load beside jobs: %0d x 512 load took %0d cycles from start to LOAD_DONE", m,
           load_end_cycle - load_start_cycle);
  $display("load beside jobs: %0d jobs at M %0d N 512 K %0d, %0d cycles per job", count, m, k,
           per_job);
  check(load_end_cycle > load_start_cycle, "load end seen after its start");

  // the new contents serve jobs
  for (int unsigned j = 0; j < 4; j++) submit_random_job(1);
  submit_random_job(0);
  doorbell();
  run_until(0);
  drain_check();
endtask

// LOAD INTO A SLOT IN USE
task test_load_slot_in_use();
  int unsigned m;
  int unsigned n;
  int unsigned first;
  int unsigned ok_run;
  int unsigned late_first;
  logic [31:0] words[];
  logic [31:0] head;
  bit prefix;
  m = 32;
  n = 2 * Cfg.lanes + 5;
  u_mem.configure(100, 300, 25);
  host_init();
  load_random_dictionary(0, m, n);
  load_random_dictionary(1, 16, Cfg.lanes);

  // six jobs on the old contents, the load starts once the first two are fetched
  first = sq_tail;
  for (int j = 0; j < 6; j++) begin
    submit_random_job(0);
    if (j > 0) not_ready_allowed[jobs[$].pos] = 1'b1;
  end
  make_dictionary(m, n, words);
  prepare_load(0, m, n, 32'h5107_0002, words);
  doorbell();
  do begin
    wait_cycles(8);
    u_apb.peek(RegSqHead, head);
  end while (((head - first) & 32'h1FF) < 2);
  wait_cycles(200);
  trigger_load();

  // checked after the load start, so never on the old contents
  late_first = sq_tail;
  for (int j = 0; j < 3; j++) submit_random_job(0);
  submit_random_job(1);
  doorbell();
  run_until(0, 1'b1);
  finish_load(LoadOk);

  // OK jobs come first in ring order, then only DICT_NOT_READY
  ok_run = 0;
  prefix = 1'b1;
  for (int j = 0; j < 6; j++) begin
    int unsigned pos;
    pos = (first + j) % 512;
    if (outcome[pos] == StatusOk) begin
      if (ok_run != j) prefix = 1'b0;
      ok_run++;
    end
  end
  $display("load into a slot in use: %0d of 6 jobs ran on the old contents", ok_run);
  check(ok_run >= 1, "the job running at the load start did not finish on the old contents");
  check(prefix, "a job checked after the load start ran ahead of one checked before it");
  for (int j = 0; j < 3; j++)
  check_eq(outcome[(late_first+j)%512], StatusDictNotReady, "job checked during the load");

  // new contents
  for (int j = 0; j < 3; j++) submit_random_job(0);
  doorbell();
  run_until(0);
  not_ready_allowed.delete();
  drain_check();
endtask

// LOAD START AGAINST A DESCRIPTOR CHECK
task test_load_check_race();
  int unsigned m;
  int unsigned n;
  int unsigned latency;
  int signed low;
  int signed high;
  longint unsigned doorbell_cycle;
  longint unsigned desc_cycle;
  int unsigned offset_base;
  int unsigned changes;
  int unsigned previous;
  int unsigned not_ready_count;
  logic [31:0] words[];
  logic [31:0] pilots[];
  m = 8;
  n = Cfg.lanes + 3;
  latency = 40;
  if (!$value$plusargs("RACE_LOW=%d", low)) low = -24;
  if (!$value$plusargs("RACE_HIGH=%d", high)) high = 24;
  u_mem.configure(latency, latency, 0);
  host_init();
  load_random_dictionary(0, m, n);

  // time from the doorbell to the last descriptor beat on an idle engine
  ar_logging = 1'b1;
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 2, 32'h0, pilots);
  ar_events.delete();
  doorbell_cycle = cycle;
  doorbell();
  run_until(0);
  desc_cycle = 0;
  foreach (ar_events[i])
  if (ar_events[i].id == AxiIdDesc && desc_cycle == 0) desc_cycle = ar_events[i].cycle;
  check(desc_cycle != 0, "descriptor read seen on AR");
  offset_base = int'(desc_cycle - doorbell_cycle) + latency + DescBeats;
  $display("load check race: descriptor data ends about %0d cycles after the doorbell",
           offset_base);

  changes = 0;
  previous = StatusDictNotReady;
  not_ready_count = 0;
  for (int signed offset = low; offset <= high; offset++) begin
    int unsigned pos;
    make_pilots(0, 2, 0.5, 0.0, pilots);
    pos = sq_tail;
    submit_job(0, 2, 32'h0, pilots);
    not_ready_allowed[pos] = 1'b1;
    make_dictionary(m, n, words);
    prepare_load(0, m, n, 32'h5107_1000 + offset, words);
    doorbell_cycle = cycle;
    doorbell();
    while (int'(cycle - doorbell_cycle) < int'(offset_base) + offset) wait_cycles(1);
    trigger_load();
    run_until(0, 1'b1);
    finish_load(LoadOk);
    if (outcome[pos] != previous) changes++;
    if (outcome[pos] == StatusDictNotReady) not_ready_count++;
    previous = outcome[pos];
    $display("load start %0d cycles from the descriptor data: job %s", offset, status_name(
             outcome[pos]));
  end

  // The fetch can shift by a cycle or two between rounds, so the outcome may change more
  // than once near the check. Both outcomes must be seen for the window to cover it.
  $display("load check race: %0d of %0d starts gave DICT_NOT_READY, outcome changed %0d times",
           not_ready_count, high - low + 1, changes);
  check(not_ready_count > 0, "no load start in the window came before the check");
  check(not_ready_count < high - low + 1, "no load start in the window came after the check");
  not_ready_allowed.delete();
  drain_check();
endtask

// LOAD FAILURES
task submit_jobs_on(int unsigned slot, int unsigned count);
  for (int unsigned j = 0; j < count; j++) submit_random_job(slot);
endtask

task check_load_counters(int unsigned fails, string what);
  u_apb.read_check(RegCntLoadFails, fails, 32'hFFFF_FFFF, {"CNT_LOAD_FAILS after ", what});
endtask

task test_load_failures();
  int unsigned m0;
  int unsigned n0;
  int unsigned m1;
  int unsigned n1;
  int unsigned fails;
  logic [31:0] words[];
  logic [31:0] value;
  logic [31:0] irq_status;
  logic [31:0] axi_errors;
  logic [38:0] image0[][];
  m0 = 32;
  n0 = 2 * Cfg.lanes + 3;
  m1 = min2(64, Cfg.m_max);
  n1 = 3 * Cfg.lanes + 1;
  fails = 0;
  u_mem.configure(20, 80, 10);
  host_init();
  load_random_dictionary(0, m0, n0);
  bank_snapshot(0, Cfg.slot_words, image0);

  // CRC mismatch
  submit_jobs_on(0, 3);
  make_dictionary(m1, n1, words);
  prepare_load(1, m1, n1, 32'hFA11_0001, words, 1'b1);
  doorbell();
  trigger_load();
  run_until(0, 1'b1);
  finish_load(LoadCrcError);
  fails++;
  check_load_counters(fails, "a CRC mismatch");
  u_apb.read(RegIrqStatus, irq_status);
  check(irq_status[1], "IRQ_STATUS.ERROR not set by a failed load");
  u_apb.write(RegIrqStatus, IrqError);
  read_log();
  expect_log(1'b1, ErrSrcLoadCrc, LoadCrcError, 0, 32'hFA11_0001, 1, "CRC mismatch");
  expect_log_empty("CRC mismatch");
  check_slot_registers(0);

  // SLVERR and DECERR on a load read
  for (int kind = 0; kind < 2; kind++) begin
    logic [1:0] resp;
    logic [31:0] id;
    resp = kind == 0 ? RespSlverr : RespDecerr;
    id = 32'hFA11_0010 + kind;
    u_apb.read(RegCntAxiErrors, axi_errors);
    submit_jobs_on(0, 3);
    make_dictionary(m1, n1, words);
    prepare_load(1, m1, n1, id, words);
    u_mem.add_error_range(load_src + longint'(m1 * n1 * 2), load_src + longint'(m1 * n1 * 2) + 15,
                          resp, 1'b1, 1'b0);
    doorbell();
    trigger_load();
    run_until(0, 1'b1);
    finish_load(LoadReadError);
    u_mem.clear_error_ranges();
    fails++;
    check_load_counters(fails, kind == 0 ? "a SLVERR load read" : "a DECERR load read");
    u_apb.read(RegCntAxiErrors, value);
    check(value > axi_errors, "CNT_AXI_ERRORS did not count the failed load read");
    read_log();
    expect_log(1'b1, ErrSrcLoadRead, LoadReadError, 0, id, 1, kind == 0 ? "SLVERR" : "DECERR");
    expect_log_empty("load read error");
    u_apb.write(RegIrqStatus, IrqError);
    check_slot_registers(0);
  end

  // abort through LOAD_CTRL while jobs run on the other slot
  submit_jobs_on(0, 4);
  make_dictionary(m1, n1, words);
  prepare_load(1, m1, n1, 32'hFA11_0020, words);
  doorbell();
  trigger_load();
  wait_cycles(300);
  u_apb.write(RegLoadCtrl, LoadCtrlAbort | (1 << 8));
  run_until(0, 1'b1);
  finish_load(LoadAborted);
  fails++;
  check_load_counters(fails, "a load abort");
  read_log();
  expect_log(1'b1, ErrSrcLoadAbort, LoadAborted, 0, 32'hFA11_0020, 1, "load abort");
  expect_log_empty("load abort");
  u_apb.write(RegIrqStatus, IrqError);
  check_slot_registers(0);

  // a job abort during a load into the standby slot leaves the load running
  begin
    logic [31:0] head;
    int unsigned victim;
    logic [31:0] victim_tag;
    int unsigned first;
    logic [31:0] pilots[];
    first = sq_tail;
    make_pilots(0, 8, 0.7, 0.05, pilots);
    submit_job(0, min2(16, min2(m0, Cfg.k_max)), 32'h0, pilots);
    victim = jobs[$].pos;
    victim_tag = jobs[$].tag;
    abort_allowed[victim] = 1'b1;
    submit_jobs_on(0, 3);
    make_dictionary(m1, n1, words);
    prepare_load(1, m1, n1, 32'hFA11_0030, words);
    trigger_load();
    doorbell();
    do begin
      wait_cycles(8);
      u_apb.peek(RegSqHead, head);
    end while (((head - first) & 32'h1FF) < 1);
    wait_cycles(300);
    u_apb.write(RegAbort, victim % 256);
    run_until(0, 1'b1);
    finish_load(LoadOk);
    check_eq(outcome[victim], StatusAborted, "job aborted during a load into the standby slot");
    u_apb.read_check(RegCntAborts, 1, 32'hFFFF_FFFF, "CNT_ABORTS after one job abort");
    check_load_counters(fails, "a job abort beside a load");
    read_log();
    expect_log(1'b0, ErrSrcAbort, StatusAborted, victim % 256, victim_tag, 0, "job abort");
    expect_log_empty("job abort beside a load");
    u_apb.write(RegIrqStatus, IrqError);
    submit_jobs_on(1, 2);
    submit_jobs_on(0, 1);
    doorbell();
    run_until(0);
  end

  bank_compare(0, image0, "slot 0 after the failed loads beside it");
  drain_check();
endtask

// JOB ABORT WHILE A LOAD STREAMS
task test_abort_during_load();
  int unsigned count;
  int unsigned m;
  int unsigned k;
  int unsigned victim;
  int unsigned first;
  logic [31:0] victim_tag;
  logic [31:0] head;
  logic [31:0] pilots[];
  logic [31:0] words[];
  longint unsigned abort_cycle;
  longint unsigned desc_ar;
  longint unsigned pilot_ar;
  longint unsigned wait_start;
  int unsigned competing;
  if (!$value$plusargs("JOBS=%d", count)) count = 4;
  m = min2(128, Cfg.m_max);
  k = min2(16, Cfg.k_max);
  u_mem.configure(100, 300, 25);
  host_init();
  load_random_dictionary(0, m, 512);
  first = sq_tail;
  for (int unsigned j = 0; j < count; j++) begin
    make_pilots(0, k, 0.7, 0.05, pilots);
    submit_job(0, k, 32'h0, pilots);
  end
  victim = first;
  victim_tag = jobs[0].tag;
  abort_allowed[victim] = 1'b1;

  // the load streams before the jobs start
  make_dictionary(m, 512, words);
  prepare_load(1, m, 512, 32'h5107_2000, words);
  trigger_load();
  wait_start = cycle;
  while (load_reads_seen < 4 && cycle - wait_start < 1_000_000) wait_cycles(4);
  check(load_reads_seen >= 4, "load reads never reached the AXI port");
  doorbell();
  do begin
    wait_cycles(8);
    u_apb.peek(RegSqHead, head);
  end while (((head - first) & 32'h1FF) < 2);
  wait_cycles(1000);

  // abort while a load burst is in flight, so its beats queue ahead of the next job reads
  wait_start = cycle;
  while (loads_in_flight == 0 && cycle - wait_start < 200_000) wait_cycles(1);
  check(loads_in_flight > 0, "no load burst in flight while the job ran");
  ar_events.delete();
  ar_logging = 1'b1;
  u_apb.write(RegAbort, victim % 256);
  abort_cycle = cycle;
  run_until(0, 1'b1);
  ar_logging = 1'b0;
  finish_load(LoadOk);
  check_eq(outcome[victim], StatusAborted, "job aborted while a load streams");

  // admission of the next job is seen as its pilot read, after its descriptor read
  desc_ar  = 0;
  pilot_ar = 0;
  foreach (ar_events[i]) begin
    if (desc_ar == 0 && ar_events[i].id == AxiIdDesc && ar_events[i].addr >= SqBase &&
        ar_events[i].addr < SqBase + RingEntries * DescBytes)
      desc_ar = ar_events[i].cycle;
    else if (desc_ar != 0 && pilot_ar == 0 && ar_events[i].id == AxiIdPilot)
      pilot_ar = ar_events[i].cycle;
  end
  check(pilot_ar != 0, "no descriptor and pilot read after the abort");
  $display("abort during load: next descriptor read %0d cycles and its pilot read %0d cycles after the abort",
           desc_ar - abort_cycle, pilot_ar - abort_cycle);
  check(desc_ar - abort_cycle <= 2000, $sformatf(
        "next descriptor read %0d cycles after the abort, bound 2,000", desc_ar - abort_cycle));
  check(pilot_ar - abort_cycle <= 2000, $sformatf(
        "next pilot read %0d cycles after the abort, bound 2,000", pilot_ar - abort_cycle));
  competing = 0;
  foreach (ar_events[i]) begin
    if (ar_events[i].cycle == desc_ar) competing = ar_events[i].loads_in_flight;
  end
  foreach (ar_events[i])
  if (ar_events[i].id == AxiIdLoad && ar_events[i].cycle <= pilot_ar) competing++;
  $display("abort during load: %0d load bursts in flight or issued before the next pilot read",
           competing);
  check(competing > 0, "no load burst competed with the next job reads");
  read_log();
  expect_log(1'b0, ErrSrcAbort, StatusAborted, victim % 256, victim_tag, 0, "aborted job");
  abort_allowed.delete();
  drain_check();
endtask

// LOAD WITH A BAD SHAPE
typedef struct {
  int unsigned slot;
  int unsigned m;
  int unsigned n;
} shape_case_t;

task test_load_bad_shape();
  int unsigned m0;
  int unsigned n0;
  int unsigned m1;
  int unsigned n1;
  int unsigned fails;
  longint unsigned writes_before;
  logic [38:0] image0[][];
  logic [38:0] image1[][];
  shape_case_t cases[$];
  logic [31:0] status;
  logic [31:0] irq_status;
  m0 = 32;
  n0 = Cfg.lanes + 5;
  m1 = 16;
  n1 = 3 * Cfg.lanes;
  u_mem.configure(10, 40, 10);
  host_init();
  load_random_dictionary(0, m0, n0);
  load_random_dictionary(1, m1, n1);
  bank_snapshot(0, Cfg.slot_words, image0);
  bank_snapshot(Cfg.slot_words, Cfg.slot_words, image1);
  writes_before = bank_write_total();

  cases = '{
      '{0, 256, 1024},
      '{0, 0, 16},
      '{1, Cfg.m_max + 1, 4},
      '{0, 16, 0},
      '{1, 4, Cfg.n_max + 1},
      '{0, 256, 513},
      '{1, 129, 1017},
      '{0, 65535, 65535}
  };
  fails = 0;
  submit_jobs_on(1, 4);
  submit_jobs_on(0, 1);
  doorbell();
  foreach (cases[i]) begin
    logic [31:0] id;
    string what;
    id = 32'hBAD5_0000 + i;
    what = $sformatf("load of slot %0d with M %0d N %0d", cases[i].slot, cases[i].m, cases[i].n);
    u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
    u_apb.write(RegLoadSrcLo, DictBase[31:0]);
    u_apb.write(RegLoadSrcHi, 0);
    u_apb.write(RegLoadShape, {cases[i].n[15:0], cases[i].m[15:0]});
    u_apb.write(RegLoadDictId, id);
    u_apb.write(RegLoadCrc, $urandom);
    u_apb.write(RegLoadCtrl, LoadCtrlStart | (cases[i].slot << 8));
    wait_cycles(20);
    u_apb.read(RegLoadStatus, status);
    check_eq(status, LoadBadShape | (cases[i].slot << 8), {what, ": LOAD_STATUS"});
    u_apb.read(RegIrqStatus, irq_status);
    check(irq_status[2], {what, ": IRQ_STATUS.LOAD_DONE not set"});
    fails++;
    check_load_counters(fails, what);
    read_log();
    expect_log(1'b1, ErrSrcLoadShape, LoadBadShape, 0, id, cases[i].slot, what);
    expect_log_empty(what);
    check_slot_registers(0);
    check_slot_registers(1);
  end
  run_until(0);
  wait_cycles(200);
  check_eq(bank_write_total(), writes_before, "bank writes after refused loads");
  bank_compare(0, image0, "slot 0 after refused loads");
  bank_compare(Cfg.slot_words, image1, "slot 1 after refused loads");
  submit_jobs_on(1, 3);
  submit_jobs_on(0, 2);
  doorbell();
  run_until(0);
  drain_check();
endtask

// SCRUBBER
task test_scrub();
  int unsigned m0;
  int unsigned n0;
  int unsigned m1;
  int unsigned n1;
  int unsigned extent0;
  int unsigned extent1;
  int unsigned flips;
  int unsigned bank;
  int unsigned addr;
  int unsigned reports;
  logic [31:0] value;
  logic [31:0] corrected;
  logic [31:0] fatal;
  logic [38:0] image0[][];
  logic [38:0] image1[][];
  logic [38:0] mask;
  logic [31:0] words[];
  m0 = 16;
  n0 = 2 * Cfg.lanes;
  m1 = 20;
  n1 = 2 * Cfg.lanes;
  extent0 = full_words(m0, n0);
  extent1 = full_words(m1, n1);
  u_mem.configure(10, 40, 10);
  host_init();
  load_random_dictionary(0, m0, n0);
  load_random_dictionary(1, m1, n1);
  bank_snapshot(0, extent0, image0);

  // one single-bit fault in every word of slot 0
  flips = 0;
  for (int b = 0; b < Cfg.lanes; b++)
  for (int unsigned a = 0; a < extent0; a++) begin
    bank_flip(b, a, 39'h1 << ($urandom % 39));
    flips++;
  end
  bank_sync();

  // The second sweep lets the write-backs of the first one finish before the scrubber stops.
  u_apb.write(RegScrubInterval, 1);
  wait_sweep(0, extent0, "single-bit sweep");
  wait_sweep(0, extent0, "second sweep");
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(256);
  bank_compare(0, image0, "slot 0 after one scrub sweep");
  u_apb.read_check(RegCntEccCorrected, flips, 32'hFFFF_FFFF, "CNT_ECC_CORRECTED after the sweep");
  u_apb.read_check(RegCntEccFatal, 0, 32'hFFFF_FFFF, "CNT_ECC_FATAL after single-bit faults");
  read_log();
  expect_log_empty("single-bit sweep");

  // one double-bit fault in slot 1, reported on every pass
  bank = $urandom % Cfg.lanes;
  addr = Cfg.slot_words + ($urandom % extent1);
  mask = (39'h1 << ($urandom % 20)) | (39'h1 << (20 + $urandom % 19));
  bank_snapshot(Cfg.slot_words, extent1, image1);
  image1[bank][addr-Cfg.slot_words] ^= mask;
  bank_flip(bank, addr, mask);
  bank_sync();
  u_apb.read(RegCntEccCorrected, corrected);
  for (int pass = 0; pass < 2; pass++) begin
    u_apb.write(RegScrubInterval, 1);
    wait_sweep(Cfg.slot_words, extent1, "double-bit sweep");
    u_apb.write(RegScrubInterval, 0);
    wait_cycles(256);
    u_apb.read(RegCntEccFatal, fatal);
    check(fatal >= pass + 1, $sformatf("CNT_ECC_FATAL %0d after %0d passes", fatal, pass + 1));
  end
  wait_cycles(2000);
  u_apb.read(RegCntEccFatal, fatal);
  u_apb.read_check(RegErrlogStatus, fatal, 32'hFFFF_001F, "every scrubber report logged, none lost");
  read_log();
  reports = 0;
  foreach (log_entries[i]) begin
    if (log_entries[i].word0[16] && log_entries[i].word0[7:0] == 8'h07) begin
      check_eq(log_entries[i].word0, {3'd0, 5'(ErrSrcScrubber), 8'h01, 8'h00, 8'h07},
               $sformatf("scrubber report %0d word 0", reports));
      check_eq(log_entries[i].word1, slot_id[1], $sformatf("scrubber report %0d dictionary ID",
                                                           reports));
      check_eq(log_entries[i].word2, {16'(addr), 7'd0, 8'(bank), 1'b1}, $sformatf(
               "scrubber report %0d slot, bank and address", reports));
      reports++;
    end else begin
      fail($sformatf("unexpected error-log entry %08h %08h %08h beside scrubber reports",
                     log_entries[i].word0, log_entries[i].word1, log_entries[i].word2));
    end
  end
  log_entries.delete();
  check(reports >= 2, $sformatf("%0d scrubber reports after two passes", reports));
  u_apb.read_check(RegCntEccCorrected, corrected, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED after double-bit passes");
  bank_compare(Cfg.slot_words, image1, "slot 1 keeps its double-bit word");
  bank_flip(bank, addr, mask);
  bank_sync();
  u_apb.write(RegIrqStatus, IrqError);

  // scrub, a load and jobs together
  u_apb.read(RegCntEccFatal, fatal);
  u_apb.write(RegScrubInterval, 4);
  submit_jobs_on(0, 4);
  make_dictionary(m1, n1 + 3, words);
  prepare_load(1, m1, n1 + 3, 32'h5C2B_0001, words);
  doorbell();
  trigger_load();
  run_until(0, 1'b1);
  finish_load(LoadOk);
  submit_jobs_on(1, 3);
  submit_jobs_on(0, 2);
  doorbell();
  run_until(0);
  wait_sweep(0, extent0, "slot 0 sweep beside jobs");
  wait_sweep(Cfg.slot_words, full_words(m1, n1 + 3), "slot 1 sweep after the load");
  u_apb.write(RegScrubInterval, 0);
  u_apb.read_check(RegCntEccCorrected, corrected, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED with clean banks");
  u_apb.read_check(RegCntEccFatal, fatal, 32'hFFFF_FFFF, "CNT_ECC_FATAL with clean banks");
  read_log();
  expect_log_empty("scrub beside a load and jobs");
  drain_check();
endtask

// CAPACITY
task test_capacity();
  shape_case_t shapes[$];
  logic [31:0] pilots[];
  int unsigned slot;
  int unsigned batch;
  if (Cfg.lanes == 128) shapes = '{'{0, 255, 514}, '{1, 200, 650}};
  else shapes = '{'{0, 255, 514}, '{1, 187, 700}};
  u_mem.configure(4, 20, 5);
  host_init();
  foreach (shapes[i]) begin
    int unsigned m;
    int unsigned n;
    slot = shapes[i].slot;
    m = min2(shapes[i].m, Cfg.m_max);
    n = min2(shapes[i].n, SlotEntries / m);
    $display("capacity: slot %0d M %0d N %0d, %0d entries", slot, m, n, m * n);
    load_random_dictionary(slot, m, n);
    make_pilots(slot, 3, 0.6, 0.0, pilots);
    submit_job(slot, min2(4, Cfg.k_max), 32'h0, pilots);
    column_pilots(slot, n - 1, 0.8, pilots);
    submit_job(slot, 2, 32'h0, pilots);
    column_pilots(slot, n - 1 - ($urandom % (n % Cfg.lanes + 1)), 0.7, pilots);
    submit_job(slot, 2, 32'h0, pilots);
    doorbell();
    run_until(0);
  end

  // every M*N up to 131,072 passes the field check, one more atom fails it
  batch = 0;
  for (int unsigned m = 1; m <= Cfg.m_max; m++) begin
    int unsigned n;
    logic [8:0][31:0] desc;
    n = min2(Cfg.n_max, SlotEntries / m);
    desc = make_desc($urandom, m, n, 1, 0, ~slot_id[0], pilot_buffer(sq_tail),
                     result_buffer(sq_tail), 32'h0);
    submit_case(desc, StatusDictMismatch, $sformatf("M %0d N %0d", m, n));
    desc = make_desc($urandom, m, n + 1, 1, 0, ~slot_id[0], pilot_buffer(sq_tail),
                     result_buffer(sq_tail), 32'h0);
    submit_case(desc, StatusDescInvalid, $sformatf("M %0d N %0d", m, n + 1));
    batch += 2;
    if (batch >= 64) begin
      doorbell();
      run_until(0);
      batch = 0;
    end
  end
  doorbell();
  run_until(0);
  drain_check();
endtask

// RANDOM INITIAL RAM CONTENTS
task test_random_init();
  int unsigned m0;
  int unsigned n0;
  int unsigned m1;
  int unsigned n1;
  int unsigned nonzero;
  logic [38:0] image[][];
  logic [31:0] irq_status;
  m0 = Cfg.lanes / 2 - 3;
  n0 = 3 * Cfg.lanes + 7;
  m1 = min2(Cfg.lanes + 9, Cfg.m_max);
  n1 = 2 * Cfg.lanes + 5;
  u_mem.configure(10, 40, 10);

  // the run is only meaningful from random bank contents
  bank_snapshot(0, 64, image);
  nonzero = 0;
  foreach (image[b]) foreach (image[b][i]) if (image[b][i] != 0) nonzero++;
  check(nonzero > 32 * Cfg.lanes, $sformatf(
        "only %0d of %0d bank words start nonzero, run with +verilator+rand+reset+2", nonzero,
        64 * Cfg.lanes));

  host_init();
  load_random_dictionary(0, m0, n0);
  load_random_dictionary(1, m1, n1);
  submit_jobs_on(0, 5);
  submit_jobs_on(1, 5);
  doorbell();
  run_until(0);

  // full scrub of both slots with jobs alongside
  u_apb.write(RegScrubInterval, 2);
  submit_jobs_on(0, 3);
  submit_jobs_on(1, 3);
  doorbell();
  wait_sweep(0, full_words(m0, n0), "slot 0 sweep");
  wait_sweep(Cfg.slot_words, full_words(m1, n1), "slot 1 sweep");
  run_until(0);

  // a smaller dictionary over a larger one
  load_random_dictionary(0, 5, Cfg.lanes + 1);
  submit_jobs_on(0, 3);
  doorbell();
  wait_sweep(0, full_words(5, Cfg.lanes + 1), "slot 0 sweep after a smaller load");
  run_until(0);
  u_apb.write(RegScrubInterval, 0);

  u_apb.read_check(RegCntEccCorrected, 0, 32'hFFFF_FFFF, "CNT_ECC_CORRECTED from random contents");
  u_apb.read_check(RegCntEccFatal, 0, 32'hFFFF_FFFF, "CNT_ECC_FATAL from random contents");
  u_apb.read_check(RegErrlogStatus, 0, 32'hFFFF_FFFF, "ERRLOG_STATUS from random contents");
  u_apb.read(RegIrqStatus, irq_status);
  check(!irq_status[1], "IRQ_STATUS.ERROR set from random contents");
  check_eq(unwritten_reads, 0, "bank reads of never-written words");
  drain_check();
endtask
