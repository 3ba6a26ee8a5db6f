// ECC HELPERS
// Draws pilots until the model runs the job to K_REACHED with k atoms and no rejection, so
// every column written is read again and every R entry reaches the back substitution.
task plan_job(int unsigned slot, int unsigned k, ref logic [31:0] pilots[]);
  for (int attempt = 0; attempt < 64; attempt++) begin
    make_pilots(slot, k, 0.5, 0.02, pilots);
    omp_model_tune(tune_pivot, tune_reject, tune_stall);
    foreach (pilots[i]) omp_model_pilot_word(i, pilots[i]);
    omp_model_run(slot, slot_m[slot], slot_n[slot], k, 32'h0);
    if (omp_model_result(0) == StopKReached && omp_model_result(1) == k &&
        omp_model_result(3) == 0)
      return;
  end
  fail($sformatf("no pilots on slot %0d run to K_REACHED at K %0d without a rejection", slot, k));
endtask

// An atom of the last submitted job that no column fetch reads.
function int unsigned unfetched_atom(int unsigned slot);
  int unsigned atom;
  do atom = $urandom % slot_n[slot]; while (omp_model_fetches(atom) != 0);
  return atom;
endfunction

task ecc_counters(output logic [31:0] corrected, output logic [31:0] fatal);
  u_apb.peek(RegCntEccCorrected, corrected);
  u_apb.peek(RegCntEccFatal, fatal);
endtask

task check_ecc_counts(logic [31:0] corrected_before, logic [31:0] fatal_before,
                      int unsigned corrected, int unsigned fatal, string what);
  u_apb.read_check(RegCntEccCorrected, corrected_before + corrected, 32'hFFFF_FFFF, {
                   what, ": CNT_ECC_CORRECTED"});
  u_apb.read_check(RegCntEccFatal, fatal_before + fatal, 32'hFFFF_FFFF, {what, ": CNT_ECC_FATAL"});
endtask

// The flip must have landed and been read, or the check that follows proves nothing.
function void check_fault_read(ram_e ram, string what);
  check(faults[ram].flips == 1, $sformatf("%s: %s flip applied %0d times, expected once", what,
                                          ram_name(ram), faults[ram].flips));
  check(faults[ram].reads >= 1, $sformatf("%s: faulty %s word at 0x%0h was never read", what,
                                          ram_name(ram), faults[ram].addr));
endfunction

task repair(ram_e ram);
  repair_fault(ram);
  wait_cycles(3);
endtask

// Submits the last planned job as one that must end ECC_UNCORRECTABLE.
function job_t expect_fatal();
  jobs[$].status = StatusEccUncorrectable;
  jobs[$].status_only = 1'b1;
  return jobs[$];
endfunction

task run_submitted();
  doorbell();
  collect_all();
endtask

// Result header, log entry and interrupt of a job that read a double-bit error.
task check_fatal_job(job_t job, int unsigned source, string what);
  logic [127:0] beat;
  logic [31:0] value;
  logic [31:0] expected;
  int unsigned held;

  beat = u_mem.read128(job.result_addr);
  check_eq(beat[31:0], job.tag, {what, ": result tag"});
  check_eq(beat[39:32], StatusEccUncorrectable, {what, ": result status"});

  // R store entries may trail the completion
  wait_cycles(200);
  u_apb.read(RegErrlogStatus, value);
  held = value[4:0];
  check(held >= 1, {what, ": error log empty"});
  check_eq(value[31:16], 0, {what, ": error-log entries lost"});
  expected = {3'd0, source[4:0], 7'd0, 1'b0, job.pos[7:0], StatusEccUncorrectable};
  for (int unsigned i = 0; i < held; i++) begin
    u_apb.read_check(RegErrlogEntry0, expected, 32'h1F01_FFFF, $sformatf(
                     "%s: error-log entry %0d", what, i));
    u_apb.read_check(RegErrlogEntry1, job.tag, 32'hFFFF_FFFF, {what, ": error-log tag"});
    u_apb.read_check(RegErrlogEntry2, 0, 32'hFFFF_FFFF, {what, ": error-log detail"});
    u_apb.write(RegErrlogPop, 0);
  end
  u_apb.read_check(RegErrlogStatus, 0, 32'h1F, {what, ": error log after the pops"});

  u_apb.read(RegIrqStatus, value);
  check(value[1], {what, ": IRQ_STATUS.ERROR not set"});
  u_apb.write(RegIrqStatus, IrqError);
endtask

// A clean job after a fault must complete normally and leave the counters alone.
task clean_job(int unsigned slot, int unsigned k, string what);
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  plan_job(slot, k, pilots);
  submit_job(slot, k, 32'h0, pilots);
  ecc_counters(corrected, fatal);
  run_submitted();
  check_ecc_counts(corrected, fatal, 0, 0, {what, ", clean job after it"});
endtask

function int unsigned ecc_k(int unsigned k);
  return k < Cfg.k_max ? k : Cfg.k_max;
endfunction

// DICTIONARY BANKS
task dict_fault_job(int unsigned k, int unsigned bits, bit fetched, bit in_fetch, string what);
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  job_t job;
  int unsigned atom;
  int unsigned row;
  int unsigned bank;
  int unsigned addr;
  int unsigned reads;

  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job = bits == 2 ? expect_fatal() : jobs[$];
  atom = fetched ? job.atoms[in_fetch ? 0 : $urandom%k] : unfetched_atom(0);
  reads = job.iterations + omp_model_fetches(atom);
  row = $urandom % slot_m[0];
  dict_location(0, slot_m[0], row, atom, bank, addr);

  // a read trigger flips the word after the first search has read it
  if (in_fetch) arm_fault(RamDict, bank, addr, 0, random_mask(bits), TrigRead, RamDict, addr);
  else arm_fault(RamDict, bank, addr, 0, random_mask(bits));
  wait_cycles(3);
  ecc_counters(corrected, fatal);
  run_submitted();

  what = $sformatf("%s (atom %0d, row %0d, bank %0d)", what, atom, row, bank);
  check_fault_read(RamDict, what);
  if (bits == 1) begin
    check_eq(faults[RamDict].reads, reads, {what, ": bank reads of the faulty word"});
    check_ecc_counts(corrected, fatal, reads, 0, what);
  end else begin
    check_ecc_counts(corrected, fatal, 0, faults[RamDict].reads, what);
    check_fatal_job(job, ErrSrcDictEcc, what);
  end
  repair(RamDict);
endtask

task test_ecc_dict();
  int unsigned k;
  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 40, 2 * Cfg.lanes);
  k = ecc_k(6);

  dict_fault_job(k, 1, 1'b0, 1'b0, "single-bit error in a searched atom");
  dict_fault_job(k, 1, 1'b1, 1'b0, "single-bit error in a selected atom");
  dict_fault_job(k, 2, 1'b0, 1'b0, "double-bit error read by an atom search");
  clean_job(0, k, "double-bit dictionary error");
  dict_fault_job(k, 2, 1'b1, 1'b1, "double-bit error read by a column fetch");
  clean_job(0, k, "double-bit error in a column fetch");
  drain_check();
endtask

// Q STORE
task qstore_fault_job(int unsigned k, int unsigned bits, string what);
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  job_t job;
  int unsigned lane;

  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job = bits == 2 ? expect_fatal() : jobs[$];
  lane = $urandom % min2(slot_m[0], Cfg.lanes);
  arm_fault(RamQStore, 0, 0, lane, random_mask(bits), TrigWrite, RamQStore, 0);
  ecc_counters(corrected, fatal);
  run_submitted();

  what = $sformatf("%s (column 0, lane %0d)", what, lane);
  check_fault_read(RamQStore, what);
  if (bits == 1) begin
    check_ecc_counts(corrected, fatal, faults[RamQStore].reads, 0, what);
  end else begin
    check_ecc_counts(corrected, fatal, 0, faults[RamQStore].reads, what);
    check_fatal_job(job, ErrSrcQStoreEcc, what);
  end
  repair(RamQStore);
endtask

task test_ecc_qstore();
  int unsigned k;
  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 40, 2 * Cfg.lanes);
  k = ecc_k(5);

  qstore_fault_job(k, 1, "single-bit Q store error");
  qstore_fault_job(k, 2, "double-bit Q store error");
  clean_job(0, k, "double-bit Q store error");
  drain_check();
endtask

// PILOT BUFFER
task pilot_fault_job(int unsigned k, int unsigned bits, string what);
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  job_t job;
  int unsigned row;
  int unsigned word;

  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job = bits == 2 ? expect_fatal() : jobs[$];
  row = $urandom % ((slot_m[0] + PilotRowWords - 1) / PilotRowWords);
  word = $urandom % min2(PilotRowWords, slot_m[0] - PilotRowWords * row);
  arm_fault(RamPilot, 0, row, word, random_mask(bits), TrigWrite, RamPilot, row);
  ecc_counters(corrected, fatal);
  run_submitted();

  // the buffer is read once, at the job start
  what = $sformatf("%s (row %0d, word %0d)", what, row, word);
  check_fault_read(RamPilot, what);
  check_eq(faults[RamPilot].reads, 1, {what, ": reads of the faulty row"});
  if (bits == 1) begin
    check_ecc_counts(corrected, fatal, 1, 0, what);
  end else begin
    check_ecc_counts(corrected, fatal, 0, 1, what);
    check_fatal_job(job, ErrSrcPilotEcc, what);
  end
  repair(RamPilot);
endtask

task test_ecc_pilot();
  int unsigned k;
  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 40, 2 * Cfg.lanes);
  k = ecc_k(4);

  pilot_fault_job(k, 1, "single-bit pilot buffer error");
  pilot_fault_job(k, 2, "double-bit pilot buffer error");
  clean_job(0, k, "double-bit pilot buffer error");
  drain_check();
endtask

// R STORE
task rstore_fault_job(int unsigned k, int unsigned bits, string what);
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  job_t job;
  int unsigned part;

  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job = bits == 2 ? expect_fatal() : jobs[$];
  part = $urandom % 2;
  arm_fault(RamRStore, 0, 0, part, random_mask(bits), TrigRStoreRead);
  ecc_counters(corrected, fatal);
  run_submitted();

  what = {what, part ? " (imaginary part)" : " (real part)"};
  check_fault_read(RamRStore, what);
  if (bits == 1) begin
    check_ecc_counts(corrected, fatal, faults[RamRStore].reads, 0, what);
  end else begin
    check_ecc_counts(corrected, fatal, 0, faults[RamRStore].reads, what);
    check_fatal_job(job, ErrSrcRStoreEcc, what);
  end
  repair(RamRStore);
endtask

task test_ecc_rstore();
  int unsigned k;
  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 40, 2 * Cfg.lanes);
  k = ecc_k(4);

  rstore_fault_job(k, 1, "single-bit R store error");
  rstore_fault_job(k, 2, "double-bit R store error");
  clean_job(0, k, "double-bit R store error");
  drain_check();
endtask

// LOAD BUFFER
task start_unchecked_load(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                ref logic [31:0] words[]);
  longint unsigned src;
  src = DictBase + longint'(load_count % 16) * DictStride + longint'($urandom % 256) * 16;
  load_count++;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  omp_model_dict_shape(slot, m, n);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {n[15:0], m[15:0]});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, omp_model_dict_crc(slot));
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (slot << 8));
endtask

task test_ecc_loadbuf();
  logic [31:0] words[];
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  logic [31:0] axi_errors;
  logic [31:0] load_fails;
  logic [31:0] status;
  int unsigned m;
  int unsigned n;
  int unsigned beats;
  int unsigned k;
  string what;
  u_mem.configure(2, 16, 0);
  host_init();
  m = 32;
  n = 2 * Cfg.lanes;
  beats = m * n / LoadRowWords;
  k = ecc_k(4);

  // single-bit error in one beat
  what = "single-bit load buffer error";
  make_dictionary(m, n, words);
  arm_fault(RamLoadBuf, 0, 0, $urandom % LoadRowWords, random_mask(1), TrigWrite, RamLoadBuf, -1,
            rand_range(1, beats), 1'b1);
  ecc_counters(corrected, fatal);
  load_dictionary(0, m, n, 32'hEC0_0001, words);
  check_fault_read(RamLoadBuf, what);
  check_eq(faults[RamLoadBuf].reads, 1, {what, ": reads of the faulty entry"});
  check_ecc_counts(corrected, fatal, 1, 0, what);
  clean_job(0, k, what);

  // double-bit error fails the load
  what = "double-bit load buffer error";
  make_dictionary(m, n, words);
  arm_fault(RamLoadBuf, 0, 0, $urandom % LoadRowWords, random_mask(2), TrigWrite, RamLoadBuf, -1,
            rand_range(1, beats), 1'b1);
  ecc_counters(corrected, fatal);
  u_apb.peek(RegCntAxiErrors, axi_errors);
  u_apb.peek(RegCntLoadFails, load_fails);
  start_unchecked_load(1, m, n, 32'hEC0_0002, words);
  wait_load(status);
  check_eq(status, LoadReadError | (1 << 8), {what, ": LOAD_STATUS"});
  slot_state[1] = SlotFailed;
  check_slot_registers(1);
  check_slot_registers(0);
  check_fault_read(RamLoadBuf, what);
  check_eq(faults[RamLoadBuf].reads, 1, {what, ": reads of the faulty entry"});
  check_ecc_counts(corrected, fatal, 0, 1, what);
  u_apb.read_check(RegCntAxiErrors, axi_errors, 32'hFFFF_FFFF, {what, ": CNT_AXI_ERRORS"});
  u_apb.read_check(RegCntLoadFails, load_fails + 1, 32'hFFFF_FFFF, {what, ": CNT_LOAD_FAILS"});
  u_apb.read_check(RegErrlogStatus, 1, 32'hFFFF_001F, {what, ": error log"});
  u_apb.read_check(RegErrlogEntry0, {3'd0, ErrSrcLoadBufEcc, 7'd0, 1'b1, 8'd0, 4'd0, LoadReadError},
                   32'h1F01_FFFF, {what, ": error-log entry"});
  u_apb.read_check(RegErrlogEntry1, 32'hEC0_0002, 32'hFFFF_FFFF, {what, ": error-log dictionary ID"});
  u_apb.read_check(RegErrlogEntry2, 1, 32'hFFFF_FFFF, {what, ": error-log slot"});
  u_apb.write(RegErrlogPop, 0);
  u_apb.read(RegIrqStatus, status);
  check(status[1] && status[2], {what, ": IRQ_STATUS.ERROR and LOAD_DONE"});
  u_apb.write(RegIrqStatus, IrqError | IrqLoadDone);

  // the slot loads again and serves jobs
  make_dictionary(m, n, words);
  ecc_counters(corrected, fatal);
  load_dictionary(1, m, n, 32'hEC0_0003, words);
  check_ecc_counts(corrected, fatal, 0, 0, "clean load after a double-bit error");
  clean_job(1, k, what);
  clean_job(0, k, what);
  drain_check();
endtask

// LAST ITERATION
// The flip lands when column K-2 is written, so only iteration K reads it, and K_REACHED
// fires in that same iteration.
task test_ecc_last();
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  job_t job;
  int unsigned k;
  int unsigned atom;
  int unsigned row;
  int unsigned bank;
  int unsigned addr;
  int unsigned lane;
  string what;
  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 40, 2 * Cfg.lanes);
  k = ecc_k(4);

  // Q store column 0, read by the last MGS pass
  what = "double-bit Q store error in the last iteration";
  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job  = expect_fatal();
  lane = $urandom % min2(slot_m[0], Cfg.lanes);
  arm_fault(RamQStore, 0, 0, lane, random_mask(2), TrigWrite, RamQStore, (k - 2) * QFolds);
  ecc_counters(corrected, fatal);
  run_submitted();
  check_fault_read(RamQStore, what);
  check_ecc_counts(corrected, fatal, 0, faults[RamQStore].reads, what);
  check_fatal_job(job, ErrSrcQStoreEcc, what);
  repair(RamQStore);
  clean_job(0, k, what);

  // dictionary word read once, by the last search
  what = "double-bit dictionary error in the last search";
  plan_job(0, k, pilots);
  submit_job(0, k, 32'h0, pilots);
  job  = expect_fatal();
  atom = unfetched_atom(0);
  row  = $urandom % slot_m[0];
  dict_location(0, slot_m[0], row, atom, bank, addr);
  arm_fault(RamDict, bank, addr, 0, random_mask(2), TrigWrite, RamQStore, (k - 2) * QFolds);
  ecc_counters(corrected, fatal);
  run_submitted();
  check_fault_read(RamDict, what);
  check_eq(faults[RamDict].reads, 1, {what, ": bank reads of the faulty word"});
  check_ecc_counts(corrected, fatal, 0, 1, what);
  check_fatal_job(job, ErrSrcDictEcc, what);
  repair(RamDict);
  clean_job(0, k, what);
  drain_check();
endtask
