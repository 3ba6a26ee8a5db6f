// SCRUB ROWS WITH SEVERAL DOUBLE-BIT WORDS
// One scrub read of a planted row that returned at least one of its double-bit words.
typedef struct {
  int unsigned     row;
  int unsigned     lowest;
  int unsigned     banks;
  longint unsigned cycle;
} multi_event_t;

scrub_plant_t multi_plants[$];
int unsigned multi_addrs[$];  // planted rows
int unsigned multi_doubles[$];  // double-bit words per planted row
int unsigned multi_writebacks[$];  // write-backs of single-bit words per planted row
multi_event_t multi_events[$];
int unsigned multi_repeats;
bit multi_watching;

function void multi_plant(int unsigned addr, int unsigned bank, bit uncorrectable);
  scrub_plant_t plant;
  plant.bank = bank;
  plant.addr = addr;
  plant.mask = random_mask(uncorrectable ? 2 : 1);
  plant.uncorrectable = uncorrectable;
  multi_plants.push_back(plant);
  if (multi_addrs.size() == 0 || multi_addrs[$] != addr) begin
    multi_addrs.push_back(addr);
    multi_doubles.push_back(0);
  end
  if (uncorrectable) multi_doubles[$]++;
endfunction

function void multi_plant_row(int unsigned addr, int unsigned doubles[], int unsigned singles[]);
  foreach (doubles[i]) multi_plant(addr, doubles[i], 1'b1);
  foreach (singles[i]) multi_plant(addr, singles[i], 1'b0);
endfunction

function int unsigned multi_row_index(int unsigned addr);
  foreach (multi_addrs[r]) if (multi_addrs[r] == addr) return r;
  return 0;
endfunction

function logic [31:0] multi_report_word2(int unsigned addr, int unsigned bank);
  return {16'(addr), 7'd0, 8'(bank), 1'b0};
endfunction

// Reads of double-bit words are taken as one event per cycle and row. A read with no read of
// another address since the row's last event is a second read within one visit of the row.
task multi_watch();
  bit left[];
  left = new[multi_addrs.size()];
  foreach (left[r]) left[r] = 1'b1;
  multi_writebacks = {};
  foreach (multi_addrs[r]) multi_writebacks.push_back(0);
  multi_repeats  = 0;
  multi_watching = 1'b1;
  fork
    while (multi_watching) begin
      @(negedge clk);
      foreach (multi_addrs[r]) begin
        multi_event_t found;
        int unsigned  addr;
        addr = multi_addrs[r];
        for (int b = 0; b < Cfg.lanes; b++)
        if (dict_en[b] && !dict_we[b] && dict_addr[b] != addr) left[r] = 1'b1;

        found.banks  = 0;
        found.lowest = Cfg.lanes;
        foreach (multi_plants[i]) begin
          int unsigned bank;
          bank = multi_plants[i].bank;
          if (multi_plants[i].addr != addr || !dict_en[bank] || dict_addr[bank] != addr) continue;
          if (!multi_plants[i].uncorrectable && dict_we[bank]) multi_writebacks[r]++;
          if (multi_plants[i].uncorrectable && !dict_we[bank]) begin
            found.banks++;
            if (bank < found.lowest) found.lowest = bank;
          end
        end
        if (found.banks != 0) begin
          found.row   = r;
          found.cycle = cycle;
          multi_events.push_back(found);
          if (!left[r]) multi_repeats++;
          left[r] = 1'b0;
        end
      end
    end
  join_none
endtask

// Counters, interrupt and log over the events from `first` on. Every event is one row read
// with a double-bit error and gives one SCRUBBER entry naming the lowest bank it returned.
task multi_check_reports(int unsigned first, logic [31:0] fatal_start, logic [31:0] lost_start,
                         string what);
  int unsigned events;
  int unsigned lost;
  int unsigned next;
  logic [31:0] value;
  events = multi_events.size() - first;
  for (int unsigned i = first; i < multi_events.size(); i++) begin
    multi_event_t seen;
    seen = multi_events[i];
    check_eq(seen.banks, multi_doubles[seen.row], $sformatf(
             "%s: double-bit words of row %0d returned by the scrub read at cycle %0d",
             what,
             multi_addrs[seen.row],
             seen.cycle
             ));
  end
  check_eq(multi_repeats, 0, {what, ": double-bit words read twice within one visit of their row"});
  foreach (multi_addrs[r]) begin
    bit seen_row;
    if (multi_doubles[r] == 0) continue;
    seen_row = 1'b0;
    for (int unsigned i = first; i < multi_events.size(); i++)
    if (multi_events[i].row == r) seen_row = 1'b1;
    check(seen_row, $sformatf(
          "%s: no scrub read returned the double-bit words of row %0d", what, multi_addrs[r]));
  end

  u_apb.read(RegCntEccFatal, value);
  check_eq(value - fatal_start, events, {what, ": CNT_ECC_FATAL against the row reads"});

  u_apb.read(RegIrqStatus, value);
  check(value[1], {what, ": IRQ_STATUS.ERROR not set by the scrubber reports"});
  check(irq === 1'b1, {what, ": irq_o low with IRQ_STATUS.ERROR set and enabled"});

  u_apb.read(RegErrlogStatus, value);
  lost = value[31:16] - lost_start[31:16];
  read_log();
  $display("%s: %0d entries held, %0d lost", what, log_entries.size(), lost);
  check_eq(log_entries.size() + lost, events, {what, ": error-log entries held and lost"});

  // Held entries must follow the reads in order, skipping only the lost ones.
  next = first;
  foreach (log_entries[i]) begin
    bit matched;
    matched = 1'b0;
    while (next < multi_events.size() && !matched) begin
      int unsigned addr;
      addr = multi_addrs[multi_events[next].row];
      if (log_entries[i].word0 == 32'h0F01_0007 && log_entries[i].word1 == slot_id[0] &&
          log_entries[i].word2 == multi_report_word2(
              addr, multi_events[next].lowest
          ))
        matched = 1'b1;
      next++;
    end
    if (!matched)
      fail($sformatf(
           "%s: error-log entry %08h %08h %08h matches no later scrub read",
           what,
           log_entries[i].word0,
           log_entries[i].word1,
           log_entries[i].word2
           ));
    else checks_passed++;
  end
  log_entries.delete();

  u_apb.write(RegIrqStatus, IrqError);
  wait_cycles(4);
  check(irq === 1'b0, {what, ": irq_o high after IRQ_STATUS.ERROR was cleared"});
endtask

task test_scrub_multi_fatal();
  int unsigned m;
  int unsigned n;
  int unsigned extent;
  int unsigned lanes;
  int unsigned distant;
  int unsigned first;
  logic [31:0] corrected_start;
  logic [31:0] fatal_start;
  logic [31:0] lost_start;
  logic [31:0] value;
  int unsigned rows_fatal;
  int unsigned none[];
  int unsigned singles;
  logic [38:0] image[][];
  m = 16;
  n = 2 * Cfg.lanes;
  extent = full_words(m, n);
  lanes = Cfg.lanes;
  distant = (90 * lanes) / 128;
  u_mem.configure(10, 40, 10);
  host_init();
  load_random_dictionary(0, m, n);
  load_random_dictionary(1, m, lanes);
  bank_snapshot(0, extent, image);

  // planted rows
  // Rows 20 and 21 hold one double-bit word each and are scrubbed one step apart.
  multi_plants.delete();
  multi_addrs.delete();
  multi_doubles.delete();
  multi_plant_row(2, '{0, lanes - 1}, none);
  multi_plant_row(6, '{5, 6, distant}, '{4, lanes / 3, lanes - 2});
  multi_plant_row(11, '{lanes / 2, lanes / 2 + 1}, '{0, lanes / 2 - 1, lanes / 2 + 2});
  multi_plant_row(15, '{1, 2, 3, lanes - 3}, '{0, lanes - 1});
  multi_plant_row(20, '{7}, '{8});
  multi_plant_row(21, '{lanes - 1}, none);
  multi_plant_row(27, none, '{9, lanes - 5});
  rows_fatal = 0;
  singles = 0;
  foreach (multi_doubles[r]) if (multi_doubles[r] != 0) rows_fatal++;
  foreach (multi_plants[i]) begin
    bank_flip(multi_plants[i].bank, multi_plants[i].addr, multi_plants[i].mask);
    if (multi_plants[i].uncorrectable)
      image[multi_plants[i].bank][multi_plants[i].addr] ^= multi_plants[i].mask;
    else singles++;
  end
  bank_sync();
  u_apb.write(RegIrqStatus, IrqCompletion | IrqError | IrqLoadDone);
  wait_cycles(4);
  check(irq === 1'b0, "irq_o high before the scrubber ran");
  u_apb.read(RegCntEccCorrected, corrected_start);
  multi_events.delete();
  multi_watch();

  // two passes, each checked on its own
  for (int pass = 0; pass < 2; pass++) begin
    string what;
    what  = $sformatf("pass %0d over slot 0", pass + 1);
    first = multi_events.size();
    u_apb.read(RegCntEccFatal, fatal_start);
    u_apb.read(RegErrlogStatus, lost_start);
    u_apb.write(RegScrubInterval, 64);
    wait_sweep(0, extent, what);
    u_apb.write(RegScrubInterval, 0);
    wait_cycles(256);
    $display("%s: %0d row reads with double-bit words", what, multi_events.size() - first);
    check(multi_events.size() - first >= rows_fatal, $sformatf(
          "%s: %0d row reads with double-bit words in %0d rows",
          what,
          multi_events.size() - first,
          rows_fatal
          ));
    multi_check_reports(first, fatal_start, lost_start, what);
  end

  // write-backs and bank contents
  foreach (multi_plants[i]) begin
    int unsigned r;
    if (multi_plants[i].uncorrectable) continue;
    r = multi_row_index(multi_plants[i].addr);
    multi_writebacks[r]--;
  end
  foreach (multi_addrs[r])
    check_eq(multi_writebacks[r], 0, $sformatf(
             "write-backs of row %0d beyond one for each corrected word", multi_addrs[r]));
  u_apb.read(RegCntEccCorrected, value);
  check_eq(value - corrected_start, singles, "CNT_ECC_CORRECTED against the corrected words");
  bank_compare(0, image, "slot 0 after two passes");

  // jobs on slot 1 beside a running scrubber
  first = multi_events.size();
  u_apb.read(RegCntEccCorrected, corrected_start);
  u_apb.read(RegCntEccFatal, fatal_start);
  u_apb.read(RegErrlogStatus, lost_start);
  u_apb.write(RegScrubInterval, 16);
  submit_jobs_on(1, 6);
  doorbell();
  wait_sweep(0, extent, "pass beside jobs on slot 1");
  run_until(0);
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(256);
  u_apb.write(RegIrqStatus, IrqCompletion);
  $display("scrubber beside jobs on slot 1: %0d row reads with double-bit words",
           multi_events.size() - first);
  check(multi_events.size() - first >= rows_fatal, $sformatf(
        "scrubber beside jobs: %0d row reads with double-bit words in %0d rows",
        multi_events.size() - first,
        rows_fatal
        ));
  multi_check_reports(first, fatal_start, lost_start, "scrubber beside jobs on slot 1");
  u_apb.read_check(RegCntEccCorrected, corrected_start, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED beside jobs on slot 1");
  u_apb.read_check(RegCntJobErrors, completions_error, 32'hFFFF_FFFF,
                   "CNT_JOB_ERRORS beside the scrubber reports");
  multi_watching = 1'b0;
  wait_cycles(2);

  // repaired rows give no findings
  foreach (multi_plants[i])
    if (multi_plants[i].uncorrectable)
      bank_flip(multi_plants[i].bank, multi_plants[i].addr, multi_plants[i].mask);
  bank_sync();
  u_apb.read(RegCntEccCorrected, corrected_start);
  u_apb.read(RegCntEccFatal, fatal_start);
  u_apb.write(RegScrubInterval, 1);
  wait_sweep(0, extent, "pass over the repaired rows");
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(256);
  u_apb.read_check(RegCntEccCorrected, corrected_start, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED over the repaired rows");
  u_apb.read_check(RegCntEccFatal, fatal_start, 32'hFFFF_FFFF,
                   "CNT_ECC_FATAL over the repaired rows");
  read_log();
  expect_log_empty("pass over the repaired rows");

  // jobs on both slots
  submit_jobs_on(0, 3);
  submit_jobs_on(1, 2);
  doorbell();
  run_until(0);
  drain_check();
endtask

// WATCHDOG OVER BACK-TO-BACK TARGET JOBS
// The limit is one lone job's run plus 12.5 %, measured as in watchdog_b2b, and the jobs
// then run at the target shape and bus setup of cycle_target.
task test_watchdog_b2b_target();
  job_t single;
  longint unsigned own_run;
  longint unsigned start;
  int unsigned limit;
  int unsigned count;
  int unsigned m;
  int unsigned k;
  logic [31:0] pilots[];
  if (!$value$plusargs("JOBS=%d", count)) count = 64;
  m = min2(128, Cfg.m_max);
  k = min2(16, Cfg.k_max);
  u_mem.configure(100, 300, 25);
  u_mem.keep_events = 1'b1;
  worst_admission   = 0;
  host_init();
  load_random_dictionary(0, m, 512);
  u_apb.write(RegWatchdogLimit, 0);

  // one job alone
  u_mem.clear_events();
  make_pilots(0, k, 0.7, 0.05, pilots);
  submit_job(0, k, 32'h0, pilots);
  single = jobs[$];
  doorbell();
  collect_errors();
  own_run = last_event(AxiEventB, cq_entry(single.pos), cq_entry(single.pos) + 15) -
      first_event(AxiEventRLast, sq_entry(single.pos), sq_entry(single.pos) + DescBytes - 1);
  check(own_run > 0 && own_run < 1_000_000, $sformatf("run of the lone job, %0d cycles", own_run));
  limit = own_run + own_run / 8;
  $display("watchdog_b2b_target: one job at M %0d N 512 K %0d runs %0d cycles, limit %0d", m, k,
           own_run, limit);
  u_apb.write(RegWatchdogLimit, limit);
  u_apb.read_check(RegWatchdogLimit, limit, 32'hFFFF_FFFF, "WATCHDOG_LIMIT");

  // back-to-back jobs under the limit
  snap_counters();
  for (int unsigned j = 0; j < count; j++) begin
    make_pilots(0, k, 0.7, 0.05, pilots);
    submit_job(0, k, 32'h0, pilots);
  end
  start = cycle;
  doorbell();
  collect_errors();
  $display("watchdog_b2b_target: %0d jobs, %0d cycles per job", count,
           (last_completion_cycle - start) / count);
  check_counters(count, 0, 0, 0, 0, 0, 0, 0, "target jobs under the watchdog");
  u_apb.read_check(RegCntWatchdog, 0, 32'hFFFF_FFFF, "CNT_WATCHDOG after the target jobs");
  check_error_irq(1'b0, "target jobs under the watchdog");
  expect_job_log_empty("target jobs under the watchdog");
  u_apb.write(RegWatchdogLimit, 0);
  drain_check();
endtask
