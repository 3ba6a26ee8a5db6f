// SHAPES
function int unsigned min2(int unsigned a, int unsigned b);
  return a < b ? a : b;
endfunction

// Random dictionary shape with M below, equal to or above LANES and N often not a
// multiple of LANES. Sizes are capped by +MAX_ENTRIES to bound the run time.
function void random_shape(output int unsigned m, output int unsigned n);
  int unsigned lanes;
  int unsigned n_limit;
  int unsigned max_entries;
  lanes = Cfg.lanes;
  if (!$value$plusargs("MAX_ENTRIES=%d", max_entries)) max_entries = 24_576;
  case ($urandom % 3)
    0: m = rand_range(1, min2(lanes - 1, Cfg.m_max));
    1: m = min2(lanes, Cfg.m_max);
    default: m = lanes < Cfg.m_max ? rand_range(lanes + 1, Cfg.m_max) : Cfg.m_max;
  endcase
  n_limit = min2(Cfg.n_max, SlotEntries / m);
  n_limit = min2(n_limit, max_entries / m > 0 ? max_entries / m : 1);
  case ($urandom % 3)
    0: n = rand_range(1, min2(lanes, n_limit));
    1: n = n_limit >= lanes ? lanes * rand_range(1, n_limit / lanes) : n_limit;
    default: n = rand_range(1, n_limit);
  endcase
endfunction

task random_tune(int unsigned m);
  logic [31:0] pivot;
  logic [31:0] stall;
  case ($urandom % 4)
    0: pivot = 32'h3980_0000;
    1: pivot = 32'h3A80_0000;
    2: pivot = m <= 16 ? 32'h3F00_0000 : 32'h3C00_0000;
    default: pivot = 32'h3E80_0000;
  endcase
  case ($urandom % 4)
    0, 1: stall = 32'h0;
    2: stall = 32'h3C23_D70A;  // 0.01
    default: stall = 32'h3DCC_CCCD;  // 0.1
  endcase
  set_tune(pivot, rand_range(0, 4), stall);
endtask

// SMOKE
task test_smoke();
  logic [31:0] pilots[];
  logic [31:0] irq_status;
  longint unsigned start;
  u_mem.configure(2, 8, 0);
  host_init();
  load_random_dictionary(0, 64, 256);
  make_pilots(0, 4, 0.5, 0.0, pilots);
  submit_job(0, min2(8, Cfg.k_max), 32'h0, pilots);
  doorbell();

  start = cycle;
  while (!irq && cycle - start < 2_000_000) wait_cycles(1);
  check(irq, "irq_o never rose for the completion");
  u_apb.read(RegIrqStatus, irq_status);
  check(irq_status[0], "IRQ_STATUS.COMPLETION not set with irq_o high");
  $display("smoke job took %0d cycles from the doorbell to the interrupt", cycle - start);

  collect_all();
  wait_cycles(4);
  check(!irq, "irq_o still high after IRQ_STATUS.COMPLETION was cleared");
  drain_check();
endtask

// RANDOM JOBS
task test_random();
  int unsigned rounds;
  int unsigned per_round;
  int unsigned m;
  int unsigned n;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
  if (!$value$plusargs("JOBS=%d", per_round)) per_round = 4;
  u_mem.configure(2, 24, 10);
  host_init();
  for (int unsigned round = 0; round < rounds; round++) begin
    int unsigned slot;
    slot = round % 2;
    random_shape(m, n);
    $display("round %0d: slot %0d M %0d N %0d", round, slot, m, n);
    load_random_dictionary(slot, m, n);
    if (round > 0) random_tune(m);
    for (int unsigned j = 0; j < per_round; j++) begin
      int unsigned job_slot;
      job_slot = slot_state[1-slot] == SlotValid && chance(30) ? 1 - slot : slot;
      submit_random_job(job_slot);
      if (chance(50)) doorbell();
    end
    doorbell();
    collect_all();
  end
  drain_check();
endtask

// BACK-TO-BACK JOBS
task test_back_to_back();
  int unsigned count;
  longint unsigned start;
  logic [31:0] pilots[];
  if (!$value$plusargs("JOBS=%d", count)) count = 16;
  u_mem.configure(20, 60, 10);
  host_init();
  load_random_dictionary(0, 64, 256);
  load_random_dictionary(1, min2(Cfg.lanes, Cfg.m_max), 200);

  // one doorbell for the whole batch
  for (int unsigned j = 0; j < count; j++) submit_random_job(j % 3 == 2 ? 1 : 0);
  start = cycle;
  doorbell();
  collect_all();
  $display("%0d jobs in one batch: %0d cycles from the doorbell to the last completion", count,
           last_completion_cycle - start);

  // a doorbell per job while the engine runs
  for (int unsigned j = 0; j < count; j++) begin
    submit_random_job(j % 2);
    doorbell();
    wait_cycles(rand_range(0, 200));
  end
  collect_all();
  drain_check();
endtask

// RING WRAP
task test_ring_wrap();
  int unsigned total;
  int unsigned window;
  logic [31:0] pilots[];
  if (!$value$plusargs("JOBS=%d", total)) total = 600;
  window = 24;
  u_mem.configure(2, 10, 10);
  host_init();
  load_random_dictionary(0, 8, 16);
  load_random_dictionary(1, 4, 40);
  while (submitted < total) begin
    int unsigned batch;
    batch = rand_range(1, window - (submitted - completed));
    if (batch > total - submitted) batch = total - submitted;
    for (int unsigned j = 0; j < batch; j++) begin
      if (chance(25)) begin
        logic [8:0][31:0] desc;
        make_pilots(0, 1, 0.5, 0.0, pilots);
        desc = make_desc($urandom, 8, 16, 0, 0, slot_id[0], pilot_buffer(sq_tail),
                         result_buffer(sq_tail), 32'h0);
        submit_desc(desc, pilots);
      end else begin
        make_pilots(j % 2, 2, 0.5, 0.01, pilots);
        submit_job(j % 2, rand_range(1, 3), 32'h0, pilots);
      end
    end
    doorbell();
    collect_until(rand_range(0, window / 2));
  end
  collect_all();
  check(submitted > 2 * RingEntries - 1 || total <= 2 * RingEntries,
        "ring wrap test did not go round the ring twice");
  drain_check();
endtask

// BACKPRESSURE
task test_backpressure();
  int unsigned count;
  if (!$value$plusargs("JOBS=%d", count)) count = 12;
  u_mem.configure(100, 300, 25);
  host_init();
  load_random_dictionary(0, min2(Cfg.lanes, Cfg.m_max) / 2 + 3, 300);
  for (int unsigned j = 0; j < count / 2; j++) submit_random_job(0);
  doorbell();

  // load the other slot while the jobs run
  load_random_dictionary(1, 40, 2 * Cfg.lanes + 5);
  for (int unsigned j = 0; j < count / 2; j++) submit_random_job(j % 2);
  doorbell();
  collect_all();
  drain_check();
endtask

// DESCRIPTOR CHECKS
task submit_case(logic [8:0][31:0] desc, int unsigned intended, string what);
  logic [31:0] pilots[];
  int unsigned m;
  m = desc[1][15:0];
  if (m > MaxM) m = MaxM;
  pilots = new[m];
  foreach (pilots[i]) pilots[i] = $urandom;
  submit_desc(desc, pilots);
  if (jobs[$].status != intended)
    fail($sformatf(
         "model check of case '%s' gives %s, the case was written for %s",
         what,
         status_name(
             jobs[$].status
         ),
         status_name(
             intended
         )
         ));
  else checks_passed++;
endtask

// Fresh pilot and result buffers for the next ring position.
function logic [8:0][31:0] fresh(logic [8:0][31:0] desc);
  longint unsigned pilot_addr;
  longint unsigned result_addr;
  pilot_addr = pilot_buffer(sq_tail);
  result_addr = result_buffer(sq_tail);
  desc[4] = pilot_addr[31:0];
  desc[5] = pilot_addr[63:32];
  desc[6] = result_addr[31:0];
  desc[7] = result_addr[63:32];
  return desc;
endfunction

task test_desc_checks();
  logic [8:0][31:0] base;
  logic [8:0][31:0] desc;
  int unsigned m0;
  int unsigned n0;
  logic [31:0] pilots[];
  m0 = 12;
  n0 = 40;
  u_mem.configure(2, 20, 10);
  host_init();
  load_random_dictionary(0, m0, n0);
  base = make_desc(32'h0, m0, n0, 3, 0, slot_id[0], pilot_buffer(0), result_buffer(0), 32'h0);

  // field limits
  desc = fresh(base);
  desc[1][15:0] = 0;
  submit_case(desc, StatusDescInvalid, "M = 0");
  desc = fresh(base);
  desc[1][15:0] = Cfg.m_max + 1;
  submit_case(desc, StatusDescInvalid, "M above M_MAX");
  desc = fresh(base);
  desc[1][31:16] = 0;
  submit_case(desc, StatusDescInvalid, "N = 0");
  desc = fresh(base);
  desc[1][31:16] = Cfg.n_max + 1;
  submit_case(desc, StatusDescInvalid, "N above N_MAX");
  if (Cfg.m_max * Cfg.n_max > SlotEntries) begin
    desc = fresh(base);
    desc[1] = {16'(SlotEntries / Cfg.m_max + 1), 16'(Cfg.m_max)};
    submit_case(desc, StatusDescInvalid, "M*N above 131,072");
  end
  desc = fresh(base);
  desc[2][7:0] = 0;
  submit_case(desc, StatusDescInvalid, "K = 0");
  desc = fresh(base);
  desc[1] = {16'(128), 16'(min2(Cfg.m_max, 128))};
  desc[2][7:0] = Cfg.k_max + 1;
  submit_case(desc, StatusDescInvalid, "K above K_MAX");
  desc = fresh(base);
  desc[1] = {16'(40), 16'(4)};
  desc[2][7:0] = 5;
  submit_case(desc, StatusDescInvalid, "K above M");
  desc = fresh(base);
  desc[1] = {16'(4), 16'(40)};
  desc[2][7:0] = 5;
  submit_case(desc, StatusDescInvalid, "K above N");
  desc = fresh(base);
  desc[2][9] = 1'b1;
  submit_case(desc, StatusDescInvalid, "reserved bit 9");
  desc = fresh(base);
  desc[2][31] = 1'b1;
  submit_case(desc, StatusDescInvalid, "reserved bit 31");

  // a good job between the failures
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);

  // addresses
  desc = fresh(base);
  desc[4] = desc[4] + 4;
  submit_case(desc, StatusDescInvalid, "pilot address +4");
  desc = fresh(base);
  desc[4] = desc[4] + 8;
  submit_case(desc, StatusDescInvalid, "pilot address +8");
  desc = fresh(base);
  desc[6] = desc[6] + 8;
  submit_case(desc, StatusDescInvalid, "result address +8");
  desc = fresh(base);
  desc[5] = 32'h0001_0000;
  submit_case(desc, StatusDescInvalid, "pilot address at 2^48");
  desc = fresh(base);
  desc[7] = 32'h8000_0000;
  submit_case(desc, StatusDescInvalid, "result address at 2^63");

  // thresholds
  desc = fresh(base);
  desc[8] = 32'h7FC0_0000;
  submit_case(desc, StatusDescInvalid, "threshold NaN");
  desc = fresh(base);
  desc[8] = 32'hFFC0_0001;
  submit_case(desc, StatusDescInvalid, "threshold negative NaN");
  desc = fresh(base);
  desc[8] = 32'h7F80_0000;
  submit_case(desc, StatusDescInvalid, "threshold +inf");
  desc = fresh(base);
  desc[8] = 32'hFF80_0000;
  submit_case(desc, StatusDescInvalid, "threshold -inf");
  desc = fresh(base);
  desc[8] = 32'hBF80_0000;
  submit_case(desc, StatusDescInvalid, "threshold -1");
  desc = fresh(base);
  desc[8] = 32'h8000_0001;
  submit_case(desc, StatusDescInvalid, "threshold negative subnormal");
  doorbell();
  collect_all();

  // slot contents
  desc = fresh(base);
  desc[2][8] = 1'b1;
  submit_case(desc, StatusDictNotReady, "slot 1 EMPTY");
  desc = fresh(base);
  desc[3] = ~desc[3];
  submit_case(desc, StatusDictMismatch, "dictionary ID");
  desc = fresh(base);
  desc[1][15:0] = m0 - 1;
  submit_case(desc, StatusDictMismatch, "M differs");
  desc = fresh(base);
  desc[1][31:16] = n0 + 1;
  submit_case(desc, StatusDictMismatch, "N differs");
  desc = fresh(base);
  desc[2][8] = 1'b1;
  desc[2][7:0] = 0;
  submit_case(desc, StatusDescInvalid, "K = 0 on an EMPTY slot");
  desc = fresh(base);
  desc[8] = 32'h0000_0001;
  submit_case(desc, StatusOk, "threshold positive subnormal");
  desc = fresh(base);
  desc[8] = 32'h8000_0000;
  submit_case(desc, StatusOk, "threshold -0");
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();

  // a FAILED slot
  begin
    logic [31:0] words[];
    make_dictionary(m0, n0, words);
    load_dictionary(1, m0, n0, 32'h5151_0001, words, 1'b1);
  end
  desc = fresh(base);
  desc[2][8] = 1'b1;
  desc[3] = 32'h5151_0001;
  submit_case(desc, StatusDictNotReady, "slot 1 FAILED");
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// REGISTERS
typedef struct {
  logic [31:0] addr;
  logic [31:0] value;
  string       name;
} reg_value_t;

task test_registers();
  reg_value_t resets[$];
  logic [31:0] value;
  logic [31:0] read_only[$];
  logic [31:0] unmapped[$];

  // reset values
  resets = '{
      '{RegId, IdValue, "ID"},
      '{RegBuildLanesK, {16'(Cfg.k_max), 16'(Cfg.lanes)}, "BUILD_LANES_K"},
      '{RegBuildMN, {16'(Cfg.n_max), 16'(Cfg.m_max)}, "BUILD_M_N"},
      '{RegCtrl, 0, "CTRL"},
      '{RegStatus, 0, "STATUS"},
      '{RegSqBaseLo, 0, "SQ_BASE_LO"},
      '{RegSqBaseHi, 0, "SQ_BASE_HI"},
      '{RegSqTail, 0, "SQ_TAIL"},
      '{RegSqHead, 0, "SQ_HEAD"},
      '{RegCqBaseLo, 0, "CQ_BASE_LO"},
      '{RegCqBaseHi, 0, "CQ_BASE_HI"},
      '{RegCqTail, 0, "CQ_TAIL"},
      '{RegCqHead, 0, "CQ_HEAD"},
      '{RegIrqStatus, 0, "IRQ_STATUS"},
      '{RegIrqEnable, 0, "IRQ_ENABLE"},
      '{RegWatchdogLimit, 32'h000F_4240, "WATCHDOG_LIMIT"},
      '{RegAbort, 0, "ABORT"},
      '{RegPivotThreshold, 32'h3A80_0000, "PIVOT_THRESHOLD"},
      '{RegRejectLimit, 4, "REJECT_LIMIT"},
      '{RegStallRatio, 0, "STALL_RATIO"},
      '{RegCqSequence, 1, "CQ_SEQUENCE"},
      '{RegLoadSrcLo, 0, "LOAD_SRC_LO"},
      '{RegLoadSrcHi, 0, "LOAD_SRC_HI"},
      '{RegLoadShape, 0, "LOAD_SHAPE"},
      '{RegLoadDictId, 0, "LOAD_DICT_ID"},
      '{RegLoadCrc, 0, "LOAD_CRC"},
      '{RegLoadCtrl, 0, "LOAD_CTRL"},
      '{RegLoadStatus, 0, "LOAD_STATUS"},
      '{RegSlot0State, 0, "SLOT0_STATE"},
      '{RegSlot0Shape, 0, "SLOT0_SHAPE"},
      '{RegSlot0DictId, 0, "SLOT0_DICT_ID"},
      '{RegSlot1State, 0, "SLOT1_STATE"},
      '{RegSlot1Shape, 0, "SLOT1_SHAPE"},
      '{RegSlot1DictId, 0, "SLOT1_DICT_ID"},
      '{RegErrlogStatus, 0, "ERRLOG_STATUS"},
      '{RegErrlogEntry0, 0, "ERRLOG_ENTRY0"},
      '{RegErrlogEntry1, 0, "ERRLOG_ENTRY1"},
      '{RegErrlogEntry2, 0, "ERRLOG_ENTRY2"},
      '{RegErrlogPop, 0, "ERRLOG_POP"},
      '{RegCntJobs, 0, "CNT_JOBS"},
      '{RegCntJobErrors, 0, "CNT_JOB_ERRORS"},
      '{RegCntEccCorrected, 0, "CNT_ECC_CORRECTED"},
      '{RegCntEccFatal, 0, "CNT_ECC_FATAL"},
      '{RegCntAxiErrors, 0, "CNT_AXI_ERRORS"},
      '{RegCntWatchdog, 0, "CNT_WATCHDOG"},
      '{RegCntAborts, 0, "CNT_ABORTS"},
      '{RegCntAbortsIgnored, 0, "CNT_ABORTS_IGNORED"},
      '{RegCntPivotRejects, 0, "CNT_PIVOT_REJECTS"},
      '{RegCntLoadFails, 0, "CNT_LOAD_FAILS"},
      '{RegCntCompletionErr, 0, "CNT_COMPLETION_ERR"},
      '{RegScrubInterval, 0, "SCRUB_INTERVAL"}
  };
  foreach (resets[i])
    u_apb.read_check(resets[i].addr, resets[i].value, 32'hFFFF_FFFF, {resets[i].name, " reset value"
                     });

  // unmapped offsets, read and write
  unmapped = '{
      32'h014,
      32'h018,
      32'h01C,
      32'h07C,
      32'h08C,
      32'h09C,
      32'h0B4,
      32'h0BC,
      32'h0EC,
      32'h0FC,
      32'h104,
      32'h200,
      32'hFFC
  };
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], value, 1'b1);
    u_apb.write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end

  // read-only registers refuse writes and keep their value
  read_only = '{
      RegId,
      RegBuildLanesK,
      RegBuildMN,
      RegStatus,
      RegSqHead,
      RegCqTail,
      RegCqSequence,
      RegLoadStatus,
      RegSlot0State,
      RegSlot0Shape,
      RegSlot0DictId,
      RegSlot1State,
      RegSlot1Shape,
      RegSlot1DictId,
      RegErrlogStatus,
      RegErrlogEntry0,
      RegErrlogEntry1,
      RegErrlogEntry2,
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
  foreach (read_only[i]) u_apb.write(read_only[i], 32'h0000_0001, 1'b1);
  foreach (resets[i])
    u_apb.read_check(resets[i].addr, resets[i].value, 32'hFFFF_FFFF, {
                     resets[i].name, " after refused writes"});

  // read-write registers
  rw_case(RegSqBaseLo, 32'h1234_5640, "SQ_BASE_LO");
  rw_case(RegSqBaseHi, 32'h0000_ABCD, "SQ_BASE_HI");
  rw_case(RegCqBaseLo, 32'h7654_3210, "CQ_BASE_LO");
  rw_case(RegCqBaseHi, 32'h0000_0123, "CQ_BASE_HI");
  rw_case(RegIrqEnable, 32'h0000_0005, "IRQ_ENABLE");
  rw_case(RegWatchdogLimit, 32'h0001_2345, "WATCHDOG_LIMIT");
  rw_case(RegWatchdogLimit, 32'h0000_0000, "WATCHDOG_LIMIT");
  rw_case(RegRejectLimit, 32'h0000_00C3, "REJECT_LIMIT");
  rw_case(RegLoadSrcLo, 32'h0000_1230, "LOAD_SRC_LO");
  rw_case(RegLoadSrcHi, 32'h0000_00FE, "LOAD_SRC_HI");
  rw_case(RegLoadShape, 32'h0200_0040, "LOAD_SHAPE");
  rw_case(RegLoadDictId, 32'hCAFE_F00D, "LOAD_DICT_ID");
  rw_case(RegLoadCrc, 32'h1357_9BDF, "LOAD_CRC");
  rw_case(RegScrubInterval, 32'h0000_1000, "SCRUB_INTERVAL");
  rw_case(RegScrubInterval, 32'h0000_0000, "SCRUB_INTERVAL");
  rw_case(RegSqTail, 32'h0000_0100, "SQ_TAIL 256 ahead");
  rw_case(RegSqTail, 32'h0000_0000, "SQ_TAIL");
  rw_case(RegCqHead, 32'h0000_0000, "CQ_HEAD");

  // partial strobes
  refused(RegWatchdogLimit, 32'h1111_1111, 4'b0111, "WATCHDOG_LIMIT strobe 0111");
  refused(RegScrubInterval, 32'h1111_1111, 4'b1000, "SCRUB_INTERVAL strobe 1000");
  refused(RegLoadCrc, 32'h2222_2222, 4'b0000, "LOAD_CRC strobe 0000");
  refused(RegCtrl, 32'h0000_0001, 4'b0001, "CTRL strobe 0001");

  // illegal values
  refused(RegSqBaseLo, 32'h1000_0020, 4'hF, "SQ_BASE_LO not 64-byte aligned");
  refused(RegCqBaseLo, 32'h1000_0008, 4'hF, "CQ_BASE_LO not 16-byte aligned");
  refused(RegLoadSrcLo, 32'h1000_0004, 4'hF, "LOAD_SRC_LO not 16-byte aligned");
  refused(RegSqTail, 32'h0000_0101, 4'hF, "SQ_TAIL 257 ahead");
  refused(RegSqTail, 32'h0000_01FF, 4'hF, "SQ_TAIL 511 ahead");
  refused(RegCqHead, 32'h0000_0001, 4'hF, "CQ_HEAD ahead of CQ_TAIL");
  refused(RegPivotThreshold, 32'h0000_0000, 4'hF, "PIVOT_THRESHOLD zero");
  refused(RegPivotThreshold, 32'h0040_0000, 4'hF, "PIVOT_THRESHOLD subnormal");
  refused(RegPivotThreshold, 32'h7F80_0000, 4'hF, "PIVOT_THRESHOLD infinite");
  refused(RegPivotThreshold, 32'h7FC0_0000, 4'hF, "PIVOT_THRESHOLD NaN");
  refused(RegPivotThreshold, 32'hBF80_0000, 4'hF, "PIVOT_THRESHOLD negative");
  refused(RegPivotThreshold, 32'h8000_0000, 4'hF, "PIVOT_THRESHOLD -0");
  rw_case(RegPivotThreshold, 32'h0080_0000, "PIVOT_THRESHOLD smallest normal");
  rw_case(RegPivotThreshold, 32'h7F7F_FFFF, "PIVOT_THRESHOLD largest normal");
  rw_case(RegPivotThreshold, 32'h3A80_0000, "PIVOT_THRESHOLD");
  refused(RegStallRatio, 32'h3F80_0001, 4'hF, "STALL_RATIO above 1");
  refused(RegStallRatio, 32'hBF80_0000, 4'hF, "STALL_RATIO -1");
  refused(RegStallRatio, 32'h7FC0_0000, 4'hF, "STALL_RATIO NaN");
  refused(RegStallRatio, 32'h7F80_0000, 4'hF, "STALL_RATIO infinite");
  rw_case(RegStallRatio, 32'h3F80_0000, "STALL_RATIO 1");
  rw_case(RegStallRatio, 32'h3DCC_CCCD, "STALL_RATIO 0.1");
  rw_case(RegStallRatio, 32'h0000_0000, "STALL_RATIO 0");
  refused(RegLoadCtrl, LoadCtrlStart | LoadCtrlAbort, 4'hF, "LOAD_CTRL START with ABORT");
  u_apb.read_check(RegLoadStatus, 0, 32'hFFFF_FFFF, "LOAD_STATUS after a refused start");

  // ring bases are locked while the engine is enabled
  u_apb.write(RegSqBaseLo, SqBase[31:0]);
  u_apb.write(RegCqBaseLo, CqBase[31:0]);
  u_apb.write(RegSqBaseHi, 0);
  u_apb.write(RegCqBaseHi, 0);
  u_apb.write(RegCtrl, 1);
  u_apb.read_check(RegCtrl, 1, 32'h1, "CTRL.ENABLE");
  refused(RegSqBaseLo, 32'h0000_4000, 4'hF, "SQ_BASE_LO while enabled");
  refused(RegSqBaseHi, 32'h0000_0001, 4'hF, "SQ_BASE_HI while enabled");
  refused(RegCqBaseLo, 32'h0000_4000, 4'hF, "CQ_BASE_LO while enabled");
  refused(RegCqBaseHi, 32'h0000_0001, 4'hF, "CQ_BASE_HI while enabled");
  u_apb.write(RegCtrl, 0);
  u_apb.read_check(RegCtrl, 0, 32'h1, "CTRL.ENABLE cleared");

  // write-only registers read as zero
  u_apb.write(RegAbort, 32'h0000_0005);
  u_apb.read_check(RegAbort, 0, 32'hFFFF_FFFF, "ABORT reads zero");
  wait_cycles(10);
  u_apb.read_check(RegCntAbortsIgnored, 1, 32'hFFFF_FFFF, "abort naming no live job");
  u_apb.read_check(RegCntAborts, 0, 32'hFFFF_FFFF, "abort naming no live job");
  u_apb.write(RegErrlogPop, 32'h0);
  u_apb.read_check(RegErrlogPop, 0, 32'hFFFF_FFFF, "ERRLOG_POP reads zero");
  u_apb.read_check(RegErrlogStatus, 0, 32'hFFFF_FFFF, "ERRLOG_STATUS after a pop of an empty log");

  // W1C and the interrupt level
  begin
    logic [31:0] words[];
    u_apb.write(RegIrqEnable, 0);
    host_init(1'b0);
    u_apb.write(RegIrqEnable, 0);
    words = new[1];
    words[0] = 32'h0000_7FFF;
    load_dictionary(0, 1, 1, 32'h0000_0011, words);

    // load_dictionary cleared LOAD_DONE; make it rise once more with a second load
    u_apb.write(RegLoadSrcLo, DictBase[31:0]);
    u_apb.write(RegLoadSrcHi, 0);
    u_apb.write(RegLoadShape, 32'h0001_0001);
    u_apb.write(RegLoadCrc, omp_model_dict_crc(0));
    u_mem.write32(DictBase, words[0]);
    u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
    wait_load(value);
    check_eq(value, LoadOk | (1 << 8), "LOAD_STATUS of a 1 x 1 load into slot 1");
    u_apb.read_check(RegIrqStatus, IrqLoadDone, 32'h7, "LOAD_DONE set");
    wait_cycles(2);
    check(!irq, "irq_o high with IRQ_ENABLE zero");
    u_apb.write(RegIrqEnable, IrqLoadDone);
    wait_cycles(2);
    check(irq, "irq_o low with LOAD_DONE set and enabled");
    u_apb.write(RegIrqStatus, 32'h0);
    u_apb.read_check(RegIrqStatus, IrqLoadDone, 32'h7, "W1C of zero");
    u_apb.write(RegIrqStatus, IrqCompletion | IrqError);
    u_apb.read_check(RegIrqStatus, IrqLoadDone, 32'h7, "W1C of other bits");
    u_apb.write(RegIrqStatus, IrqLoadDone);
    u_apb.read_check(RegIrqStatus, 0, 32'h7, "W1C of LOAD_DONE");
    wait_cycles(2);
    check(!irq, "irq_o high after IRQ_STATUS was cleared");
  end

  // a second START while a load runs
  begin
    logic [31:0] words[];
    int unsigned m;
    int unsigned n;
    m = min2(Cfg.m_max, 64);
    n = 512;
    make_dictionary(m, n, words);
    u_mem.configure(100, 300, 25);
    foreach (words[i]) u_mem.write32(DictBase + longint'(i) * 4, words[i]);
    omp_model_dict_shape(0, m, n);
    foreach (words[i]) omp_model_dict_word(0, i, words[i]);
    u_apb.write(RegLoadSrcLo, DictBase[31:0]);
    u_apb.write(RegLoadShape, {16'(n), 16'(m)});
    u_apb.write(RegLoadDictId, 32'h0000_0022);
    u_apb.write(RegLoadCrc, omp_model_dict_crc(0));
    u_apb.write(RegLoadCtrl, LoadCtrlStart);
    u_apb.read_check(RegLoadStatus, LoadBusy, 32'hF, "LOAD_STATUS while loading");
    u_apb.read_check(RegStatus, 32'h2, 32'h2, "STATUS.LOAD_BUSY while loading");
    u_apb.read_check(RegSlot0State, SlotLoading, 32'h3, "SLOT0_STATE while loading");
    refused(RegLoadCtrl, LoadCtrlStart | (1 << 8), 4'hF, "LOAD_CTRL START while a load runs");
    wait_load(value);
    check_eq(value, LoadOk, "LOAD_STATUS after the long load");
    u_apb.read_check(RegSlot1State, SlotValid, 32'h3, "SLOT1_STATE kept during the slot 0 load");
  end
endtask

task rw_case(logic [31:0] addr, logic [31:0] value, string name);
  u_apb.write(addr, value);
  u_apb.read_check(addr, value, 32'hFFFF_FFFF, {name, " read back"});
endtask

task refused(logic [31:0] addr, logic [31:0] value, logic [3:0] strb, string name);
  logic [31:0] previous;
  u_apb.read(addr, previous);
  u_apb.write(addr, value, 1'b1, strb);
  u_apb.read_check(addr, previous, 32'hFFFF_FFFF, {name, " must leave the register unchanged"});
endtask

// LOAD CRC
task test_load_crc();
  logic [31:0] words[];
  logic [31:0] pilots[];
  logic [31:0] value;
  int unsigned m;
  int unsigned n;
  u_mem.configure(4, 40, 10);
  host_init();

  // model CRC against the testbench's own
  m = min2(Cfg.m_max, 256);
  n = SlotEntries / m;
  if (n > Cfg.n_max) n = Cfg.n_max;
  make_dictionary(m, n, words);
  omp_model_dict_shape(0, m, n);
  foreach (words[i]) omp_model_dict_word(0, i, words[i]);
  check_eq(omp_model_dict_crc(0), crc_of_words(words), $sformatf(
           "model CRC of a %0d x %0d dictionary against the bitwise CRC-32", m, n));
  load_dictionary(0, m, n, 32'hD1C7_0000, words);

  // corrupted CRC leaves slot 1 FAILED and slot 0 live
  make_dictionary(20, 30, words);
  load_dictionary(1, 20, 30, 32'hBAD0_0001, words, 1'b1);
  check_slot_registers(0);
  u_apb.read_check(RegCntLoadFails, 1, 32'hFFFF_FFFF, "CNT_LOAD_FAILS after a CRC error");
  u_apb.read(RegErrlogStatus, value);
  check(value[4:0] >= 1, "error log empty after a failed load");
  u_apb.read_check(RegErrlogEntry0, 32'h1_0000, 32'h1_0000, "error log source of a failed load");
  u_apb.read_check(RegErrlogEntry1, 32'hBAD0_0001, 32'hFFFF_FFFF, "error log dictionary ID");
  u_apb.write(RegErrlogPop, 0);

  make_pilots(0, 3, 0.5, 0.0, pilots);
  submit_job(0, min2(6, Cfg.k_max), 32'h0, pilots);
  pilots = new[20];
  foreach (pilots[i]) pilots[i] = $urandom;
  begin
    logic [8:0][31:0] desc;
    desc = make_desc($urandom, 20, 30, 2, 1, 32'hBAD0_0001, pilot_buffer(sq_tail),
                     result_buffer(sq_tail), 32'h0);
    submit_desc(desc, pilots);
  end
  doorbell();
  collect_all();

  // reload slot 1 correctly
  load_dictionary(1, 20, 30, 32'h600D_0001, words);
  make_pilots(1, 2, 0.5, 0.0, pilots);
  submit_job(1, 2, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// RESET IN MID-TRAFFIC
task test_reset();
  logic [31:0] value;
  logic [31:0] words[];
  int unsigned m;
  u_mem.configure(20, 80, 20);
  m = min2(Cfg.m_max, 48);
  for (int round = 0; round < 3; round++) begin
    host_init();
    load_random_dictionary(0, m, 3 * Cfg.lanes / 2);
    for (int j = 0; j < 6; j++) submit_random_job(0);
    doorbell();
    if (round == 1) collect_until(4);

    // reset at a random point, also during a load in the last round
    if (round == 2) begin
      make_dictionary(m, 100, words);
      foreach (words[i]) u_mem.write32(DictBase + longint'(i) * 4, words[i]);
      u_apb.write(RegLoadSrcLo, DictBase[31:0]);
      u_apb.write(RegLoadSrcHi, 0);
      u_apb.write(RegLoadShape, {16'(100), 16'(m)});
      u_apb.write(RegLoadCrc, 32'h0);
      u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
    end
    wait_cycles(rand_range(10, 3000));
    $display("reset in round %0d at cycle %0d with %0d jobs outstanding", round, cycle,
             submitted - completed);
    reset_with_access(rand_range(1, 6), RegId, IdValue, "ID in the first cycle after reset");
    u_apb.read_check(RegSqHead, 0, 32'hFFFF_FFFF, "SQ_HEAD after reset");
    u_apb.read_check(RegCqTail, 0, 32'hFFFF_FFFF, "CQ_TAIL after reset");
    u_apb.read_check(RegCqSequence, 1, 32'hFFFF_FFFF, "CQ_SEQUENCE after reset");
    u_apb.read_check(RegCtrl, 0, 32'hFFFF_FFFF, "CTRL after reset");
    u_apb.read_check(RegStatus, 0, 32'hFFFF_FFFF, "STATUS after reset");
    u_apb.read_check(RegIrqStatus, 0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
    u_apb.read_check(RegLoadStatus, 0, 32'hFFFF_FFFF, "LOAD_STATUS after reset");
    u_apb.read_check(RegSlot0State, SlotEmpty, 32'hFFFF_FFFF, "SLOT0_STATE after reset");
    u_apb.read_check(RegSlot1State, SlotEmpty, 32'hFFFF_FFFF, "SLOT1_STATE after reset");
    u_apb.read_check(RegCntJobs, 0, 32'hFFFF_FFFF, "CNT_JOBS after reset");
    u_apb.read_check(RegErrlogStatus, 0, 32'hFFFF_FFFF, "ERRLOG_STATUS after reset");
    completions_ok = 0;
    completions_error = 0;

    // the engine works again from a clean ring
    host_init();
    load_random_dictionary(0, m, Cfg.lanes + 7);
    for (int j = 0; j < 3; j++) submit_random_job(0);
    doorbell();
    collect_all();
    drain_check();
    reset_dut(3);
  end
endtask

// AXI ERRORS
// The model checks the descriptor; the expected status of a failed transfer is set here.
task submit_with_error(int unsigned slot, int unsigned kind);
  logic [31:0] pilots[];
  longint unsigned entry;
  make_pilots(slot, 2, 0.5, 0.0, pilots);
  entry = SqBase + longint'(sq_tail % RingEntries) * DescBytes;
  submit_job(slot, 2, 32'h0, pilots);
  case (kind)
    0: begin
      u_mem.add_error_range(entry, entry + DescBytes - 1, RespDecerr, 1'b1, 1'b0);
      jobs[$].status = StatusDescReadErr;
    end
    1: begin
      u_mem.add_error_range(jobs[$].pilot_addr, jobs[$].pilot_addr + 4 * jobs[$].m - 1, RespSlverr,
                            1'b1, 1'b0);
      jobs[$].status = StatusPilotReadErr;
    end
    default: begin
      u_mem.add_error_range(jobs[$].result_addr, jobs[$].result_addr + 15, RespSlverr, 1'b0, 1'b1);
      jobs[$].status = StatusResultWriteErr;
    end
  endcase
  jobs[$].status_only = 1'b1;
endtask

task test_axi_errors();
  logic [31:0] value;
  int unsigned errors;
  u_mem.configure(10, 60, 10);
  host_init();
  load_random_dictionary(0, 32, 2 * Cfg.lanes + 3);
  errors = 0;
  for (int round = 0; round < 2; round++) begin
    for (int unsigned kind = 0; kind < 3; kind++) begin
      submit_random_job(0);
      submit_with_error(0, kind);
      errors++;
    end
    submit_random_job(0);
    doorbell();
    collect_all();
    u_mem.clear_error_ranges();
  end
  u_apb.read(RegCntAxiErrors, value);
  check(value >= errors, $sformatf("CNT_AXI_ERRORS %0d after %0d failed transfers", value, errors));
  drain_check();
endtask

// CYCLE TARGET
task test_cycle_target();
  int unsigned count;
  int unsigned m;
  int unsigned k;
  longint unsigned start;
  longint unsigned per_job;
  logic [31:0] pilots[];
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
  start = cycle;
  doorbell();
  collect_all();
  per_job = (last_completion_cycle - start) / count;
  $display("cycle target: %0d jobs at M %0d N 512 K %0d, %0d cycles per job (target 12500)", count,
           m, k, per_job);
  if (BUILD == BuildDefault)
    check(per_job <= 12_500, $sformatf("%0d cycles per job against the 12,500-cycle target", per_job
          ));
  drain_check();
endtask
