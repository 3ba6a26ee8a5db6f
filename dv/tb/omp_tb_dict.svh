// LOAD HELPERS
// Starts a load through the LOAD registers without waiting for its end.
task fill_start_load(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                ref logic [31:0] words[], output longint unsigned started);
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
  started = cycle;
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (slot << 8));
endtask

// Waits for LOAD_DONE, checks a good end and returns the cycles since the start.
task fill_finish_load(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                 ref logic [31:0] words[], input longint unsigned started,
                 output longint unsigned cycles);
  logic [31:0] status;

  do begin
    wait_cycles(16);
    u_apb.peek(RegIrqStatus, status);
  end while (!status[2] && cycle - started < 8_000_000);
  cycles = cycle - started;
  u_apb.read_check(RegLoadStatus, LoadOk | (slot << 8), 32'h10F, $sformatf(
                   "LOAD_STATUS after loading slot %0d, M %0d N %0d", slot, m, n));
  u_apb.write(RegIrqStatus, IrqLoadDone);

  slot_words[slot] = words;
  slot_state[slot] = SlotValid;
  slot_m[slot] = m;
  slot_n[slot] = n;
  slot_id[slot] = dict_id;
  check_slot_registers(slot);
endtask

task check_no_ecc_events(string what);
  u_apb.read_check(RegCntEccCorrected, 0, 32'hFFFF_FFFF, {"CNT_ECC_CORRECTED ", what});
  u_apb.read_check(RegCntEccFatal, 0, 32'hFFFF_FFFF, {"CNT_ECC_FATAL ", what});
endtask

// Words per bank that a dictionary occupies, the packed group included.
function int unsigned dict_extent(int unsigned m, int unsigned n);
  return (m * n + Cfg.lanes - 1) / Cfg.lanes;
endfunction

// LOAD BESIDE RUNNING JOBS
// Loads the standby slot while K=16 jobs search the other one, and reports the load time
// with idle banks and beside the jobs.
task test_fill_beside_jobs();
  logic [31:0] words[];
  logic [31:0] pilots[];
  longint unsigned started;
  longint unsigned idle_cycles;
  longint unsigned busy_cycles;
  int unsigned m;
  int unsigned n;
  int unsigned k;

  u_mem.configure(100, 300, 25);
  host_init();
  m = min2(Cfg.m_max, 128);
  n = 512;
  k = min2(Cfg.k_max, 16);

  // idle banks
  make_dictionary(m, n, words);
  fill_start_load(0, m, n, 32'hD1C7_0100, words, started);
  fill_finish_load(0, m, n, 32'hD1C7_0100, words, started, idle_cycles);
  $display("load of a %0d x %0d dictionary with idle banks: %0d cycles", m, n, idle_cycles);

  // beside jobs on slot 0
  for (int job = 0; job < 6; job++) begin
    make_pilots(0, 8, 0.5, 0.0, pilots);
    submit_job(0, k, 32'h0, pilots);
  end
  doorbell();
  wait_cycles(3000);
  u_apb.read_check(RegStatus, 1, 32'h1, "STATUS.BUSY before the standby load");
  make_dictionary(m, n, words);
  fill_start_load(1, m, n, 32'hD1C7_0101, words, started);
  fill_finish_load(1, m, n, 32'hD1C7_0101, words, started, busy_cycles);
  $display("load of a %0d x %0d dictionary beside K=%0d jobs: %0d cycles", m, n, k, busy_cycles);
  u_apb.read_check(RegStatus, 1, 32'h1, "STATUS.BUSY at the end of the standby load");
  u_apb.read_check(RegSlot0State, SlotValid, 32'h3, "SLOT0_STATE during the slot 1 load");
  collect_all();

  // both slots serve
  for (int job = 0; job < 6; job++) submit_random_job(job % 2);
  run_batch();
  check_no_ecc_events("after loads beside jobs");
  drain_check();
endtask

// REFUSED LOADS
// Shapes outside the build limits go to slot 0 while slot 1 serves jobs.
task test_load_refused();
  logic [31:0] words[];
  logic [31:0] pilots[];
  logic [31:0] value;
  int unsigned shapes[$];
  int unsigned refusals;

  u_mem.configure(20, 80, 20);
  host_init();
  load_random_dictionary(1, min2(Cfg.m_max, 96), 300);

  // M*N above a slot first, then each field out of range
  if (Cfg.m_max * Cfg.n_max > SlotEntries) shapes.push_back({16'(Cfg.n_max), 16'(Cfg.m_max)});
  shapes.push_back({16'(SlotEntries / Cfg.m_max + 1), 16'(Cfg.m_max)});
  shapes.push_back({16'(10), 16'(Cfg.m_max + 1)});
  shapes.push_back({16'(Cfg.n_max + 1), 16'(2)});
  shapes.push_back({16'(10), 16'(0)});
  shapes.push_back({16'(0), 16'(10)});
  shapes.push_back({16'(10), 16'h8000 | 16'(4)});

  for (int job = 0; job < 4; job++) submit_random_job(1);
  doorbell();
  refusals = 0;
  foreach (shapes[i]) begin
    if (shapes[i][15:0] != 0 && shapes[i][15:0] <= Cfg.m_max && shapes[i][31:16] != 0 &&
        shapes[i][31:16] <= Cfg.n_max && int'(shapes[i][15:0]) * int'(shapes[i][31:16]) <= SlotEntries)
      continue;
    u_apb.write(RegIrqStatus, IrqLoadDone);
    u_apb.write(RegLoadSrcLo, DictBase[31:0]);
    u_apb.write(RegLoadShape, shapes[i]);
    u_apb.write(RegLoadDictId, 32'hBAD5_0000 + i);
    u_apb.write(RegLoadCtrl, LoadCtrlStart);
    wait_cycles(8);
    u_apb.read_check(RegLoadStatus, LoadBadShape, 32'h10F, $sformatf(
                     "LOAD_STATUS of a load of M %0d N %0d", shapes[i][15:0], shapes[i][31:16]));
    u_apb.read_check(RegIrqStatus, IrqLoadDone, IrqLoadDone, "LOAD_DONE after a refused load");
    u_apb.read_check(RegSlot0State, SlotEmpty, 32'h3, "SLOT0_STATE after a refused load");
    check_slot_registers(1);
    u_apb.read(RegErrlogStatus, value);
    if (value[4:0] != 0) begin
      u_apb.read_check(RegErrlogEntry0, {3'd0, 5'h0E, 7'd0, 1'b1, 8'd0, 8'(LoadBadShape)},
                       32'h1F01_FFFF, "error log entry of a refused load");
      u_apb.read_check(RegErrlogEntry1, 32'hBAD5_0000 + i, 32'hFFFF_FFFF,
                       "dictionary ID of a refused load");
      u_apb.write(RegErrlogPop, 0);
    end else begin
      fail("no error log entry for a refused load");
    end
    refusals++;
  end
  check(refusals >= 5, "too few refused shapes in this build");

  // jobs on slot 1 are untouched, and slot 0 still loads
  collect_all();
  load_random_dictionary(0, min2(Cfg.m_max, 40), 70);
  submit_random_job(0);
  submit_random_job(1);
  run_batch();
  check_no_ecc_events("after refused loads");
  drain_check();
endtask

// SCRUB OF PACKED SLOTS
// Both slots end in a part-filled row. The scrubber walks them over random RAM contents,
// finds one injected single-bit error in slot 1 and one double-bit error in slot 0, and
// nothing else.
task test_scrub_extent();
  logic [31:0] value;
  logic [38:0] clean;
  logic [38:0] single;
  int unsigned m0;
  int unsigned n0;
  int unsigned m1;
  int unsigned n1;
  int unsigned extent0;
  int unsigned extent1;
  int unsigned single_addr;
  int unsigned double_addr;
  int unsigned bit0;
  int unsigned bit1;
  int unsigned entries;

  u_mem.configure(2, 20, 10);
  host_init();
  m0 = 13;
  n0 = 2 * Cfg.lanes + 5;
  m1 = Cfg.m_max - 3;
  n1 = 2 * Cfg.lanes + 3;
  while ((m1 * n1) % Cfg.lanes == 0) n1++;
  check((m0 * n0) % Cfg.lanes != 0, "slot 0 dictionary fills its last row");
  load_random_dictionary(0, m0, n0);
  load_random_dictionary(1, m1, n1);
  for (int job = 0; job < 6; job++) submit_random_job(job % 2);
  run_batch();
  check_no_ecc_events("after jobs on packed dictionaries");

  // bank 0 always holds an entry in the last row
  extent0 = dict_extent(m0, n0);
  extent1 = dict_extent(m1, n1);
  double_addr = extent0 - 1;
  single_addr = Cfg.slot_words + extent1 - 1;
  bit0 = $urandom % 39;
  bit1 = (bit0 + 1 + $urandom % 38) % 39;
  clean = u_dut.u_dict_store.g_bank[0].u_ram.mem[single_addr];
  single = clean ^ (39'd1 << bit0);
  u_dut.u_dict_store.g_bank[0].u_ram.mem[single_addr] = single;
  u_dut.u_dict_store.g_bank[0].u_ram.mem[double_addr] ^= (39'd1 << bit0) | (39'd1 << bit1);

  // a few passes over both slots
  u_apb.write(RegScrubInterval, 1);
  wait_cycles(40 * (extent0 + extent1) + 2000);
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(200);

  u_apb.read_check(RegCntEccCorrected, 1, 32'hFFFF_FFFF, "CNT_ECC_CORRECTED after the scrub");
  u_apb.read(RegCntEccFatal, value);
  check(value >= 2, $sformatf("CNT_ECC_FATAL %0d after several scrub passes", value));
  check_eq(u_dut.u_dict_store.g_bank[0].u_ram.mem[single_addr], clean,
           "scrubbed word after the write-back");
  u_apb.read(RegErrlogStatus, value);
  entries = value[4:0];
  check(entries >= 2, $sformatf("%0d error log entries after several scrub passes", entries));
  for (int unsigned e = 0; e < entries; e++) begin
    u_apb.read_check(RegErrlogEntry0, {3'd0, 5'h0F, 7'd0, 1'b1, 8'd0, 8'h07}, 32'h1F01_FFFF,
                     "error log entry of a scrubber finding");
    u_apb.read_check(RegErrlogEntry1, slot_id[0], 32'hFFFF_FFFF, "scrubber finding dictionary ID");
    u_apb.read_check(RegErrlogEntry2, {16'(double_addr), 7'd0, 8'd0, 1'b0}, 32'hFFFF_01FF,
                     "scrubber finding slot, bank and address");
    u_apb.write(RegErrlogPop, 0);
  end
  u_apb.write(RegIrqStatus, IrqError);

  // slot 1 still serves, and a reload clears slot 0
  submit_random_job(1);
  run_batch();
  load_dictionary(0, m0, n0, slot_id[0], slot_words[0]);
  submit_random_job(0);
  run_batch();
  u_apb.read_check(RegCntEccCorrected, 1, 32'hFFFF_FFFF, "CNT_ECC_CORRECTED at the end");
  drain_check();
endtask
