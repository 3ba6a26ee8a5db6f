// SCRUBBER ROWS WITH SEVERAL FLAGGED BANKS
typedef struct {
  int unsigned bank;
  int unsigned addr;
  logic [38:0] mask;
  bit          uncorrectable;
} scrub_plant_t;

scrub_plant_t scrub_plants[$];
int unsigned  scrub_double_reads[];
int unsigned  scrub_repeat_reads[];
bit           scrub_row_left[];
bit           scrub_watching;

function void scrub_plant(int unsigned bank, int unsigned addr, bit uncorrectable);
  scrub_plant_t plant;
  plant.bank   = bank;
  plant.addr   = addr;
  plant.mask   = random_mask(uncorrectable ? 2 : 1);
  plant.uncorrectable = uncorrectable;
  scrub_plants.push_back(plant);
endfunction

// Reads of every planted double-bit word at the bank ports, and reads of one that come
// before any other row was read since its last read.
task scrub_watch();
  scrub_double_reads = new[scrub_plants.size()];
  scrub_repeat_reads = new[scrub_plants.size()];
  scrub_row_left = new[scrub_plants.size()];
  foreach (scrub_row_left[i]) scrub_row_left[i] = 1'b1;
  scrub_watching = 1'b1;
  fork
    while (scrub_watching) begin
      @(negedge clk);
      foreach (scrub_plants[i]) begin
        if (!scrub_plants[i].uncorrectable) continue;
        for (int b = 0; b < Cfg.lanes; b++) begin
          if (dict_en[b] && !dict_we[b] && dict_addr[b] != scrub_plants[i].addr)
            scrub_row_left[i] = 1'b1;
        end
        if (dict_en[scrub_plants[i].bank] && !dict_we[scrub_plants[i].bank]
            && dict_addr[scrub_plants[i].bank] == scrub_plants[i].addr) begin
          scrub_double_reads[i]++;
          if (!scrub_row_left[i]) scrub_repeat_reads[i]++;
          scrub_row_left[i] = 1'b0;
        end
      end
    end
  join_none
endtask

task test_scrub_rows();
  int unsigned m;
  int unsigned n;
  int unsigned extent;
  int unsigned lanes;
  int unsigned singles;
  int unsigned reads;
  int unsigned lost;
  int unsigned matched;
  logic [31:0] corrected_start;
  logic [31:0] fatal_start;
  logic [31:0] lost_start;
  logic [31:0] value;
  logic [38:0] image[][];
  m = 16;
  n = 2 * Cfg.lanes;
  extent = full_words(m, n);
  lanes = Cfg.lanes;
  u_mem.configure(10, 40, 10);
  host_init();
  load_random_dictionary(0, m, n);
  bank_snapshot(0, extent, image);

  // planted rows
  // A double-bit word below two corrected banks, a double-bit word above a corrected bank,
  // a lone double-bit word and a lone correction in the last bank.
  scrub_plants.delete();
  scrub_plant(1, 5, 1'b1);
  scrub_plant(lanes / 2, 5, 1'b0);
  scrub_plant(lanes - 2, 5, 1'b0);
  scrub_plant(2, 11, 1'b0);
  scrub_plant(lanes / 2 + 1, 11, 1'b1);
  scrub_plant(3, 20, 1'b1);
  scrub_plant(lanes - 1, 26, 1'b0);
  singles = 0;
  foreach (scrub_plants[i]) begin
    bank_flip(scrub_plants[i].bank, scrub_plants[i].addr, scrub_plants[i].mask);
    if (scrub_plants[i].uncorrectable)
      image[scrub_plants[i].bank][scrub_plants[i].addr] ^= scrub_plants[i].mask;
    else singles++;
  end
  bank_sync();
  u_apb.read(RegCntEccCorrected, corrected_start);
  u_apb.read(RegCntEccFatal, fatal_start);
  u_apb.read(RegErrlogStatus, lost_start);

  // two passes, then stop
  scrub_watch();
  u_apb.write(RegScrubInterval, 1);
  wait_sweep(0, extent, "first pass over the planted rows");
  wait_sweep(0, extent, "second pass over the planted rows");
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(256);
  scrub_watching = 1'b0;
  wait_cycles(2);

  // counters against the reads
  reads = 0;
  foreach (scrub_plants[i]) begin
    if (!scrub_plants[i].uncorrectable) continue;
    $display("double-bit word bank %0d address %0d: %0d reads, %0d repeated within a row visit",
             scrub_plants[i].bank, scrub_plants[i].addr, scrub_double_reads[i],
             scrub_repeat_reads[i]);
    check(scrub_double_reads[i] >= 2, $sformatf(
          "double-bit word bank %0d address %0d read %0d times in two passes",
          scrub_plants[i].bank, scrub_plants[i].addr, scrub_double_reads[i]));
    check_eq(scrub_repeat_reads[i], 0, $sformatf(
             "reads of the double-bit word bank %0d address %0d within one visit of its row",
             scrub_plants[i].bank, scrub_plants[i].addr));
    reads += scrub_double_reads[i];
  end
  u_apb.read(RegCntEccFatal, value);
  check_eq(value - fatal_start, reads, "CNT_ECC_FATAL against the row reads with a double-bit word");
  u_apb.read(RegCntEccCorrected, value);
  check_eq(value - corrected_start, singles, "CNT_ECC_CORRECTED against the write-backs");
  bank_compare(0, image, "slot 0 after the passes");

  // interrupt and log
  u_apb.read(RegIrqStatus, value);
  check(value[1], "IRQ_STATUS.ERROR not set by the scrubber reports");
  check(irq === 1'b1, "irq_o low after scrubber reports");
  u_apb.read(RegErrlogStatus, value);
  lost = value[31:16] - lost_start[31:16];
  read_log();
  check_eq(log_entries.size() + lost, reads, "error-log entries held and lost against CNT_ECC_FATAL");
  matched = 0;
  foreach (log_entries[i]) begin
    bit named = 1'b0;
    foreach (scrub_plants[j]) begin
      if (scrub_plants[j].uncorrectable && log_entries[i].word2 ==
          {16'(scrub_plants[j].addr), 7'd0, 8'(scrub_plants[j].bank), 1'b0})
        named = 1'b1;
    end
    if (named && log_entries[i].word0 == {3'd0, 5'(ErrSrcScrubber), 8'h01, 8'h00, 8'h07}
        && log_entries[i].word1 == slot_id[0])
      matched++;
    else
      fail($sformatf("error-log entry %08h %08h %08h is no scrubber report of a planted word",
                     log_entries[i].word0, log_entries[i].word1, log_entries[i].word2));
  end
  check_eq(matched, log_entries.size(), "scrubber reports naming a planted double-bit word");
  log_entries.delete();
  u_apb.write(RegIrqStatus, IrqError);
  wait_cycles(4);
  check(irq === 1'b0, "irq_o high after IRQ_STATUS.ERROR was cleared");

  // repaired rows give no findings
  foreach (scrub_plants[i]) begin
    if (scrub_plants[i].uncorrectable) bank_flip(scrub_plants[i].bank, scrub_plants[i].addr,
                                          scrub_plants[i].mask);
  end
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

  // jobs after the scrubber
  submit_jobs_on(0, 3);
  doorbell();
  run_until(0);
  drain_check();
endtask
