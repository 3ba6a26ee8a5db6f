// HOST RULE CODES
localparam logic [31:0] RuleLoadOk = 32'h2;
localparam logic [31:0] RuleLoadCrcError = 32'h3;
localparam logic [31:0] RuleLoadAborted = 32'h5;
localparam logic [31:0] RuleLoadBadShape = 32'h6;
localparam int unsigned RuleSourceLoadShape = 'h0E;
localparam int unsigned RuleSourceScrubber = 'h0F;
localparam logic [31:0] RuleBadShape = {16'd16, 16'd0};  // N 16 and M 0
localparam int unsigned RuleLogDepth = 16;

// CYCLE WATCH
// Sampled at the falling edge, so every value is the one held through that cycle.
bit rule_watch_on = 1'b0;
bit rule_irq_at[longint unsigned];
longint unsigned rule_write_at[int unsigned];  // access phase of the last write, by offset

task rule_watch_start();
  rule_irq_at.delete();
  rule_write_at.delete();
  if (rule_watch_on) return;
  rule_watch_on = 1'b1;
  fork
    forever begin
      @(negedge clk);
      rule_irq_at[cycle] = irq;
      if (apb_req.psel && apb_req.penable && apb_req.pwrite)
        rule_write_at[int'(apb_req.paddr[11:0])] = cycle;
    end
  join_none
endtask

// Writes with the setup phase in cycle `setup` and returns the access cycle.
task rule_write_in(longint unsigned setup, logic [31:0] addr, logic [31:0] data, string what,
                   output longint unsigned access);
  check(cycle <= setup, $sformatf(
        "%s: cycle %0d already past the setup cycle %0d", what, cycle, setup));
  while (cycle < setup) wait_edge();
  u_apb.write(addr, data);
  access = rule_write_at[int'(addr[11:0])];
  check_eq(access, setup + 1, {what, ": access phase of the placed write"});
endtask

// A write placed at the next edge, returning its access cycle.
task rule_write_now(logic [31:0] addr, logic [31:0] data, string what,
                    output longint unsigned access);
  wait_edge();
  rule_write_in(cycle + 1, addr, data, what, access);
endtask

function logic rule_irq(longint unsigned at);
  if (!rule_irq_at.exists(at)) return 1'bx;
  return rule_irq_at[at];
endfunction

// irq_o must read `first` in the cycle after `access` and `second` in the one after that.
task rule_irq_step(longint unsigned access, bit first, bit second, string what);
  while (cycle < access + 4) wait_edge();
  check(rule_irq(access + 1) === first, $sformatf(
        "%s: irq_o in the cycle the write takes effect, expected %0b, seen %b",
        what,
        first,
        rule_irq(
            access + 1
        )
        ));
  check(rule_irq(access + 2) === second, $sformatf(
        "%s: irq_o one cycle later, expected %0b, seen %b", what, second, rule_irq(access + 2)));
endtask

// ERROR LOG HELPERS
function logic [31:0] rule_shape_word0();
  return {3'd0, 5'(RuleSourceLoadShape), 7'd0, 1'b1, 8'd0, 8'(RuleLoadBadShape)};
endfunction

task rule_refuse(logic [31:0] dict_id, int unsigned slot, bit set_id = 1'b1);
  if (set_id) u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (slot << 8));
endtask

task rule_log_head(logic [31:0] dict_id, int unsigned slot, string what);
  u_apb.read_check(RegErrlogEntry0, rule_shape_word0(), 32'hFFFF_FFFF, {what, ": ENTRY0"});
  u_apb.read_check(RegErrlogEntry1, dict_id, 32'hFFFF_FFFF, {what, ": ENTRY1"});
  u_apb.read_check(RegErrlogEntry2, slot, 32'hFFFF_FFFF, {what, ": ENTRY2"});
endtask

task rule_log_status(int unsigned held, int unsigned lost, string what);
  u_apb.read_check(RegErrlogStatus, {16'(lost), 11'd0, 5'(held)}, 32'hFFFF_001F, {
                   what, ": ERRLOG_STATUS"});
endtask

// REGISTER DECODE
// Offsets repeat every 4 KiB, unaligned and unmapped offsets get PSLVERR at every alias,
// bits outside the fields read as zero, and every write with PSTRB other than 1111 is
// refused, write-only and W1C registers included.
task test_reg_decode();
  logic [31:0] value;
  logic [31:0] aliases[$];
  int unsigned fails;

  u_apb.write(RegIrqEnable, 0);

  // build registers against the table of builds
  u_apb.read_check(RegBuildLanesK, rule_build_word(1'b0), 32'hFFFF_FFFF, "BUILD_LANES_K");
  u_apb.read_check(RegBuildMN, rule_build_word(1'b1), 32'hFFFF_FFFF, "BUILD_M_N");

  // aliases of the map
  aliases = '{32'h0000_1000, 32'h0001_0000, 32'h8000_0000, 32'hFFFF_F000, 32'h1234_5000};
  foreach (aliases[i])
    u_apb.read_check(aliases[i] | RegId, IdValue, 32'hFFFF_FFFF, $sformatf(
                     "ID at 0x%08h", aliases[i] | RegId));
  u_apb.write(32'h0003_5000 | RegIrqEnable, 32'h5);
  u_apb.read_check(RegIrqEnable, 32'h5, 32'hFFFF_FFFF, "IRQ_ENABLE written at an alias");
  u_apb.read_check(32'hABCD_E000 | RegIrqEnable, 32'h5, 32'hFFFF_FFFF,
                   "IRQ_ENABLE read at an alias");
  u_apb.write(RegIrqEnable, 0);
  u_apb.read(32'h0000_1014, value, 1'b1);
  u_apb.write(32'h0000_2014, 32'h1, 1'b1);
  u_apb.write(32'hFFFF_F000 | RegStatus, 32'h1, 1'b1);
  u_apb.write(32'h0000_1000 | RegCntJobs, 32'h1, 1'b1);
  u_apb.read_check(RegCntJobs, 0, 32'hFFFF_FFFF, "CNT_JOBS after a write at an alias");

  // unaligned offsets
  for (int unsigned offset = 1; offset < 4; offset++) begin
    u_apb.read(RegId + offset, value, 1'b1);
    u_apb.read(RegIrqEnable + offset, value, 1'b1);
    u_apb.write(RegIrqEnable + offset, 32'h7, 1'b1);
    u_apb.write(RegScrubInterval + offset, 32'h10, 1'b1);
    u_apb.write(RegCtrl + offset, 32'h1, 1'b1);
  end
  u_apb.read_check(RegIrqEnable, 0, 32'hFFFF_FFFF, "IRQ_ENABLE after unaligned writes");
  u_apb.read_check(RegScrubInterval, 0, 32'hFFFF_FFFF, "SCRUB_INTERVAL after unaligned writes");
  u_apb.read_check(RegCtrl, 0, 32'hFFFF_FFFF, "CTRL after unaligned writes");

  // bits outside the fields
  u_apb.write(RegCtrl, 32'hFFFF_FFFE);
  u_apb.read_check(RegCtrl, 0, 32'hFFFF_FFFF, "CTRL written with every bit but ENABLE");
  u_apb.read_check(RegStatus, 0, 32'hFFFF_FFFF, "STATUS with the engine off");
  rw_masked(RegIrqEnable, 32'hFFFF_FFFF, 32'h7, "IRQ_ENABLE");
  rw_masked(RegSqBaseHi, 32'hFFFF_FFFF, 32'hFFFF, "SQ_BASE_HI");
  rw_masked(RegCqBaseHi, 32'hFFFF_FFFF, 32'hFFFF, "CQ_BASE_HI");
  rw_masked(RegLoadSrcHi, 32'hFFFF_FFFF, 32'hFFFF, "LOAD_SRC_HI");
  rw_masked(RegSqBaseLo, 32'hFFFF_FFC0, 32'hFFFF_FFFF, "SQ_BASE_LO");
  rw_masked(RegCqBaseLo, 32'hFFFF_FFF0, 32'hFFFF_FFFF, "CQ_BASE_LO");
  rw_masked(RegLoadSrcLo, 32'hFFFF_FFF0, 32'hFFFF_FFFF, "LOAD_SRC_LO");
  rw_masked(RegRejectLimit, 32'hFFFF_FF07, 32'hFF, "REJECT_LIMIT");
  rw_masked(RegWatchdogLimit, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "WATCHDOG_LIMIT");
  rw_masked(RegScrubInterval, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "SCRUB_INTERVAL");
  rw_masked(RegLoadShape, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "LOAD_SHAPE");
  rw_masked(RegLoadDictId, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "LOAD_DICT_ID");
  rw_masked(RegLoadCrc, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "LOAD_CRC");
  rw_masked(RegSqTail, 32'hFFFF_FE05, 32'h5, "SQ_TAIL with bits above the pointer");
  rw_masked(RegSqTail, 32'hFFFF_FE00, 32'h0, "SQ_TAIL back to the head");
  rw_masked(RegCqHead, 32'hFFFF_FE00, 32'h0, "CQ_HEAD with bits above the pointer");
  u_apb.write(RegScrubInterval, 0);
  u_apb.write(RegWatchdogLimit, 32'h000F_4240);
  u_apb.write(RegRejectLimit, 4);
  u_apb.write(RegIrqEnable, 0);

  // binary32 limits
  rw_masked(RegPivotThreshold, 32'h0080_0001, 32'hFFFF_FFFF, "PIVOT_THRESHOLD");
  refused(RegPivotThreshold, 32'h8080_0000, 4'hF, "PIVOT_THRESHOLD smallest negative normal");
  refused(RegPivotThreshold, 32'hFF7F_FFFF, 4'hF, "PIVOT_THRESHOLD largest negative normal");
  refused(RegPivotThreshold, 32'h7F80_0001, 4'hF, "PIVOT_THRESHOLD signalling NaN");
  refused(RegPivotThreshold, 32'hFF80_0000, 4'hF, "PIVOT_THRESHOLD minus infinity");
  refused(RegPivotThreshold, 32'h007F_FFFF, 4'hF, "PIVOT_THRESHOLD largest subnormal");
  rw_masked(RegPivotThreshold, 32'h3A80_0000, 32'hFFFF_FFFF, "PIVOT_THRESHOLD");
  rw_masked(RegStallRatio, 32'h8000_0000, 32'hFFFF_FFFF, "STALL_RATIO -0");
  rw_masked(RegStallRatio, 32'h0000_0001, 32'hFFFF_FFFF, "STALL_RATIO smallest subnormal");
  rw_masked(RegStallRatio, 32'h007F_FFFF, 32'hFFFF_FFFF, "STALL_RATIO largest subnormal");
  rw_masked(RegStallRatio, 32'h3F7F_FFFF, 32'hFFFF_FFFF, "STALL_RATIO just below 1");
  refused(RegStallRatio, 32'h8000_0001, 4'hF, "STALL_RATIO negative subnormal");
  refused(RegStallRatio, 32'h8080_0000, 4'hF, "STALL_RATIO negative normal");
  refused(RegStallRatio, 32'hFF80_0000, 4'hF, "STALL_RATIO minus infinity");
  refused(RegStallRatio, 32'hFFC0_0000, 4'hF, "STALL_RATIO negative NaN");
  refused(RegStallRatio, 32'h7F80_0001, 4'hF, "STALL_RATIO signalling NaN");
  refused(RegStallRatio, 32'h4000_0000, 4'hF, "STALL_RATIO 2");
  rw_masked(RegStallRatio, 32'h0, 32'hFFFF_FFFF, "STALL_RATIO");

  // strobes on write-only and W1C registers
  fails = 0;
  u_apb.write(RegLoadShape, RuleBadShape);
  rule_refuse(32'h7E60_0001, 1);
  fails++;
  wait_cycles(20);
  u_apb.read_check(RegLoadStatus, RuleLoadBadShape | (1 << 8), 32'h10F, "LOAD_STATUS, refusal");
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7, "IRQ_STATUS after a refusal");
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError, 1'b1, 4'b0001);
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7,
                   "IRQ_STATUS after a W1C with PSTRB 0001");
  u_apb.write(RegIrqStatus, 32'hFFFF_FFF8);
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'hFFFF_FFFF,
                   "IRQ_STATUS after a W1C of the bits outside the fields");
  rule_log_status(1, 0, "one refusal");
  u_apb.write(RegErrlogPop, 0, 1'b1, 4'b0000);
  u_apb.write(RegErrlogPop, 0, 1'b1, 4'b1110);
  rule_log_status(1, 0, "pops with PSTRB other than 1111");
  rule_log_head(32'h7E60_0001, 1, "refusal after the refused pops");
  u_apb.write(RegAbort, 32'h5, 1'b1, 4'b0001);
  u_apb.write(RegAbort, 32'hFFFF_FF07);
  wait_cycles(10);
  u_apb.read_check(RegCntAbortsIgnored, 1, 32'hFFFF_FFFF, "CNT_ABORTS_IGNORED, one ABORT refused");
  u_apb.read_check(RegCntAborts, 0, 32'hFFFF_FFFF, "CNT_ABORTS with no job");

  // LOAD_CTRL writes that start nothing
  u_apb.write(RegLoadShape, {16'd32, 16'd8});
  u_apb.write(RegLoadCtrl, LoadCtrlStart, 1'b1, 4'b0001);
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8), 1'b1, 4'b0011);
  u_apb.read_check(RegStatus, 0, 32'h2, "STATUS.LOAD_BUSY after STARTs with partial strobes");
  u_apb.write(RegLoadCtrl, 32'h0);
  u_apb.write(RegLoadCtrl, 32'hFFFF_FEFC);
  u_apb.write(RegLoadCtrl, LoadCtrlAbort);
  u_apb.write(RegLoadCtrl, 32'h0);
  wait_cycles(20);
  u_apb.read_check(RegLoadStatus, RuleLoadBadShape | (1 << 8), 32'hFFFF_FFFF,
                   "LOAD_STATUS after LOAD_CTRL writes without START");
  u_apb.read_check(RegStatus, 0, 32'h2, "STATUS.LOAD_BUSY after LOAD_CTRL writes without START");
  u_apb.read_check(RegSlot0State, 0, 32'hFFFF_FFFF,
                   "SLOT0_STATE after LOAD_CTRL writes without START");
  u_apb.read_check(RegSlot1State, 0, 32'hFFFF_FFFF,
                   "SLOT1_STATE after LOAD_CTRL writes without START");
  u_apb.write(RegLoadShape, RuleBadShape);
  rule_refuse(32'h7E60_0002, 0);
  fails++;
  wait_cycles(20);
  u_apb.write(RegLoadCtrl, 1 << 8);
  u_apb.write(RegLoadCtrl, LoadCtrlAbort | (1 << 8));
  wait_cycles(20);
  u_apb.read_check(RegLoadStatus, RuleLoadBadShape, 32'hFFFF_FFFF,
                   "LOAD_STATUS after writes naming slot 1 without START");
  u_apb.read_check(RegCntLoadFails, fails, 32'hFFFF_FFFF, "CNT_LOAD_FAILS");
  rule_log_status(2, 0, "two refusals");
  u_apb.write(RegErrlogPop, 32'hFFFF_FFFF);
  rule_log_head(32'h7E60_0002, 0, "second refusal");
  u_apb.write(RegErrlogPop, 0);
  rule_log_status(0, 0, "both refusals popped");
  u_apb.read_check(RegErrlogEntry0, 0, 32'hFFFF_FFFF, "ENTRY0 of the empty log");
  u_apb.read_check(RegErrlogEntry1, 0, 32'hFFFF_FFFF, "ENTRY1 of the empty log");
  u_apb.read_check(RegErrlogEntry2, 0, 32'hFFFF_FFFF, "ENTRY2 of the empty log");
  u_apb.read_check(RegLoadCtrl, 0, 32'hFFFF_FFFF, "LOAD_CTRL reads zero");
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'hFFFF_FFFF, "IRQ_STATUS at the end");
  u_apb.write(RegIrqStatus, 32'hFFFF_FFFF);
  u_apb.read_check(RegIrqStatus, 0, 32'hFFFF_FFFF, "IRQ_STATUS after a W1C of every bit");

  // the block still loads and runs a job
  u_mem.configure(4, 20, 10);
  host_init();
  load_random_dictionary(0, 12, Cfg.lanes + 5);
  submit_random_job(0);
  doorbell();
  collect_all();
  drain_check();
endtask

function logic [31:0] rule_build_word(bit m_n);
  int unsigned lanes;
  int unsigned k_max;
  int unsigned m_max;
  lanes = 128;
  k_max = 32;
  m_max = 256;
  case (BUILD)
    1: lanes = 32;
    2: lanes = 64;
    3: k_max = 8;
    4: k_max = 64;
    5: m_max = 64;
    default: ;
  endcase
  return m_n ? {16'd1024, 16'(m_max)} : {16'(k_max), 16'(lanes)};
endfunction

task rw_masked(logic [31:0] addr, logic [31:0] value, logic [31:0] kept, string name);
  u_apb.write(addr, value);
  u_apb.read_check(addr, value & kept, 32'hFFFF_FFFF, {name, " read back"});
endtask

// RING POINTER RULES PAST THE FIRST LAP
// Jobs with K = 0 fail their check at once, so 300 of them move both rings past 256 and
// the legal windows of SQ_TAIL and CQ_HEAD wrap through zero.
task rule_refused_jobs(int unsigned count);
  for (int unsigned i = 0; i < count; i++) submit_refused_job(0);
  doorbell();
  collect_all();
endtask

task test_reg_pointers();
  logic [31:0] pilots[];
  u_mem.configure(2, 10, 0);
  host_init();
  load_random_dictionary(0, 8, Cfg.lanes);
  rule_refused_jobs(200);
  rule_refused_jobs(100);
  u_apb.read_check(RegSqHead, 300, 32'hFFFF_FFFF, "SQ_HEAD after 300 jobs");
  u_apb.read_check(RegCqTail, 300, 32'hFFFF_FFFF, "CQ_TAIL after 300 jobs");
  u_apb.read_check(RegCqHead, 300, 32'hFFFF_FFFF, "CQ_HEAD after 300 jobs");
  u_apb.write(RegCtrl, 0);

  // SQ_TAIL window is 300 to 44, through zero
  rw_masked(RegSqTail, 44, 32'h1FF, "SQ_TAIL 256 ahead across the wrap");
  refused(RegSqTail, 45, 4'hF, "SQ_TAIL 257 ahead across the wrap");
  refused(RegSqTail, 299, 4'hF, "SQ_TAIL one behind the head");
  refused(RegSqTail, 100, 4'hF, "SQ_TAIL 312 ahead");
  rw_masked(RegSqTail, 32'hFFFF_FE00 | 511, 32'h1FF, "SQ_TAIL 211 ahead with upper bits");
  rw_masked(RegSqTail, 300, 32'h1FF, "SQ_TAIL back at the head");

  // CQ_HEAD may trail CQ_TAIL by up to 256
  refused(RegCqHead, 301, 4'hF, "CQ_HEAD one ahead of CQ_TAIL");
  refused(RegCqHead, 43, 4'hF, "CQ_HEAD 257 behind CQ_TAIL");
  rw_masked(RegCqHead, 32'h0000_FE00 | 44, 32'h1FF, "CQ_HEAD 256 behind CQ_TAIL");

  // with every completion place reserved nothing is consumed
  u_apb.write(RegCtrl, 1);
  submit_refused_job(0);
  doorbell();
  wait_cycles(3000);
  u_apb.read_check(RegSqHead, 300, 32'h1FF, "SQ_HEAD while CQ_HEAD trails by 256");
  u_apb.read_check(RegStatus, 0, 32'h1, "STATUS.BUSY while nothing can be consumed");
  u_apb.write(RegCqHead, 45);
  wait_register(RegSqHead, 301, 32'h1FF, "consumed once one completion place is free");
  u_apb.write(RegCqHead, 300);
  collect_all();

  // a last job on the array
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 2, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// ERROR LOG FULL
// BAD_SHAPE refusals are dictionary faults that need no bus traffic, so they fill the log
// at the host's pace. The log keeps the oldest 16 and counts the rest as lost.
task test_errlog_full();
  logic [31:0] kept[$];
  logic [31:0] value;
  int unsigned total;
  int unsigned lost;
  int unsigned held;
  logic [31:0] id;

  u_mem.configure(4, 20, 0);
  host_init(1'b0);
  u_apb.write(RegLoadShape, RuleBadShape);
  total = 0;

  // fill past the depth, one refusal at a time
  for (int unsigned i = 0; i < 20; i++) begin
    rule_refuse(32'h1000 + i, i % 2);
    if (i < RuleLogDepth) kept.push_back(32'h1000 + i);
    total++;
    wait_cycles(16);
  end
  rule_log_status(16, 4, "20 refusals");
  u_apb.read_check(RegCntLoadFails, total, 32'hFFFF_FFFF, "CNT_LOAD_FAILS after 20 refusals");
  u_apb.read_check(RegLoadStatus, RuleLoadBadShape | (1 << 8), 32'hFFFF_FFFF, "LOAD_STATUS");
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7, "IRQ_STATUS after 20 refusals");
  rule_log_head(32'h1000, 0, "oldest of 20 refusals");

  // a lost entry still raises ERROR
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
  rule_refuse(32'h2000, 1);
  total++;
  wait_cycles(20);
  rule_log_status(16, 5, "refusal into a full log");
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7, "IRQ_STATUS after a lost entry");
  check(irq, "irq_o low after a lost entry with ERROR enabled");

  // a pop makes room for exactly one
  u_apb.write(RegErrlogPop, 0);
  void'(kept.pop_front());
  rule_log_status(15, 5, "one pop");
  rule_log_head(32'h1001, 1, "oldest after one pop");
  rule_refuse(32'h2001, 0);
  kept.push_back(32'h2001);
  rule_refuse(32'h2002, 1);
  total += 2;
  wait_cycles(20);
  rule_log_status(16, 6, "two refusals after one pop");

  // pops close behind a refusal into a full log: the entry is kept or lost, never both
  lost = 6;
  for (int unsigned gap = 0; gap < 4; gap++) begin
    id = 32'h3000 + gap;
    u_apb.write(RegLoadDictId, id);
    u_apb.set_gaps(gap, gap);
    u_apb.write(RegLoadCtrl, LoadCtrlStart);
    u_apb.write(RegErrlogPop, 0);
    u_apb.set_gaps(0, 3);
    total++;
    void'(kept.pop_front());
    wait_cycles(20);
    u_apb.read(RegErrlogStatus, value);
    held = value[4:0];
    check(held == 16 && value[31:16] == lost || held == 15 && value[31:16] == lost + 1, $sformatf(
          "pop %0d idle cycles behind a refusal into a full log: ERRLOG_STATUS 0x%08h, %0d lost before",
          gap,
          value,
          lost
          ));
    if (held == 16) kept.push_back(id);
    else begin
      lost++;
      u_apb.write(RegLoadDictId, id + 32'h100);
      u_apb.write(RegLoadCtrl, LoadCtrlStart);
      total++;
      kept.push_back(id + 32'h100);
      wait_cycles(20);
    end
    $display("pop %0d idle cycles behind a refusal: entry %s", gap, held == 16 ? "kept" : "lost");
  end

  // every held entry in order, then an empty log
  u_apb.read(RegErrlogStatus, value);
  check_eq(value[4:0], kept.size(), "entries held before the final pops");
  foreach (kept[i]) begin
    u_apb.read_check(RegErrlogEntry0, rule_shape_word0(), 32'hFFFF_FFFF, $sformatf(
                     "held entry %0d: ENTRY0", i));
    u_apb.read_check(RegErrlogEntry1, kept[i], 32'hFFFF_FFFF, $sformatf("held entry %0d: ENTRY1", i
                     ));
    u_apb.write(RegErrlogPop, 0);
  end
  rule_log_status(0, lost, "every entry popped");
  u_apb.write(RegErrlogPop, 0);
  rule_log_status(0, lost, "a pop of the empty log");
  u_apb.read_check(RegErrlogEntry0, 0, 32'hFFFF_FFFF, "ENTRY0 of the empty log");
  u_apb.read_check(RegCntLoadFails, total, 32'hFFFF_FFFF, "CNT_LOAD_FAILS at the end");
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
endtask

// LOST COUNT SATURATION
// The lost count is 16 bits wide and stops at 0xFFFF, while CNT_LOAD_FAILS keeps counting.
task test_errlog_lost_saturation();
  int unsigned total;
  int unsigned target;
  host_init(1'b0);
  u_apb.set_gaps(0, 0);
  u_apb.write(RegLoadShape, RuleBadShape);
  for (int unsigned i = 0; i < RuleLogDepth; i++) rule_refuse(32'h4000 + i, i % 2);
  u_apb.write(RegLoadDictId, 32'h4FFF);
  total  = RuleLogDepth;
  target = RuleLogDepth + 32'hFFFF - 2;
  while (total < target) begin
    rule_refuse(0, 1, 1'b0);
    total++;
  end
  wait_cycles(20);
  rule_log_status(16, 32'hFFFD, "two below the top of the lost count");
  for (int unsigned i = 0; i < 6; i++) begin
    rule_refuse(0, 0, 1'b0);
    total++;
    wait_cycles(8);
    rule_log_status(16, i < 2 ? 32'hFFFE + i : 32'hFFFF, $sformatf(
                    "%0d refusals into a full log", total - RuleLogDepth));
  end
  u_apb.read_check(RegCntLoadFails, total, 32'hFFFF_FFFF,
                   "CNT_LOAD_FAILS past the lost count's top");
  rule_log_head(32'h4000, 0, "oldest entry after the saturation");

  // a pop still makes room
  u_apb.write(RegErrlogPop, 0);
  u_apb.write(RegLoadDictId, 32'h5000);
  rule_refuse(0, 1, 1'b0);
  total++;
  wait_cycles(20);
  rule_log_status(16, 32'hFFFF, "refusal after a pop");
  for (int unsigned i = 1; i < RuleLogDepth; i++) begin
    rule_log_head(32'h4000 + i, i % 2, $sformatf("entry %0d after the saturation", i));
    u_apb.write(RegErrlogPop, 0);
  end
  rule_log_head(32'h5000, 1, "entry after the pop");
  u_apb.write(RegErrlogPop, 0);
  rule_log_status(0, 32'hFFFF, "every entry popped");
  u_apb.read_check(RegCntLoadFails, total, 32'hFFFF_FFFF, "CNT_LOAD_FAILS at the end");

  // only reset clears it
  reset_dut(4);
  wait_cycles(4);
  rule_log_status(0, 0, "after reset");
  u_apb.read_check(RegCntLoadFails, 0, 32'hFFFF_FFFF, "CNT_LOAD_FAILS after reset");
  u_apb.set_gaps(0, 3);
endtask

// INTERRUPT LEVEL TIMING
// irq_o follows IRQ_STATUS and IRQ_ENABLE one cycle after the register change, which a
// write makes in the cycle after its access phase.
task test_irq_timing();
  longint unsigned access;
  u_apb.set_gaps(0, 0);
  rule_watch_start();
  host_init(1'b0);
  u_apb.write(RegIrqEnable, 0);
  u_apb.write(RegLoadShape, RuleBadShape);

  // a status bit that is not enabled
  rule_write_now(RegLoadCtrl, LoadCtrlStart, "refusal with nothing enabled", access);
  rule_irq_step(access, 1'b0, 1'b0, "refusal with nothing enabled");
  wait_cycles(20);
  u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7, "IRQ_STATUS after the refusal");
  rule_write_now(RegIrqEnable, IrqCompletion, "COMPLETION enabled", access);
  rule_irq_step(access, 1'b0, 1'b0, "COMPLETION enabled, LOAD_DONE and ERROR set");

  // enable and disable
  rule_write_now(RegIrqEnable, IrqLoadDone, "LOAD_DONE enabled", access);
  rule_irq_step(access, 1'b0, 1'b1, "LOAD_DONE enabled while set");
  rule_write_now(RegIrqEnable, IrqLoadDone | IrqError, "ERROR enabled too", access);
  rule_irq_step(access, 1'b1, 1'b1, "ERROR enabled too");
  rule_write_now(RegIrqEnable, IrqCompletion, "only COMPLETION enabled", access);
  rule_irq_step(access, 1'b1, 1'b0, "LOAD_DONE and ERROR disabled");

  // clear one of two enabled bits, then the other
  rule_write_now(RegIrqEnable, IrqLoadDone | IrqError, "both enabled again", access);
  rule_irq_step(access, 1'b0, 1'b1, "both enabled again");
  rule_write_now(RegIrqStatus, IrqError, "ERROR cleared", access);
  rule_irq_step(access, 1'b1, 1'b1, "ERROR cleared, LOAD_DONE left");
  rule_write_now(RegIrqStatus, IrqLoadDone, "LOAD_DONE cleared", access);
  rule_irq_step(access, 1'b1, 1'b0, "last enabled bit cleared");

  // hardware set by a refusal, which is complete in the cycle after the START write
  rule_write_now(RegLoadCtrl, LoadCtrlStart | (1 << 8), "refusal with LOAD_DONE enabled", access);
  rule_irq_step(access, 1'b0, 1'b1, "refusal with LOAD_DONE enabled");
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
  wait_cycles(4);
  check(!irq, "irq_o high after every bit was cleared");
  u_apb.set_gaps(0, 3);
endtask

// LOADS WITH A KNOWN END CYCLE
// A small load from a fixed source with a fixed memory latency ends the same number of
// cycles after its START every time. irq_o, with only LOAD_DONE enabled, shows that
// cycle, so a later load can have a write placed at any offset from its end.
typedef enum int {
  RuleActNone,
  RuleActW1c,
  RuleActAbort,
  RuleActRefusal,
  RuleActReadStatus,
  RuleActReadLoadStatus
} rule_action_e;

int unsigned rule_load_delay = 0;
bit rule_action_slverr;
logic [31:0] rule_action_rdata;

task rule_prepare_fixed(int unsigned slot, logic [31:0] dict_id, bit corrupt_crc,
                        ref logic [31:0] words[]);
  longint unsigned src;
  logic [31:0] crc;
  src = DictBase + 64'h0080_0000;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  omp_model_dict_shape(slot, 8, Cfg.lanes);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  crc = omp_model_dict_crc(slot);
  if (corrupt_crc) crc = ~crc;
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {16'(Cfg.lanes), 16'd8});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, crc);
  load_slot  = slot;
  load_m     = 8;
  load_n     = Cfg.lanes;
  load_id    = dict_id;
  load_words = words;
endtask

// Runs one load with `action` placed so its access phase is `offset` cycles from the
// measured end, and returns the end seen on irq_o (0 when irq_o never rose).
task rule_timed_load(int unsigned slot, logic [31:0] dict_id, bit corrupt_crc, rule_action_e action,
                     int signed offset, logic [31:0] refusal_id, ref logic [31:0] words[],
                     output longint unsigned set_cycle, output longint unsigned start_access);
  longint unsigned access;
  longint signed setup;
  logic [31:0] rdata;
  logic slverr;
  bit timed_out;
  string what;

  rule_prepare_fixed(slot, dict_id, corrupt_crc, words);
  wait_cycles(20);
  rule_write_now(RegLoadCtrl, LoadCtrlStart | (slot << 8), "timed START", start_access);
  load_running = 1'b1;
  slot_state[slot] = SlotLoading;
  if (action == RuleActRefusal) begin
    u_apb.write(RegLoadDictId, refusal_id);
    u_apb.write(RegLoadShape, RuleBadShape);
  end

  setup = longint'(start_access) + longint'(rule_load_delay) + longint'(offset) - 1;
  what  = $sformatf("%s with its access %0d cycles from the load end", action.name(), offset);
  case (action)
    RuleActW1c: rule_write_in(setup, RegIrqStatus, IrqLoadDone, what, access);
    RuleActAbort:
    rule_write_in(setup, RegLoadCtrl, LoadCtrlAbort | ((1 - slot) << 8), what, access);
    RuleActRefusal: begin
      // PSLVERR or not depends on the side of the end it lands, so it is judged by the caller
      check(cycle < setup, {what, ": already past the setup cycle"});
      while (cycle < setup) wait_edge();
      u_apb.transfer(RegLoadCtrl, 1'b1, LoadCtrlStart, 4'hF, rdata, slverr, timed_out);
      check(!timed_out, {what, ": PREADY never rose"});
      check_eq(rule_write_at[int'(RegLoadCtrl)], setup + 1, {what, ": access phase"});
      rule_action_slverr = slverr;
    end
    RuleActReadStatus, RuleActReadLoadStatus: begin
      // a read returns the register as it stood in its setup cycle, the end plus the offset
      setup = setup + 1;
      while (cycle < setup) wait_edge();
      u_apb.read(action == RuleActReadStatus ? RegStatus : RegLoadStatus, rule_action_rdata);
    end
    default: ;
  endcase

  while (load_running) begin
    wait_cycles(PollInterval);
    poll_load();
    if (cycle - start_access > 200_000) begin
      fail("timed load never ended");
      load_running = 1'b0;
    end
  end
  while (cycle < load_end_cycle + 4) wait_edge();
  set_cycle = 0;
  for (longint unsigned c = start_access + 1; c + 1 < cycle; c++)
    if (rule_irq(c) === 1'b1) begin
      set_cycle = c - 1;
      break;
    end
endtask

// Three loads set the delay. The first may start from another slot state, so the last
// two must agree.
task rule_measure(int unsigned slot, bit corrupt_crc, ref logic [31:0] words[]);
  longint unsigned set_cycle;
  longint unsigned start_access;
  int unsigned delays[3];
  logic [31:0] status;
  rule_load_delay = 0;
  for (int round = 0; round < 3; round++) begin
    rule_timed_load(slot, 32'h6100_0000 + round, corrupt_crc, RuleActNone, 0, 0, words, set_cycle,
                    start_access);
    finish_load(corrupt_crc ? RuleLoadCrcError : RuleLoadOk);
    check(set_cycle != 0, "irq_o never rose at the end of the load");
    delays[round] = int'(set_cycle - start_access);
    $display("%s load %0d into slot %0d: START access in cycle %0d, LOAD_DONE set in cycle %0d",
             corrupt_crc ? "failing" : "good", round, slot, start_access, set_cycle);
  end
  if (corrupt_crc) begin
    read_log();
    for (int round = 0; round < 3; round++)
    expect_log(1'b1, 'h0B, RuleLoadCrcError, 0, 32'h6100_0000 + round, slot, "measured load");
    expect_log_empty("measured loads");
    u_apb.write(RegIrqStatus, IrqError);
  end
  check(delays[1] == delays[2], $sformatf(
        "load time not repeatable, %0d and %0d cycles from the START to LOAD_DONE",
        delays[1],
        delays[2]
        ));
  rule_load_delay = delays[2];
endtask

task rule_host_slot(int unsigned slot, omp_slot_state_e state);
  slot_state[slot] = state;
  if (state == SlotValid) begin
    slot_m[slot] = load_m;
    slot_n[slot] = load_n;
    slot_id[slot] = load_id;
    slot_words[slot] = load_words;
  end
endtask

// W1C AGAINST A HARDWARE SET IN ONE CYCLE
// A W1C of LOAD_DONE takes effect one cycle before, in and one cycle after the cycle the
// load end sets it. Only the last clears it.
task test_irq_w1c_race();
  logic [31:0] words[];
  longint unsigned set_cycle;
  longint unsigned start_access;
  logic [31:0] pilots[];

  u_mem.configure(30, 30, 0);
  u_apb.set_gaps(0, 0);
  rule_watch_start();
  host_init(1'b0);
  u_apb.write(RegIrqEnable, IrqLoadDone);
  make_dictionary(8, Cfg.lanes, words);
  rule_measure(0, 1'b0, words);

  for (int effect = -1; effect <= 1; effect++) begin
    rule_timed_load(0, 32'h6200_0000, 1'b0, RuleActW1c, effect - 1, 0, words, set_cycle,
                    start_access);
    u_apb.read_check(RegLoadStatus, RuleLoadOk, 32'hFFFF_FFFF, $sformatf(
                     "LOAD_STATUS, W1C taking effect %0d cycles from the set", effect));
    u_apb.read_check(RegIrqStatus, effect <= 0 ? IrqLoadDone : 32'h0, 32'h7, $sformatf(
                     "LOAD_DONE after a W1C taking effect %0d cycles from the set", effect));
    if (effect <= 0)
      check(rule_irq(start_access + rule_load_delay + 1) === 1'b1, $sformatf(
            "irq_o in the cycle after the set, W1C taking effect %0d cycles from it", effect));
    u_apb.write(RegIrqStatus, IrqLoadDone);
    rule_host_slot(0, SlotValid);
  end

  // the slot serves a job
  u_apb.set_gaps(0, 3);
  u_apb.write(RegCtrl, 1);
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// LOAD END AGAINST ABORT AND A REFUSED START
// An ABORT that meets the end of the load has no effect, and one before it ends the load
// ABORTED. A BAD_SHAPE START right after the end of a failing load is a refusal of its own:
// both end in the log in order, both count, and LOAD_STATUS shows the later one.
task test_load_end_races();
  logic [31:0] words[];
  longint unsigned set_cycle;
  longint unsigned start_access;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] pilots[];
  logic [31:0] refusal_id;
  int unsigned fails;
  int first_ok;
  int first_accepted;
  int end_offset;

  u_mem.configure(30, 30, 0);
  u_apb.set_gaps(0, 0);
  rule_watch_start();
  host_init(1'b0);
  u_apb.write(RegIrqEnable, IrqLoadDone);
  make_dictionary(8, Cfg.lanes, words);

  // STATUS.LOAD_BUSY and LOAD_STATUS in the cycles around the end. The load ends in the
  // first cycle whose LOAD_STATUS is no longer BUSY, `end_offset` cycles from the set.
  rule_measure(0, 1'b0, words);
  end_offset = 99;
  for (int offset = -3; offset <= 1; offset++) begin
    rule_timed_load(0, 32'h6300_0000, 1'b0, RuleActReadStatus, offset, 0, words, set_cycle,
                    start_access);
    value = rule_action_rdata;
    rule_timed_load(0, 32'h6300_0000, 1'b0, RuleActReadLoadStatus, offset, 0, words, set_cycle,
                    start_access);
    $display("%0d cycles from the LOAD_DONE set: STATUS 0x%08h, LOAD_STATUS 0x%08h", offset, value,
             rule_action_rdata);
    if (rule_action_rdata != LoadBusy && end_offset == 99) end_offset = offset;
    check_eq(value[1], rule_action_rdata[3:0] == LoadBusy, $sformatf(
             "STATUS.LOAD_BUSY against LOAD_STATUS %0d cycles from the LOAD_DONE set", offset));
    if (offset == -3)
      check_eq(rule_action_rdata, LoadBusy, "LOAD_STATUS three cycles before LOAD_DONE");
    if (offset >= 0) check_eq(rule_action_rdata, RuleLoadOk, "LOAD_STATUS once LOAD_DONE is set");
    u_apb.write(RegIrqStatus, IrqLoadDone);
    rule_host_slot(0, SlotValid);
  end
  $display("the load ends %0d cycles from the LOAD_DONE set", end_offset);

  // ABORT, naming the other slot, from four cycles before the LOAD_DONE set to one after. It
  // takes effect in the cycle after its access, so an access two or more cycles before the
  // end aborts the load and later ones meet the end or follow it.
  fails = 0;
  first_ok = 99;
  for (int offset = -4; offset <= 1; offset++) begin
    logic [31:0] dict_id;
    string what;
    dict_id = 32'h6300_0000 + 32'(offset + 8);
    what = $sformatf(
        "ABORT with its access %0d cycles from the LOAD_DONE set, %0d from the end",
        offset,
        offset - end_offset
    );
    rule_timed_load(0, dict_id, 1'b0, RuleActAbort, offset, 0, words, set_cycle, start_access);
    u_apb.read(RegLoadStatus, status);
    $display("%s: LOAD_STATUS 0x%03h", what, status);
    check(status == RuleLoadAborted || status == RuleLoadOk, $sformatf(
          "%s: LOAD_STATUS 0x%08h", what, status));
    if (offset <= end_offset - 2) check_eq(status, RuleLoadAborted, {what, ": LOAD_STATUS"});
    else check_eq(status, RuleLoadOk, {what, ": LOAD_STATUS"});
    if (status == RuleLoadOk && first_ok == 99) first_ok = offset;
    if (status == RuleLoadAborted)
      check(first_ok == 99, {what, ": ABORTED after a later ABORT already met the end"});
    u_apb.read_check(RegIrqStatus, status == RuleLoadAborted ? IrqLoadDone | IrqError : IrqLoadDone,
                     32'h7, {what, ": IRQ_STATUS"});
    u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
    read_log();
    if (status == RuleLoadAborted) begin
      fails++;
      rule_host_slot(0, SlotEmpty);
      slot_regs_expect(0, SlotEmpty, 8, Cfg.lanes, dict_id, what);
      expect_log(1'b1, 'h0D, RuleLoadAborted, 0, dict_id, 0, what);
    end else begin
      rule_host_slot(0, SlotValid);
      slot_regs_expect(0, SlotValid, 8, Cfg.lanes, dict_id, what);
    end
    expect_log_empty(what);
    u_apb.read_check(RegCntLoadFails, fails, 32'hFFFF_FFFF, {what, ": CNT_LOAD_FAILS"});
    u_apb.read_check(RegStatus, 0, 32'h2, {what, ": STATUS.LOAD_BUSY"});
  end
  $display("ABORT: first access offset from the LOAD_DONE set that met or followed the end: %0d",
           first_ok);

  // BAD_SHAPE START naming slot 0 around the end of a failing load into slot 1
  rule_measure(1, 1'b1, words);
  fails += 3;
  first_accepted = 99;
  for (int offset = -3; offset <= 2; offset++) begin
    logic [31:0] dict_id;
    string what;
    dict_id = 32'h6400_0000 + 32'(offset + 8);
    refusal_id = 32'h6500_0000 + 32'(offset + 8);
    what = $sformatf("START with a bad shape %0d cycles from the LOAD_DONE set of a failing load",
                     offset);
    rule_timed_load(1, dict_id, 1'b1, RuleActRefusal, offset, refusal_id, words, set_cycle,
                    start_access);
    wait_cycles(20);
    $display("%s: PSLVERR %0b", what, rule_action_slverr);
    if (offset <= -2) check(rule_action_slverr, {what, ": accepted while the load ran"});
    if (offset >= 2) check(!rule_action_slverr, {what, ": refused after the load ended"});
    if (!rule_action_slverr && first_accepted == 99) first_accepted = offset;
    if (rule_action_slverr)
      check(first_accepted == 99, {what, ": PSLVERR after an earlier START was accepted"});
    read_log();
    check(log_entries.size() != 0 && log_entries[0].word0[28:24] == 'h0B, {
          what, ": the load's entry comes first"});
    expect_log(1'b1, 'h0B, RuleLoadCrcError, 0, dict_id, 1, {what, ": load entry"});
    fails++;
    if (rule_action_slverr) begin
      u_apb.read_check(RegLoadStatus, RuleLoadCrcError | (1 << 8), 32'hFFFF_FFFF, {
                       what, ": LOAD_STATUS"});
    end else begin
      fails++;
      u_apb.read_check(RegLoadStatus, RuleLoadBadShape, 32'hFFFF_FFFF, {what, ": LOAD_STATUS"});
      expect_log(1'b1, RuleSourceLoadShape, RuleLoadBadShape, 0, refusal_id, 0, {
                 what, ": refusal entry"});
    end
    expect_log_empty(what);
    rule_host_slot(1, SlotFailed);
    slot_regs_expect(1, SlotFailed, 8, Cfg.lanes, dict_id, what);
    slot_regs_expect(0, slot_state[0], slot_m[0], slot_n[0], slot_id[0], what);
    u_apb.read_check(RegCntLoadFails, fails, 32'hFFFF_FFFF, {what, ": CNT_LOAD_FAILS"});
    u_apb.read_check(RegIrqStatus, IrqLoadDone | IrqError, 32'h7, {what, ": IRQ_STATUS"});
    u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
  end
  $display("refusal: first access offset accepted: %0d", first_accepted);

  // slot 0 serves a job
  u_apb.set_gaps(0, 3);
  u_apb.write(RegCtrl, 1);
  if (slot_state[0] != SlotValid) begin
    rule_prepare_fixed(0, 32'h6600_0000, 1'b0, words);
    trigger_load();
    finish_load(RuleLoadOk);
  end
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// LOAD REGISTERS ARE COPIED AT START
// Writes to the LOAD registers during a load change neither it nor the slot registers, and
// an ABORT ends the running load whichever slot its SLOT bit names.
task test_load_shadow();
  logic [31:0] words_a[];
  logic [31:0] words_b[];
  logic [31:0] words_c[];
  logic [31:0] crc_b;
  longint unsigned src_b;
  logic [31:0] pilots[];
  int unsigned m;
  int unsigned n;

  u_mem.configure(10, 40, 10);
  host_init();
  m = 16;
  n = 2 * Cfg.lanes;

  // load A into slot 0, held at its first read while the registers change
  make_dictionary(m, n, words_a);
  prepare_load(0, m, n, 32'hA000_000A, words_a);
  u_mem.add_delay_range(load_src, load_src + 15, 2000, 1'b1, 1'b0);
  trigger_load();

  // image B for slot 1 goes into the registers behind A
  make_dictionary(m + 4, n - 3, words_b);
  src_b = DictBase + 64'h00F0_0000 + 64'h0FD0;  // crosses a 4 KiB page
  foreach (words_b[i]) u_mem.write32(src_b + longint'(i) * 4, words_b[i]);
  crc_b = crc_of_words(words_b);
  wait_cycles(50);
  u_apb.write(RegLoadSrcLo, src_b[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src_b[47:32]});
  u_apb.write(RegLoadShape, {16'(n - 3), 16'(m + 4)});
  u_apb.write(RegLoadDictId, 32'hB000_000B);
  u_apb.write(RegLoadCrc, crc_b);
  u_apb.read_check(RegSlot0Shape, {16'(n), 16'(m)}, 32'hFFFF_FFFF, "SLOT0_SHAPE during load A");
  u_apb.read_check(RegSlot0DictId, 32'hA000_000A, 32'hFFFF_FFFF, "SLOT0_DICT_ID during load A");
  finish_load(RuleLoadOk);
  u_mem.clear_delay_ranges();

  // B starts from the registers as written
  omp_model_dict_shape(1, m + 4, n - 3);
  foreach (words_b[i]) omp_model_dict_word(1, i, words_b[i]);
  check_eq(omp_model_dict_crc(1), crc_b, "model CRC of image B");
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
  load_slot = 1;
  load_m = m + 4;
  load_n = n - 3;
  load_id = 32'hB000_000B;
  load_words = words_b;
  load_running = 1'b1;
  slot_state[1] = SlotLoading;
  finish_load(RuleLoadOk);
  for (int unsigned slot = 0; slot < 2; slot++) begin
    make_pilots(slot, 3, 0.6, 0.01, pilots);
    submit_job(slot, 4, 32'h0, pilots);
  end
  doorbell();
  collect_all();

  // an ABORT naming slot 1 ends a load into slot 0
  make_dictionary(m, n, words_c);
  prepare_load(0, m, n, 32'hC000_000C, words_c);
  u_mem.add_delay_range(load_src, load_src + 15, 2000, 1'b1, 1'b0);
  trigger_load();
  wait_cycles(100);
  u_apb.write(RegLoadCtrl, LoadCtrlAbort | (1 << 8));
  finish_load(RuleLoadAborted);
  u_mem.clear_delay_ranges();
  slot_regs_expect(0, SlotEmpty, m, n, 32'hC000_000C, "slot 0 after the abort");
  slot_regs_expect(1, SlotValid, m + 4, n - 3, 32'hB000_000B, "slot 1 beside the abort");
  read_log();
  expect_log(1'b1, 'h0D, RuleLoadAborted, 0, 32'hC000_000C, 0, "abort naming the other slot");
  expect_log_empty("abort naming the other slot");
  u_apb.write(RegIrqStatus, IrqError | IrqLoadDone);

  // an image whose last beat is part padding, with other data behind it
  make_dictionary(5, 7, words_c);
  prepare_load(0, 5, 7, 32'hD000_000D, words_c);
  for (int unsigned i = 35; i < 44; i++) u_mem.write32(load_src + longint'(i) * 4, 32'hDEAD_BEEF);
  trigger_load();
  finish_load(RuleLoadOk);
  make_pilots(0, 2, 0.6, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  make_pilots(1, 2, 0.6, 0.0, pilots);
  submit_job(1, 2, 32'h0, pilots);
  doorbell();
  collect_all();
  drain_check();
endtask

// SCRUB RATE
// The scrubber reads one row of every bank each SCRUB_INTERVAL cycles, but no sooner than
// a step without a write-back takes, over the loaded rows of the VALID slots only. Without
// jobs or loads every bank read is the scrubber's.
localparam int unsigned ScrubStepCycles = 7;

task rule_scrub_window(int unsigned interval, int unsigned span, bit slot0, bit slot1, string what);
  longint unsigned reads_before[];
  longint unsigned reads;
  int unsigned low;
  int unsigned high;
  int unsigned rows0;
  int unsigned rows1;
  int unsigned stray;
  int unsigned missed;
  int unsigned uneven;
  int unsigned period;

  rows0 = dict_extent(slot_m[0], slot_n[0]);
  rows1 = dict_extent(slot_m[1], slot_n[1]);
  u_apb.write(RegScrubInterval, interval);
  wait_cycles(2 * interval + 40);
  clear_read_marks();
  reads_before = new[Cfg.lanes];
  for (int b = 0; b < Cfg.lanes; b++) reads_before[b] = bank_reads[b];
  wait_cycles(span);

  // a step every period, counted from the start of the step before
  period = interval < ScrubStepCycles ? ScrubStepCycles : interval;
  if (interval == 0 || !(slot0 || slot1)) begin
    low  = 0;
    high = 0;
  end else begin
    low  = span / period - 2;
    high = span / period + 2;
  end
  reads = bank_reads[0] - reads_before[0];
  check(reads >= low && reads <= high, $sformatf(
        "%s: bank 0 read %0d times in %0d cycles at interval %0d, expected %0d to %0d",
        what,
        reads,
        span,
        interval,
        low,
        high
        ));
  uneven = 0;
  for (int b = 1; b < Cfg.lanes; b++)
    if (bank_reads[b] - reads_before[b] + 1 < reads || bank_reads[b] - reads_before[b] > reads + 1)
      uneven++;
  check_eq(uneven, 0, {what, ": banks whose read count differs from bank 0's by more than one"});

  // rows outside the VALID slots' extents are never read, and a long window reads them all
  stray  = 0;
  missed = 0;
  for (int b = 0; b < Cfg.lanes; b++)
    for (int unsigned a = 0; a < BankDepth; a++) begin
      bit loaded;
      loaded = (slot0 && a < rows0) || (slot1 && a >= Cfg.slot_words && a < Cfg.slot_words + rows1);
      if (bank_read_mark[b][a] && !loaded) stray++;
      if (!bank_read_mark[b][a] && loaded && interval != 0 && span / period > 2 * (rows0 + rows1))
        missed++;
    end
  check_eq(stray, 0, {what, ": bank words read outside the loaded rows of VALID slots"});
  check_eq(missed, 0, {what, ": loaded words not read in two passes"});
endtask

task test_scrub_rate();
  logic [31:0] words[];
  u_mem.configure(4, 20, 0);
  host_init(1'b0);
  load_random_dictionary(0, 32, 2 * Cfg.lanes);
  load_random_dictionary(1, 16, Cfg.lanes);

  rule_scrub_window(25, 25 * 200, 1'b1, 1'b1, "both slots VALID");
  rule_scrub_window(7, 7 * 500, 1'b1, 1'b1, "both slots VALID, short interval");
  rule_scrub_window(1, 2000, 1'b1, 1'b1, "interval 1");
  rule_scrub_window(0, 3000, 1'b1, 1'b1, "interval 0");

  // slot 1 FAILED by a CRC error, then slot 0 EMPTY by an abort
  u_apb.write(RegScrubInterval, 10);
  make_dictionary(16, Cfg.lanes, words);
  load_dictionary(1, 16, Cfg.lanes, 32'h5C2B_0001, words, 1'b1);
  rule_scrub_window(10, 10 * 300, 1'b1, 1'b0, "slot 1 FAILED");
  make_dictionary(32, 2 * Cfg.lanes, words);
  prepare_load(0, 32, 2 * Cfg.lanes, 32'h5C2B_0002, words);
  u_mem.add_delay_range(load_src, load_src + 15, 3000, 1'b1, 1'b0);
  trigger_load();
  wait_cycles(100);
  u_apb.write(RegLoadCtrl, LoadCtrlAbort);
  finish_load(RuleLoadAborted);
  u_mem.clear_delay_ranges();
  rule_scrub_window(10, 2000, 1'b0, 1'b0, "no VALID slot");

  // both slots back
  load_random_dictionary(0, 24, Cfg.lanes + 8);
  load_random_dictionary(1, 8, Cfg.lanes);
  rule_scrub_window(12, 12 * 300, 1'b1, 1'b1, "both slots reloaded");

  // slot 1 LOADING, held at its first read, is not walked
  make_dictionary(16, 2 * Cfg.lanes, words);
  prepare_load(1, 16, 2 * Cfg.lanes, 32'h5C2B_0003, words);
  u_mem.add_delay_range(load_src, load_src + 15, 5000, 1'b1, 1'b0);
  trigger_load();
  wait_cycles(100);
  rule_scrub_window(12, 12 * 200, 1'b1, 1'b0, "slot 1 LOADING");
  finish_load(RuleLoadOk);
  u_mem.clear_delay_ranges();
  rule_scrub_window(12, 12 * 300, 1'b1, 1'b1, "slot 1 loaded again");
  u_apb.write(RegScrubInterval, 0);
  check_no_ecc_events("after the scrub windows");
  read_log();
  expect_log(1'b1, 'h0B, RuleLoadCrcError, 0, 32'h5C2B_0001, 1, "CRC error of slot 1");
  expect_log(1'b1, 'h0D, RuleLoadAborted, 0, 32'h5C2B_0002, 0, "aborted load of slot 0");
  expect_log_empty("scrub windows");
  u_apb.write(RegIrqStatus, IrqError | IrqLoadDone | IrqCompletion);
endtask

// ECC COUNTS WITH TWO SOURCES AT ONCE
// Jobs read a faulty Q store word while the scrubber keeps reading a faulty word of the
// other slot, so ECC events of the two memories fall in the same or nearby cycles. Every
// event must count. A double-bit word stays and is reported on every pass, and a single-bit
// word is flipped again each time the scrubber has written it back.
longint unsigned rule_read_cycles[2][$];  // faulty reads seen: 0 Q store, 1 dictionary
bit rule_reflip_on = 1'b0;
int unsigned rule_reflips;

task rule_ecc_watch();
  fork
    forever begin
      @(negedge clk);
      if (faults[RamQStore].faulty && ram_rd[RamQStore] &&
          ram_rd_addr[RamQStore] == faults[RamQStore].addr)
        rule_read_cycles[0].push_back(cycle);
      if (faults[RamDict].faulty && ram_rd[RamDict] && ram_rd_addr[RamDict] == faults[RamDict].addr)
        rule_read_cycles[1].push_back(cycle);
      if (rule_reflip_on && !faults[RamDict].faulty && !faults[RamDict].armed &&
          !faults[RamDict].pending) begin
        arm_fault(RamDict, 0, Cfg.slot_words, 0, 39'h1 << 5);
        rule_reflips++;
      end
    end
  join_none
endtask

function int unsigned rule_near_pairs(int unsigned span);
  int unsigned pairs = 0;
  foreach (rule_read_cycles[0][i])
  foreach (rule_read_cycles[1][j])
  if (rule_read_cycles[0][i] + span >= rule_read_cycles[1][j] &&
      rule_read_cycles[1][j] + span >= rule_read_cycles[0][i])
    pairs++;
  return pairs;
endfunction

bit rule_fatal_tags[logic [31:0]];

task test_ecc_count_coincide();
  logic [31:0] pilots[];
  logic [31:0] corrected;
  logic [31:0] fatal;
  int unsigned qstore_reads;
  int unsigned lane;
  int unsigned dict_reads;
  job_t job;

  u_mem.configure(2, 16, 0);
  host_init();
  load_random_dictionary(0, 16, 8);
  load_random_dictionary(1, 4, 8);
  rule_ecc_watch();
  ecc_counters(corrected, fatal);
  check_eq(corrected, 0, "CNT_ECC_CORRECTED before the faults");
  check_eq(fatal, 0, "CNT_ECC_FATAL before the faults");

  // double-bit words in the Q store and in slot 1
  arm_fault(RamDict, 0, Cfg.slot_words, 0, 39'h3 << 7);
  u_apb.write(RegScrubInterval, 1);
  qstore_reads = 0;
  for (int unsigned round = 0; round < 64; round++) begin
    plan_job(0, 4, pilots);
    submit_job(0, 4, 32'h0, pilots);
    job = expect_fatal();
    lane = round % 16;
    rule_fatal_tags[job.tag] = 1'b1;
    arm_fault(RamQStore, 0, 0, lane, 39'h3 << (round % 30), TrigWrite, RamQStore, 0);
    wait_cycles(round % 41);
    run_submitted();
    check(faults[RamQStore].reads >= 1, $sformatf("round %0d: faulty Q store word never read", round
          ));
    qstore_reads += faults[RamQStore].reads;
    repair(RamQStore);
  end
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(200);
  dict_reads = faults[RamDict].reads;
  $display(
      "double-bit: %0d Q store reads, %0d scrubber reads, %0d pairs within one cycle, %0d within four",
      qstore_reads, dict_reads, rule_near_pairs(1), rule_near_pairs(4));
  check(dict_reads >= 64, $sformatf("only %0d scrubber reads of the double-bit word", dict_reads));
  u_apb.read_check(RegCntEccFatal, qstore_reads + dict_reads, 32'hFFFF_FFFF,
                   "CNT_ECC_FATAL against every faulty row read");
  u_apb.read_check(RegCntEccCorrected, 0, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED after double-bit faults");
  repair(RamDict);

  // held entries are Q store entries of these jobs or scrubber findings in slot 1, bank 0
  read_log();
  foreach (log_entries[i]) begin
    if (log_entries[i].word0[16]) begin
      check_eq(log_entries[i].word0, {3'd0, 5'(RuleSourceScrubber), 7'd0, 1'b1, 8'd0, 8'h07},
               "scrubber entry word 0");
      check_eq(log_entries[i].word1, slot_id[1], "scrubber entry dictionary ID");
      check_eq(log_entries[i].word2[8:0], 9'h001, "scrubber entry slot and bank");
    end else begin
      check_eq({log_entries[i].word0[31:16], log_entries[i].word0[7:0]}, {
               3'd0, 5'h07, 7'd0, 1'b0, 8'h07}, "Q store entry source and code");
      check(rule_fatal_tags.exists(log_entries[i].word1), $sformatf(
            "Q store entry tag 0x%08h of no job", log_entries[i].word1));
      check_eq(log_entries[i].word2, 0, "Q store entry detail");
    end
  end
  log_entries.delete();
  load_dictionary(1, 4, 8, slot_id[1], slot_words[1]);
  u_apb.write(RegIrqStatus, IrqError | IrqCompletion);

  // single-bit words, the slot 1 word flipped again after every write-back
  rule_read_cycles[0].delete();
  rule_read_cycles[1].delete();
  ecc_counters(corrected, fatal);
  rule_reflips   = 0;
  rule_reflip_on = 1'b1;
  u_apb.write(RegScrubInterval, 1);
  qstore_reads = 0;
  for (int unsigned round = 0; round < 24; round++) begin
    plan_job(0, 4, pilots);
    submit_job(0, 4, 32'h0, pilots);
    lane = round % 16;
    arm_fault(RamQStore, 0, 0, lane, 39'h1 << (round % 39), TrigWrite, RamQStore, 0);
    wait_cycles(round % 5);
    run_submitted();
    check(faults[RamQStore].reads >= 1, $sformatf("round %0d: faulty Q store word never read", round
          ));
    qstore_reads += faults[RamQStore].reads;
    repair(RamQStore);
  end

  // the last flip is written back before the scrubber stops
  rule_reflip_on = 1'b0;
  wait_cycles(400);
  check(!faults[RamDict].faulty, "slot 1 word still faulty after the last scrub pass");
  u_apb.write(RegScrubInterval, 0);
  wait_cycles(200);
  $display(
      "single-bit: %0d Q store reads, %0d scrubber write-backs, %0d pairs within one cycle, %0d within four",
      qstore_reads, rule_reflips, rule_near_pairs(1), rule_near_pairs(4));
  check(rule_reflips >= 24, $sformatf("only %0d scrubber write-backs", rule_reflips));
  u_apb.read_check(RegCntEccCorrected, corrected + qstore_reads + rule_reflips, 32'hFFFF_FFFF,
                   "CNT_ECC_CORRECTED against Q store reads and scrubber write-backs");
  u_apb.read_check(RegCntEccFatal, fatal, 32'hFFFF_FFFF, "CNT_ECC_FATAL after single-bit faults");
  drain_check();
endtask

// ERROR LOG WITH JOB AND DICTIONARY ENTRIES TOGETHER
// Job entries of failing descriptors and BAD_SHAPE refusals arrive together, fewer than the
// log holds. A dictionary entry may be lost only when its one-deep place is still taken, so
// every job entry is held, in ring order, refusals keep their own order, and held plus lost
// is every fault.
int unsigned rule_mixed_lost = 0;

task test_errlog_mixed();
  int unsigned first;
  int unsigned job_entries;
  int unsigned shape_entries;
  int unsigned next_pos;
  logic [31:0] last_id;
  logic [31:0] value;

  u_mem.configure(2, 6, 0);
  host_init();
  load_random_dictionary(0, 8, Cfg.lanes);
  for (int round = 0; round < 4; round++) begin
    string what;
    what  = $sformatf("round %0d", round);
    first = sq_tail;
    for (int unsigned i = 0; i < 6; i++) submit_refused_job(0);
    u_apb.write(RegLoadShape, RuleBadShape);
    u_apb.set_gaps(0, 0);
    doorbell();
    wait_cycles(4 * round);
    for (int unsigned i = 0; i < 6; i++) rule_refuse(32'h7000 + 16 * round + i, i % 2);
    u_apb.set_gaps(0, 3);
    collect_all();
    wait_cycles(100);

    u_apb.read(RegErrlogStatus, value);
    read_log();
    job_entries = 0;
    shape_entries = 0;
    next_pos = first;
    last_id = 0;
    foreach (log_entries[i]) begin
      if (log_entries[i].word0[16] == 1'b0) begin
        check_eq(log_entries[i].word0, {3'd0, 5'h01, 7'd0, 1'b0, 8'(next_pos % 256), 8'h01}, {
                 what, ": job entry in ring order"});
        next_pos++;
        job_entries++;
      end else begin
        check_eq(log_entries[i].word0, rule_shape_word0(), {what, ": refusal entry"});
        check(log_entries[i].word1 > last_id, {what, ": refusal entries out of order"});
        last_id = log_entries[i].word1;
        shape_entries++;
      end
    end
    $display("%s: %0d job entries, %0d of 6 refusal entries held, %0d lost", what, job_entries,
             shape_entries, value[31:16]);
    check_eq(job_entries, 6, {what, ": job entries held"});
    check_eq(shape_entries + value[31:16], 6 + rule_mixed_lost, {
             what, ": refusal entries held and lost"});
    rule_mixed_lost = value[31:16];
    log_entries.delete();
    u_apb.read_check(RegCntLoadFails, 6 * (round + 1), 32'hFFFF_FFFF, {what, ": CNT_LOAD_FAILS"});
    u_apb.write(RegIrqStatus, IrqError | IrqLoadDone | IrqCompletion);
  end
  drain_check();
endtask

// LOADS FROM HIGH SOURCES
// Sources above 4 GiB and just below 2^48, each image crossing a 4 KiB page.
task rule_load_at(int unsigned slot, longint unsigned src, int unsigned m, int unsigned n,
                  logic [31:0] dict_id);
  logic [31:0] words[];
  make_dictionary(m, n, words);
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  omp_model_dict_shape(slot, m, n);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {16'(n), 16'(m)});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, omp_model_dict_crc(slot));
  load_slot  = slot;
  load_m     = m;
  load_n     = n;
  load_id    = dict_id;
  load_words = words;
  trigger_load();
  finish_load(RuleLoadOk);
endtask

task test_load_high_source();
  logic [31:0] pilots[];
  u_mem.configure(10, 40, 20);
  host_init();
  rule_load_at(0, 64'h0000_ABCD_0000_0F40, 24, Cfg.lanes + 3, 32'h41D0_0000);
  rule_load_at(1, 64'h0000_FFFF_FFFF_E800, 16, 2 * Cfg.lanes, 32'h41D0_0001);
  for (int unsigned j = 0; j < 4; j++) begin
    make_pilots(j % 2, 2, 0.6, 0.01, pilots);
    submit_job(j % 2, 3, 32'h0, pilots);
  end
  doorbell();
  collect_all();
  drain_check();
endtask

// LOAD INTO A SLOT IN USE THAT DOES NOT END OK
// Jobs checked on slot 0 before the START finish on the old contents whether the load is
// aborted or fails, and the slot then refuses jobs until a good load.
task rule_busy_slot_case(int unsigned end_kind);
  int unsigned first;
  int unsigned late_first;
  int unsigned ok_run;
  int unsigned expected;
  logic [31:0] head;
  logic [31:0] words[];
  logic [31:0] dict_id;
  string what;

  case (end_kind)
    0: begin
      what = "aborted load into a slot in use";
      expected = RuleLoadAborted;
    end
    1: begin
      what = "load with a CRC error into a slot in use";
      expected = RuleLoadCrcError;
    end
    default: begin
      what = "load with a read error into a slot in use";
      expected = 4;
    end
  endcase
  $display("case: %s", what);

  first = sq_tail;
  for (int j = 0; j < 4; j++) begin
    submit_random_job(0);
    if (j > 0) not_ready_allowed[jobs[$].pos] = 1'b1;
  end
  dict_id = 32'h5B00_0000 + end_kind;
  make_dictionary(slot_m[0], slot_n[0], words);
  prepare_load(0, slot_m[0], slot_n[0], dict_id, words, end_kind == 1);
  if (end_kind == 2) u_mem.add_error_range(load_src + 32, load_src + 47, RespSlverr, 1'b1, 1'b0);
  doorbell();
  do begin
    wait_cycles(8);
    u_apb.peek(RegSqHead, head);
  end while (((head - first) & 32'h1FF) < 2);
  wait_cycles(100);
  trigger_load();
  if (end_kind == 0) begin
    wait_cycles(300);
    u_apb.write(RegLoadCtrl, LoadCtrlAbort);
  end

  // checked after the START
  late_first = sq_tail;
  submit_random_job(0);
  submit_random_job(1);
  doorbell();
  run_until(0, 1'b1);
  finish_load(expected);
  u_mem.clear_error_ranges();

  ok_run = 0;
  for (int j = 0; j < 4; j++) if (outcome[(first+j)%512] == StatusOk) ok_run++;
  $display("%s: %0d of 4 jobs ran on the old contents", what, ok_run);
  check(ok_run >= 1, {what, ": the job running at the START did not finish on the old contents"});
  check_eq(outcome[late_first%512], StatusDictNotReady, {what, ": job checked after the START"});
  check_eq(outcome[(late_first+1)%512], StatusOk, {what, ": job on the other slot"});
  slot_regs_expect(0, expected == RuleLoadAborted ? SlotEmpty : SlotFailed, slot_m[0], slot_n[0],
                   dict_id, what);

  // the slot refuses jobs, then a good load brings it back
  late_first = sq_tail;
  submit_random_job(0);
  doorbell();
  run_until(0);
  check_eq(outcome[late_first%512], StatusDictNotReady, {what, ": job after the load ended"});
  read_log();
  expect_log(1'b1,
             expected == RuleLoadAborted ? 'h0D : (expected == RuleLoadCrcError ? 'h0B : 'h0C),
             expected, 0, dict_id, 0, {what, ": load entry"});
  log_entries.delete();
  u_apb.write(RegIrqStatus, IrqError | IrqLoadDone | IrqCompletion);
  not_ready_allowed.delete();
  load_dictionary(0, slot_m[0], slot_n[0], 32'h5B00_0010 + end_kind, slot_words[0]);
endtask

task test_load_busy_slot_fail();
  u_mem.configure(60, 200, 20);
  host_init();
  load_random_dictionary(0, 32, 2 * Cfg.lanes + 5);
  load_random_dictionary(1, 16, Cfg.lanes);
  for (int unsigned end_kind = 0; end_kind < 3; end_kind++) rule_busy_slot_case(end_kind);
  for (int j = 0; j < 2; j++) submit_random_job(0);
  doorbell();
  collect_all();
  drain_check();
endtask

// Resets for six cycles with a read of LOAD_DICT_ID posted `post` edges after the reset
// starts. rst_n rises with an edge, whose cycle is `released`, so the third edge after it
// starts cycle released + 3.
task rule_reset_probe(int unsigned post, output logic [31:0] data, output longint unsigned released,
                      output longint unsigned answered);
  fork
    reset_dut(6);
    begin
      wait_cycles(post);
      u_apb.read(RegLoadDictId, data);
    end
    begin
      bit seen_low;
      seen_low = 1'b0;
      answered = 0;
      released = 0;
      while (answered == 0) begin
        @(negedge clk);
        if (!rst_n) seen_low = 1'b1;
        if (seen_low && rst_n && released == 0) released = cycle;
        if (released != 0 && apb_req.psel && apb_req.penable && apb_rsp.pready) answered = cycle;
      end
    end
  join
  $display(
      "reset released in cycle %0d, read posted %0d edges after the reset started answered in cycle %0d",
      released, post, answered);
endtask

// EVERY REGISTER AFTER A RESET IN MID-ACTIVITY
// Registers, slots, log and counters are all away from their reset values and a load and
// jobs are running when reset is asserted. A read posted while reset is low gets PREADY in
// the second cycle after the release and the reset value.
task test_reset_registers();
  reg_value_t resets[$];
  logic [31:0] words[];
  logic [31:0] value;
  longint unsigned released;
  longint unsigned answered;
  logic [31:0] early;

  // away from every reset value
  u_mem.configure(20, 60, 10);
  host_init();
  load_random_dictionary(0, 16, Cfg.lanes + 4);
  load_random_dictionary(1, 8, Cfg.lanes);
  u_apb.write(RegLoadShape, RuleBadShape);
  for (int unsigned i = 0; i < 18; i++) rule_refuse(32'h8000 + i, i % 2);
  u_apb.write(RegWatchdogLimit, 32'h0012_3456);
  u_apb.write(RegRejectLimit, 9);
  u_apb.write(RegScrubInterval, 50);
  for (int unsigned j = 0; j < 3; j++) submit_random_job(j % 2);
  doorbell();
  collect_all();
  u_apb.read(RegErrlogStatus, value);
  check_eq(value, {16'd2, 16'd16}, "ERRLOG_STATUS before the reset");
  u_apb.read(RegCntJobs, value);
  check_eq(value, 3, "CNT_JOBS before the reset");

  // a held load into slot 1 and jobs on slot 0
  make_dictionary(16, 2 * Cfg.lanes, words);
  prepare_load(1, 16, 2 * Cfg.lanes, 32'h8100_0001, words);
  u_mem.add_delay_range(load_src + 64, load_src + 79, 400, 1'b1, 1'b0);
  trigger_load();
  for (int unsigned j = 0; j < 3; j++) submit_random_job(0);
  doorbell();
  wait_cycles(300);
  u_apb.read_check(RegStatus, 32'h3, 32'h3, "STATUS before the reset");

  // reset with a read of LOAD_DICT_ID posted while it is low
  rule_watch_start();
  rule_reset_probe(3, early, released, answered);
  load_running = 1'b0;
  u_mem.clear_delay_ranges();
  check_eq(early, 0, "LOAD_DICT_ID read posted while reset was low");
  check_eq(answered, released + 3, "cycle of PREADY for the read posted while reset was low");

  // every register
  resets = '{
      '{RegId, IdValue, "ID"},
      '{RegBuildLanesK, rule_build_word(1'b0), "BUILD_LANES_K"},
      '{RegBuildMN, rule_build_word(1'b1), "BUILD_M_N"},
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
    u_apb.read_check(resets[i].addr, resets[i].value, 32'hFFFF_FFFF, {
                     resets[i].name, " after a reset in mid-activity"});
  wait_cycles(2000);
  check(!irq, "irq_o high after the reset");
  u_apb.read_check(RegStatus, 0, 32'hFFFF_FFFF, "STATUS 2,000 cycles after the reset");

  // reads set up in the release cycle and the two after it; the access phase of the last
  // begins with the third edge, so it has no wait state
  for (int unsigned post = 7; post <= 9; post++) begin
    rule_reset_probe(post, early, released, answered);
    check_eq(early, 0, $sformatf("LOAD_DICT_ID read set up %0d cycles after the release", post - 7
             ));
    check_eq(answered, released + 3, $sformatf(
             "cycle of PREADY for the read set up %0d cycles after the release", post - 7));
  end
  u_apb.set_gaps(0, 0);
  rule_write_now(RegIrqEnable, 32'h5, "write after reset", released);
  u_apb.read_check(RegIrqEnable, 32'h5, 32'hFFFF_FFFF, "IRQ_ENABLE written just after reset");
  u_apb.set_gaps(0, 3);

  // the block works again
  host_init();
  load_random_dictionary(1, 16, Cfg.lanes);
  submit_random_job(1);
  doorbell();
  collect_all();
  drain_check();
endtask

// ERRLOG_POP AGAINST AN ENTRY MEETING A FULL LOG
// The cycle in which a refusal's entry shows in ERRLOG_STATUS is found on an empty log.
// With a full log, a pop placed to take effect one cycle before makes room for it, and a
// pop in that cycle or later does not.
task rule_errlog_probe(int unsigned delay, output logic [31:0] status,
                       output longint unsigned access);
  longint unsigned setup;
  rule_write_now(RegLoadCtrl, LoadCtrlStart, "refusal", access);
  setup = access + delay;
  while (cycle < setup) wait_edge();
  u_apb.read(RegErrlogStatus, status);
endtask

task test_errlog_pop_race();
  logic [31:0] status;
  longint unsigned access;
  longint unsigned pop_access;
  int shown;
  int unsigned lost;
  logic [31:0] kept[$];

  u_apb.set_gaps(0, 0);
  rule_watch_start();
  host_init(1'b0);
  u_apb.write(RegLoadShape, RuleBadShape);
  u_apb.write(RegLoadDictId, 32'h9000_0000);

  // the cycle the entry shows, counted from the START's access phase
  shown = -1;
  for (int unsigned delay = 1; delay <= 6; delay++) begin
    rule_errlog_probe(delay, status, access);
    $display("ERRLOG_STATUS %0d cycles after the START's access: 0x%08h", delay, status);
    if (status[4:0] == 1 && shown < 0) shown = delay;
    wait_cycles(10);
    u_apb.write(RegErrlogPop, 0);
    wait_cycles(10);
    rule_log_status(0, 0, "after the probe");
  end
  check(shown > 0, "a refusal's entry never showed in ERRLOG_STATUS");

  // fill the log
  for (int unsigned i = 0; i < RuleLogDepth; i++) begin
    rule_refuse(32'h9100_0000 + i, 0);
    kept.push_back(32'h9100_0000 + i);
    wait_cycles(8);
  end
  rule_log_status(16, 0, "full log");
  lost = 0;

  // pops taking effect one cycle before the entry shows, in that cycle and one after
  if (shown > 0)
    for (int offset = -1; offset <= 1; offset++) begin
      string what;
      what = $sformatf("pop taking effect %0d cycles from the cycle the entry shows", offset);
      u_apb.write(RegLoadDictId, 32'h9200_0000 + 32'(offset + 4));
      wait_cycles(4);
      rule_write_now(RegLoadCtrl, LoadCtrlStart, what, access);
      rule_write_in(longint'(access) + longint'(shown) + longint'(offset) - 2, RegErrlogPop, 0,
                    what, pop_access);
      void'(kept.pop_front());
      wait_cycles(20);
      u_apb.read(RegErrlogStatus, status);
      $display("%s: ERRLOG_STATUS 0x%08h", what, status);
      if (offset < 0) begin
        check_eq(status, {16'(lost), 16'd16}, {what, ": ERRLOG_STATUS"});
        kept.push_back(32'h9200_0000 + 32'(offset + 4));
      end else begin
        lost++;
        check_eq(status, {16'(lost), 16'd15}, {what, ": ERRLOG_STATUS"});
        u_apb.write(RegLoadDictId, 32'h9300_0000 + 32'(offset + 4));
        rule_refuse(32'h9300_0000 + 32'(offset + 4), 0, 1'b0);
        kept.push_back(32'h9300_0000 + 32'(offset + 4));
        wait_cycles(20);
      end
    end

  // held entries in order
  foreach (kept[i]) begin
    u_apb.read_check(RegErrlogEntry1, kept[i], 32'hFFFF_FFFF, $sformatf("held entry %0d", i));
    u_apb.write(RegErrlogPop, 0);
  end
  rule_log_status(0, lost, "every entry popped");
  u_apb.set_gaps(0, 3);
endtask

// W1C AGAINST THE SETS OF ERROR AND COMPLETION
// ERROR is set by a refusal's log entry, which needs no bus, and by a load's CRC error,
// and COMPLETION by a job that fails its check, with a fixed memory latency. Each lands a fixed number of cycles after
// the write that causes it, found on irq_o with only that bit enabled, and a W1C is then
// placed to take effect one cycle before, in and one cycle after the set.
// Sources: 0 a refusal, 1 a job failing its check, 2 a load ending with a CRC error, 3 the
// error-log entry of a job failing its check.
logic [31:0] rule_words[];

task rule_cause(int unsigned source, output longint unsigned access);
  case (source)
    0: rule_write_now(RegLoadCtrl, LoadCtrlStart, "refusal", access);
    1, 3: begin
      submit_refused_job(0);
      rule_write_now(RegSqTail, sq_tail, "doorbell", access);
    end
    default: begin
      rule_prepare_fixed(1, 32'h6700_0000, 1'b1, rule_words);
      wait_cycles(4);
      rule_write_now(RegLoadCtrl, LoadCtrlStart | (1 << 8), "failing load", access);
    end
  endcase
endtask

task rule_settle(int unsigned source);
  if (source == 1 || source == 3) collect_all();
  else wait_cycles(source == 0 ? 40 : 400);
  if (source == 2) u_apb.write(RegLoadShape, RuleBadShape);
  read_log();
  log_entries.delete();
endtask

task rule_w1c_source(int unsigned source);
  logic [31:0] bit_mask;
  logic [31:0] value;
  longint unsigned access;
  longint unsigned clear_access;
  longint unsigned set_cycle;
  int unsigned delays[3];
  string name;

  bit_mask = source == 1 ? IrqCompletion : IrqError;
  case (source)
    0: name = "ERROR of a refusal";
    1: name = "COMPLETION";
    2: name = "ERROR of a failing load";
    default: name = "ERROR of a job failing its check";
  endcase
  u_apb.write(RegIrqEnable, bit_mask);
  u_apb.write(RegIrqStatus, 32'h7);

  // the delay from the causing write to the set
  for (int round = 0; round < 3; round++) begin
    rule_cause(source, access);
    while (cycle < access + 400) wait_edge();
    set_cycle = 0;
    for (longint unsigned c = access + 1; c < access + 400; c++)
    if (rule_irq(c) === 1'b1) begin
      set_cycle = c - 1;
      break;
    end
    check(set_cycle != 0, {name, ": irq_o never rose"});
    delays[round] = int'(set_cycle - access);
    $display("%s set %0d cycles after the access of the write that causes it", name, delays[round]);
    rule_settle(source);
    u_apb.write(RegIrqStatus, 32'h7);
  end
  check(delays[0] == delays[1] && delays[1] == delays[2], {name, ": set time not repeatable"});

  // a refusal's set comes too soon after its START for a W1C one cycle ahead of it
  for (int effect = source == 0 ? 0 : -1; effect <= 3; effect++) begin
    string what;
    what = $sformatf("W1C of %s taking effect %0d cycles from its set", name, effect);
    rule_cause(source, access);
    rule_write_in(longint'(access) + longint'(delays[2]) + longint'(effect) - 2, RegIrqStatus,
                  bit_mask, what, clear_access);
    wait_cycles(source == 2 ? 300 : 10);
    u_apb.peek(RegIrqStatus, value);
    $display("%s: IRQ_STATUS 0x%0h", what, value);
    u_apb.read_check(RegIrqStatus, effect <= 0 ? bit_mask : 32'h0, bit_mask, what);
    if (effect <= 0)
      check(rule_irq(access + delays[2] + 1) === 1'b1, {what, ": irq_o in the cycle after the set"
            });
    rule_settle(source);
    u_apb.write(RegIrqStatus, 32'h7);
  end
endtask

task test_irq_w1c_sources();
  u_mem.configure(30, 30, 0);
  u_mem.b_latency_max = 1;
  u_apb.set_gaps(0, 0);
  rule_watch_start();
  host_init();
  load_random_dictionary(0, 8, Cfg.lanes);
  u_apb.write(RegLoadShape, RuleBadShape);
  make_dictionary(8, Cfg.lanes, rule_words);
  for (int unsigned source = 0; source < 4; source++) rule_w1c_source(source);
  u_apb.set_gaps(0, 3);
  drain_check();
endtask

// AXI ERROR COUNT WITH LOADS AND JOBS FAILING TOGETHER
// Each round a load into slot 1 gets SLVERR on one beat while two jobs on slot 0 get it on
// their pilots, with the doorbell moved against the load from round to round. Each failed
// transfer counts once in CNT_AXI_ERRORS, also when two end in the same cycle.
task test_axi_error_count();
  logic [31:0] words[];
  logic [31:0] value;
  longint unsigned load_last;
  longint unsigned pilot_last[$];
  longint unsigned round_start;
  int unsigned near;
  int unsigned loads_failed;
  int unsigned jobs_failed;
  int unsigned load_entries;
  int unsigned pilot_entries;
  int aligned;
  int shift;

  u_mem.configure(30, 30, 0);
  u_mem.keep_events = 1'b1;
  host_init();
  load_random_dictionary(0, 8, Cfg.lanes);
  make_dictionary(8, Cfg.lanes, words);
  loads_failed = 0;
  jobs_failed = 0;
  near = 0;

  for (int unsigned round = 0; round < 24; round++) begin
    u_mem.clear_events();
    round_start = u_mem.cycle;
    rule_prepare_fixed(1, 32'h6800_0000 + round, 1'b0, words);
    u_mem.add_error_range(DictBase + 64'h0080_0000 + 16 * (round % 16),
                          DictBase + 64'h0080_0000 + 16 * (round % 16) + 15, RespSlverr, 1'b1,
                          1'b0);
    for (int unsigned j = 0; j < 2; j++) begin
      submit_healthy(0, 2);
      u_mem.add_error_range(jobs[$].pilot_addr, jobs[$].pilot_addr + 15, RespSlverr, 1'b1, 1'b0);
      expect_fault(jobs[$].pos, StatusPilotReadErr, 0);
    end
    // round 0 finds the doorbell delay that ends both together, later rounds step across it
    shift = round == 0 ? 0 : aligned - 8 + int'(round);
    if (shift >= 0) begin
      trigger_load();
      wait_cycles(shift);
      doorbell();
    end else begin
      doorbell();
      wait_cycles(-shift);
      trigger_load();
    end
    collect_errors();
    finish_load(4);
    u_mem.clear_error_ranges();
    loads_failed++;
    jobs_failed += 2;

    // last load beat against the pilot transfers' last beats
    load_last = 0;
    pilot_last.delete();
    foreach (u_mem.events[i])
    if (u_mem.events[i].kind == AxiEventRLast) begin
      if (u_mem.events[i].id == AxiIdLoad) load_last = u_mem.events[i].cycle;
      if (u_mem.events[i].id == AxiIdPilot) pilot_last.push_back(u_mem.events[i].cycle);
    end
    foreach (pilot_last[i])
    if (pilot_last[i] + 2 >= load_last && load_last + 2 >= pilot_last[i]) near++;
    if (round == 0 && pilot_last.size() != 0) aligned = int'(load_last) - int'(pilot_last[$]);

    // one entry per failed transfer
    read_log();
    load_entries  = 0;
    pilot_entries = 0;
    foreach (log_entries[i]) begin
      if (log_entries[i].word0[28:24] == 'h0C) load_entries++;
      if (log_entries[i].word0[28:24] == 'h03) pilot_entries++;
    end
    check_eq(load_entries, 1, $sformatf("round %0d: LOAD_READ entries", round));
    check_eq(pilot_entries, 2, $sformatf("round %0d: PILOT_READ entries", round));
    check_eq(log_entries.size(), 3, $sformatf("round %0d: error-log entries", round));
    log_entries.delete();
    u_apb.write(RegIrqStatus, IrqError | IrqCompletion | IrqLoadDone);
    u_apb.read_check(RegCntAxiErrors, loads_failed + jobs_failed, 32'hFFFF_FFFF, $sformatf(
                     "round %0d: CNT_AXI_ERRORS", round));
  end
  $display("%0d pilot transfers ended within two cycles of a failing load's last beat", near);
  u_apb.read_check(RegCntLoadFails, loads_failed, 32'hFFFF_FFFF, "CNT_LOAD_FAILS");
  u_apb.read_check(RegCntJobErrors, jobs_failed, 32'hFFFF_FFFF, "CNT_JOB_ERRORS");
  drain_check();
endtask
