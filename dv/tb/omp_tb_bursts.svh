// REFUSED LOAD START AGAINST A DESCRIPTOR CHECK
localparam int unsigned RaceLatency = 40;
localparam int RaceSpread = 3;  // cycles swept either side of the check
localparam int unsigned RaceLoadStall = 400;

int unsigned race_m;
int unsigned race_n;

task race_desc_ar(int unsigned pos, output longint unsigned ar_at);
  wait_event(AxiEventAr, sq_entry(pos), sq_entry(pos), ar_at, "descriptor read of the race job");
endtask

// An accepted start of a load into slot 0, `offset` cycles after the AR of the job's
// descriptor read. The job may complete DICT_NOT_READY, which tells that the start came no
// later than its check.
task race_accepted(int signed offset, output int unsigned status);
  logic [31:0] words[];
  logic [31:0] pilots[];
  int unsigned pos;
  logic [31:0] tag;
  longint unsigned ar_at;
  u_mem.clear_events();
  make_pilots(0, 2, 0.5, 0.0, pilots);
  pos = sq_tail;
  submit_job(0, 2, 32'h0, pilots);
  tag = jobs[$].tag;
  not_ready_allowed[pos] = 1'b1;
  make_dictionary(race_m, race_n, words);
  prepare_load(0, race_m, race_n, $urandom, words);
  doorbell();
  race_desc_ar(pos, ar_at);
  wait_until(longint'(ar_at) + longint'(offset));
  trigger_load();
  run_until(0, 1'b1);
  finish_load(LoadOk);
  status = outcome[pos];
  not_ready_allowed.delete();
  read_log();
  if (status == StatusDictNotReady)
    expect_log(1'b0, ErrSrcDescCheck, StatusDictNotReady, pos % 256, tag, 0, "accepted start");
  expect_log_empty("accepted start");
endtask

// A START refused with BAD_SHAPE for the job's own slot.
task race_bad_shape(int signed offset, int signed from_check);
  logic [31:0] pilots[];
  logic [31:0] id;
  logic [31:0] irq_status;
  int unsigned pos;
  int unsigned reads_before;
  longint unsigned ar_at;
  string what;
  what = $sformatf("BAD_SHAPE start %0d cycles from the check", from_check);
  u_mem.clear_events();
  snap_counters();
  reads_before = u_mem.id_reads[AxiIdLoad];
  make_pilots(0, 2, 0.5, 0.0, pilots);
  pos = sq_tail;
  submit_job(0, 2, 32'h0, pilots);
  id = 32'hBAD5_0100 + 32'(from_check + 16);
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
  u_apb.write(RegLoadShape, {16'(race_n), 16'(Cfg.m_max + 1)});
  u_apb.write(RegLoadDictId, id);
  doorbell();
  race_desc_ar(pos, ar_at);
  wait_until(longint'(ar_at) + longint'(offset));
  u_apb.write(RegLoadCtrl, LoadCtrlStart);
  collect_all();

  u_apb.read_check(RegLoadStatus, LoadBadShape, 32'h10F, {what, ": LOAD_STATUS"});
  u_apb.read(RegIrqStatus, irq_status);
  check(irq_status[2], {what, ": IRQ_STATUS.LOAD_DONE not set"});
  u_apb.write(RegIrqStatus, IrqLoadDone | IrqError);
  u_apb.read_check(RegStatus, 0, 32'h2, {what, ": STATUS.LOAD_BUSY"});
  check_slot_registers(0);
  check_slot_registers(1);
  check_eq(u_mem.id_reads[AxiIdLoad] - reads_before, 0, {what, ": load reads"});
  check_counters(1, 0, 0, 0, 0, 0, 1, 0, what);
  read_log();
  expect_log(1'b1, ErrSrcLoadShape, LoadBadShape, 0, id, 0, what);
  expect_log_empty(what);
endtask

// A START for the job's slot refused as an illegal write, because a load into the other slot
// runs. That load's reads are held back, so its data cannot move the descriptor read.
task race_while_loading(int signed offset, int signed from_check);
  logic [31:0] words[];
  logic [31:0] pilots[];
  int unsigned pos;
  int unsigned beats_before;
  int unsigned beats;
  longint unsigned ar_at;
  string what;
  what = $sformatf("START during a load, %0d cycles from the check", from_check);
  u_mem.clear_events();
  snap_counters();
  beats_before = u_mem.id_beats[AxiIdLoad];
  make_pilots(0, 2, 0.5, 0.0, pilots);
  pos = sq_tail;
  submit_job(0, 2, 32'h0, pilots);
  make_dictionary(16, Cfg.lanes, words);
  prepare_load(1, 16, Cfg.lanes, 32'h5107_2100 + 32'(from_check + 16), words);
  beats = 16 * Cfg.lanes / 4;
  u_mem.add_delay_range(load_src, load_src + longint'(beats) * 16 - 1, RaceLoadStall, 1'b1, 1'b0);
  trigger_load();
  doorbell();
  race_desc_ar(pos, ar_at);
  wait_until(longint'(ar_at) + longint'(offset));
  u_apb.write(RegLoadCtrl, LoadCtrlStart, 1'b1);
  u_apb.read_check(RegLoadStatus, LoadBusy | (1 << 8), 32'h10F, {
                   what, ": LOAD_STATUS after the refused start"});
  u_apb.read_check(RegSlot0State, SlotValid, 32'h3, {what, ": SLOT0_STATE after the START"});
  u_apb.read_check(RegSlot1State, SlotLoading, 32'h3, {what, ": SLOT1_STATE after the START"});
  check_eq(u_mem.id_beats[AxiIdLoad] - beats_before, 0, {
           what, ": load data arrived before the refused start"});
  run_until(0, 1'b1);
  finish_load(LoadOk);
  check_slot_registers(0);
  check_eq(u_mem.id_beats[AxiIdLoad] - beats_before, beats, {what, ": load beats read"});
  check_counters(1, 0, 0, 0, 0, 0, 0, 0, what);
  read_log();
  expect_log_empty(what);
  u_mem.clear_delay_ranges();
endtask

task test_refused_load_race();
  int unsigned status;
  int unsigned not_ready;
  int unsigned ok_run;
  int signed   boundary;
  int signed   same;
  int signed   offset;
  race_m = 8;
  race_n = Cfg.lanes + 3;
  u_mem.configure(RaceLatency, RaceLatency, 0);
  u_mem.keep_events = 1'b1;
  host_init();
  load_random_dictionary(0, race_m, race_n);
  load_random_dictionary(1, 16, Cfg.lanes);

  // Accepted starts find the check. The last start that gives DICT_NOT_READY lands in the
  // check's own cycle, since a start one cycle later is too late.
  not_ready = 0;
  ok_run = 0;
  boundary = 0;
  offset = RaceLatency - 6;
  while (ok_run < 3 && offset <= RaceLatency + 60) begin
    race_accepted(offset, status);
    $display("accepted start %0d cycles after the descriptor AR: job %s", offset, status_name(
             status));
    if (status == StatusDictNotReady) begin
      if (ok_run != 0) $display("accepted start at %0d: DICT_NOT_READY after OK", offset);
      not_ready++;
      ok_run = 0;
    end else begin
      check_eq(status, StatusOk, $sformatf("accepted start at %0d: job status", offset));
      if (ok_run == 0) boundary = offset;
      ok_run++;
    end
    if (offset == RaceLatency - 6)
      check(status == StatusDictNotReady, "the first accepted start already came after the check");
    offset++;
  end
  check(not_ready > 0 && ok_run >= 3, "accepted starts did not find the descriptor check");
  same = boundary - 1;
  $display("refused load race: a start %0d cycles after the descriptor AR meets the check", same);

  for (int signed delta = -RaceSpread; delta <= RaceSpread; delta++)
    race_bad_shape(same + delta, delta);
  for (int signed delta = -RaceSpread; delta <= RaceSpread; delta++)
    race_while_loading(same + delta, delta);
  drain_check();
endtask

// JOBS WITH PLACED BUFFERS
// A nonzero `*_first` places the buffer so that its first that many beats end at a 4 KiB
// boundary and the transfer needs two bursts.
task submit_placed(int unsigned slot, int unsigned k, int unsigned pilot_first,
                   int unsigned result_first, ref logic [31:0] pilots[]);
  logic [8:0][31:0] desc;
  longint unsigned pilot_addr;
  longint unsigned result_addr;
  pilot_addr = PilotBase + longint'(sq_tail % 256) * BufferStride;
  if (pilot_first != 0) pilot_addr += 64'h1000 - 16 * longint'(pilot_first);
  result_addr = ResultBase + longint'(sq_tail % 256) * BufferStride;
  if (result_first != 0) result_addr += 64'h1000 - 16 * longint'(result_first);
  desc = make_desc($urandom, slot_m[slot], slot_n[slot], k, slot, slot_id[slot], pilot_addr,
                   result_addr, 32'h0);
  submit_desc(desc, pilots);
endtask

function int unsigned pilot_beats(job_t job);
  return (job.m + 3) / 4;
endfunction

function int unsigned count_events(int unsigned kind, longint unsigned low, longint unsigned high);
  int unsigned count = 0;
  foreach (u_mem.events[i]) if (event_in(i, kind, low, high)) count++;
  return count;
endfunction

// Errors on the beats of `mask`, from `resp` on, alternating between SLVERR and DECERR.
function int unsigned arm_beats(longint unsigned base, int unsigned beats, logic [63:0] mask,
                                logic [1:0] resp, bit on_write);
  int unsigned armed = 0;
  for (int unsigned b = 0; b < beats; b++) begin
    if (!mask[b]) continue;
    u_mem.add_error_range(base + 16 * longint'(b), base + 16 * longint'(b) + 15, resp, !on_write,
                          on_write, 1);
    resp  = resp == RespSlverr ? RespDecerr : RespSlverr;
    armed = armed + 1;
  end
  return armed;
endfunction

function string resp_name(logic [1:0] resp);
  return resp == RespSlverr ? "SLVERR" : "DECERR";
endfunction

// PILOT READS
// A job on slot 0 loses beats of its pilots, then a job on each slot runs clean.
task pilot_burst_case(logic [63:0] mask, logic [1:0] resp, int unsigned first_beats, string where);
  logic [31:0] pilots[];
  job_t failed;
  int unsigned errors_before;
  int unsigned armed;
  longint unsigned failed_at;
  string what;
  what = $sformatf("%s on %s of a %0d-burst pilot read", resp_name(resp), where,
                   first_beats != 0 ? 2 : 1);
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  errors_before = u_mem.error_beats_sent;

  make_pilots(0, 3, 0.6, 0.02, pilots);
  submit_placed(0, 3, first_beats, 0, pilots);
  failed = jobs[$];
  armed  = arm_beats(failed.pilot_addr, pilot_beats(failed), mask, resp, 1'b0);
  expect_fault(failed.pos, StatusPilotReadErr, ErrSrcPilotRead);
  submit_healthy(1, 2);
  submit_healthy(0, 3);
  doorbell();
  collect_errors();

  check_eq(u_mem.error_beats_sent - errors_before, armed, {what, ": error beats sent"});
  check(count_events(AxiEventAr, failed.pilot_addr, pilot_end(failed)) >= (first_beats ? 2 : 1), {
        what, ": pilot bursts"});
  failed_at = job_last_response(failed, 1'b0);
  check_admission(failed_at, failed.pos, what);
  check_error_irq(1'b1, what);
  check_counters(3, 1, 1, 0, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
endtask

task test_burst_pilot_errors();
  logic [63:0] last;
  error_setup();
  last = 64'h1 << ((slot_m[0] + 3) / 4 - 1);
  check(slot_m[0] >= 32, "slot 0 too short for a multi-beat pilot read");
  for (int round = 0; round < 2; round++) begin
    logic [1:0] resp;
    resp = round == 0 ? RespSlverr : RespDecerr;
    pilot_burst_case(64'h1, resp, 0, "the first beat");
    pilot_burst_case(64'h80, resp, 0, "a middle beat");
    pilot_burst_case(last, resp, 0, "the last beat");
  end
  pilot_burst_case(64'h4206, RespSlverr, 0, "four beats");
  pilot_burst_case(64'h1, RespDecerr, 6, "the first beat");
  pilot_burst_case(last, RespSlverr, 6, "the last beat");
  pilot_burst_case(64'h60 | last, RespDecerr, 6, "beats either side of the page and the last");
  $display("burst_pilot_errors: worst admission %0d cycles after the last response",
           worst_admission);
  drain_check();
endtask

// DICTIONARY LOADS
localparam int unsigned BurstLoadM = 16;
localparam int unsigned BurstLoadN = 128;
localparam int unsigned BurstLoadBeats = BurstLoadM * BurstLoadN / 4;

typedef struct {
  int unsigned burst;
  int          beat;   // -1 for the last beat of the burst
  logic [1:0]  resp;
} load_error_t;

// Cycles of the load's AR and last R beat, burst by burst in issue order.
task load_bursts(output longint unsigned ar_at[$], output longint unsigned last_at[$]);
  ar_at.delete();
  last_at.delete();
  foreach (u_mem.events[i]) begin
    if (u_mem.events[i].kind == AxiEventAr && u_mem.events[i].id == AxiIdLoad) begin
      ar_at.push_back(u_mem.events[i].cycle);
      last_at.push_back(0);
      for (int j = i + 1; j < u_mem.events.size(); j++) begin
        if (u_mem.events[j].kind == AxiEventRLast && u_mem.events[j].id == AxiIdLoad &&
            u_mem.events[j].addr == u_mem.events[i].addr) begin
          last_at[$] = u_mem.events[j].cycle;
          break;
        end
      end
    end
  end
endtask

// Polls LOAD_STATUS back to back, so the end is seen within a few cycles. CNT_AXI_ERRORS
// must not move before the load's last beat.
task wait_load_end(output logic [31:0] status, output int unsigned beats_at_end,
                   input int unsigned beats_before, input string what);
  logic [31:0] axi_errors;
  longint unsigned start = cycle;
  do begin
    u_apb.peek(RegCntAxiErrors, axi_errors);
    if (axi_errors != counter_start[4] && u_mem.id_beats[AxiIdLoad] - beats_before < BurstLoadBeats)
      fail($sformatf(
           "%s: CNT_AXI_ERRORS rose with %0d of %0d load beats read",
           what,
           u_mem.id_beats[AxiIdLoad] - beats_before,
           BurstLoadBeats
           ));
    u_apb.peek(RegLoadStatus, status);
    beats_at_end = u_mem.id_beats[AxiIdLoad] - beats_before;
    if (cycle - start > 400_000) begin
      fail("dictionary load never finished");
      return;
    end
  end while (status[3:0] == LoadBusy);
endtask

// A load of slot 1 whose bursts get the listed beat errors while jobs run on slot 0. With
// `last_of_load` the final beat of the whole load errs too. `overlap` names a burst that
// must still be outstanding when the next one is issued.
task load_burst_case(load_error_t errors[$], bit last_of_load, int overlap, string where);
  logic [31:0] words[];
  logic [31:0] pilots[];
  logic [31:0] status;
  logic [31:0] dict_id;
  longint unsigned src;
  longint unsigned ar_at[$];
  longint unsigned last_at[$];
  int unsigned jobs_before;
  int unsigned beats_before;
  int unsigned errors_before;
  int unsigned beats_at_end;
  int unsigned armed;
  string what;
  what = $sformatf("load read errors on %s", where);
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  jobs_before   = submitted;
  beats_before  = u_mem.id_beats[AxiIdLoad];
  errors_before = u_mem.error_beats_sent;
  make_dictionary(BurstLoadM, BurstLoadN, words);
  src = DictBase + DictStride * 14;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);
  armed = 0;
  foreach (errors[i]) begin
    u_mem.add_beat_error(AxiIdLoad, errors[i].burst, errors[i].beat, errors[i].resp);
    armed++;
  end
  if (last_of_load) begin
    u_mem.add_error_range(src + BurstLoadBeats * 16 - 16, src + BurstLoadBeats * 16 - 1, RespDecerr,
                          1'b1, 1'b0, 1);
    armed++;
  end
  dict_id = $urandom;

  submit_healthy(0, 4);
  submit_healthy(0, 2);
  doorbell();
  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {16'(BurstLoadN), 16'(BurstLoadM)});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, crc_of_words(words));
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (1 << 8));
  slot_state[1] = SlotLoading;
  submit_healthy(0, 3);
  doorbell();
  wait_load_end(status, beats_at_end, beats_before, what);
  check_eq(status, LoadReadError | (1 << 8), {what, ": LOAD_STATUS"});
  check_eq(beats_at_end, BurstLoadBeats, {what, ": load beats read when the load ended"});
  check_eq(u_mem.error_beats_sent - errors_before, armed, {what, ": error beats sent"});
  check_eq(u_mem.beat_errors_placed(), errors.size(), {what, ": beat errors placed"});
  slot_state[1] = SlotFailed;
  check_slot_registers(1);
  check_slot_registers(0);
  u_apb.read_check(RegIrqStatus, IrqLoadDone, IrqLoadDone, {what, ": IRQ_STATUS.LOAD_DONE"});
  u_apb.write(RegIrqStatus, IrqLoadDone);

  if (overlap >= 0) begin
    load_bursts(ar_at, last_at);
    if (ar_at.size() > overlap + 1)
      check(ar_at[overlap+1] < last_at[overlap], $sformatf(
            "%s: burst %0d was issued only after burst %0d ended", what, overlap + 1, overlap));
    else fail($sformatf("%s: only %0d load bursts", what, ar_at.size()));
  end

  // slot 1 refuses jobs, slot 0 keeps serving
  pilots = new[BurstLoadM];
  foreach (pilots[i]) pilots[i] = $urandom;
  submit_job(1, 2, 32'h0, pilots);
  jobs[$].log_source = ErrSrcDescCheck;
  submit_healthy(0, 2);
  doorbell();
  collect_errors();
  expect_dictionary_log(ErrSrcLoadRead, LoadReadError, dict_id, 1, what);
  check_error_irq(1'b1, what);
  check_counters(submitted - jobs_before, 1, 1, 0, 0, 0, 1, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  u_mem.clear_beat_errors();
endtask

task test_burst_load_errors();
  error_setup();
  u_mem.configure(30, 60, 10);
  load_burst_case('{'{0, 0, RespSlverr}}, 1'b0, -1, "the first beat of the load");
  load_burst_case('{'{2, 0, RespDecerr}}, 1'b0, -1, "the first beat of burst 2");
  load_burst_case('{'{1, 31, RespSlverr}}, 1'b0, -1, "a middle beat of burst 1");
  load_burst_case('{'{4, 31, RespDecerr}}, 1'b0, -1, "a middle beat of burst 4");
  load_burst_case('{'{2, -1, RespSlverr}}, 1'b0, -1, "the last beat of burst 2");
  load_burst_case('{}, 1'b1, -1, "the last beat of the load");
  load_burst_case(
      '{'{3, 0, RespSlverr}, '{3, 5, RespDecerr}, '{3, 40, RespSlverr}, '{3, -1, RespDecerr}}, 1'b0,
      -1, "four beats of burst 3");
  load_burst_case('{'{0, 10, RespDecerr}, '{1, 10, RespSlverr}}, 1'b0, 0,
                  "both outstanding bursts");
  // The first two bursts are issued together, before either has data.
  load_burst_case('{'{0, 20, RespSlverr}}, 1'b0, 0, "burst 0, burst 1 outstanding and clean");
  load_burst_case('{'{1, 20, RespDecerr}}, 1'b0, 0, "burst 1, burst 0 outstanding and clean");
  load_random_dictionary(1, 16, Cfg.lanes);
  submit_healthy(1, 2);
  submit_healthy(0, 2);
  doorbell();
  collect_errors();
  drain_check();
endtask

// RESULT AND COMPLETION WRITES
int unsigned result_k;  // support of the jobs whose result write fails

// The support beats that were not made to fail must hold the model's values.
task check_result_beats(job_t job, logic [63:0] failed_beats, string what);
  logic [127:0] beat;
  for (int unsigned i = 0; i < job.support && i < MaxK; i++) begin
    if (failed_beats[1+i]) continue;
    beat = u_mem.read128(job.result_addr + 16 * longint'(1 + i));
    check_eq(beat[31:0], job.atoms[i], $sformatf("%s: atom %0d", what, i));
    check_eq(beat[63:32], job.coef_re[i], $sformatf("%s: coefficient %0d real", what, i));
    check_eq(beat[95:64], job.coef_im[i], $sformatf("%s: coefficient %0d imaginary", what, i));
  end
endtask

// Marks the newest job's result write to fail and returns its beats of `mask`. Picks
// beats among the 1 + S beats the model expects, so the write is multi-beat.
function logic [63:0] fail_result(logic [63:0] mask, logic [1:0] resp, string what);
  logic [63:0] beats;
  int unsigned total;
  total = 1 + jobs[$].support;
  check(total >= 4, $sformatf("%s: result write of %0d beats only", what, total));
  beats = mask & ((64'h1 << total) - 1);
  void'(arm_beats(jobs[$].result_addr, total, beats, resp, 1'b1));
  jobs[$].status = StatusResultWriteErr;
  jobs[$].log_source = ErrSrcResultWrite;
  // checked below, beat by beat
  jobs[$].result_in_range = 1'b0;
  return beats;
endfunction

task result_burst_case(int unsigned result_first, logic [1:0] resp, string where);
  logic [31:0] pilots[];
  logic [63:0] beats;
  job_t failed;
  longint unsigned failed_at;
  string what;
  what = $sformatf("%s on %s of a result write", resp_name(resp), where);
  $display("case: %s", what);
  snap_counters();
  u_mem.clear_events();
  make_pilots(0, 4, 0.6, 0.02, pilots);
  submit_placed(0, result_k, 0, result_first, pilots);
  case (where)
    "a middle beat": beats = 64'h1 << ((1 + jobs[$].support) / 2);
    "the last beat": beats = 64'h1 << jobs[$].support;
    default:
    beats = 64'h1 | (64'h1 << (result_first - 1)) | (64'h1 << result_first) |
        (64'h1 << jobs[$].support);
  endcase
  beats  = fail_result(beats, resp, what);
  failed = jobs[$];
  submit_healthy(1, 2);
  submit_healthy(0, 3);
  doorbell();
  collect_errors();

  if (result_first != 0)
    check(count_events(AxiEventAw, failed.result_addr, result_end(failed)) >= 2, {
          what, ": result bursts"});
  check_result_beats(failed, beats, what);
  failed_at = job_last_response(failed, 1'b0);
  check_admission(failed_at, failed.pos, what);
  check_error_irq(1'b1, what);
  check_counters(3, 1, 1, 0, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
endtask

// A short job's completion entry gets its error response late, after the next job's result
// is final. The delay is measured on an identical clean pair first. The engine may hold that
// result write until the response, since a job waits for its turn to write its result.
task completion_overlap_case(logic [1:0] resp);
  logic [31:0] pilots_a[];
  logic [31:0] pilots_b[];
  job_t first;
  job_t second;
  longint unsigned entry_aw;
  longint unsigned entry_b;
  longint unsigned result_aw;
  longint unsigned span;
  string what;
  what = $sformatf("%s on a completion write during the next result write", resp_name(resp));
  $display("case: %s", what);
  make_pilots(1, 2, 0.6, 0.02, pilots_a);
  make_pilots(0, 4, 0.6, 0.02, pilots_b);

  // clean pair
  u_mem.clear_events();
  submit_job(1, 2, 32'h0, pilots_a);
  first = jobs[$];
  submit_job(0, 6, 32'h0, pilots_b);
  second = jobs[$];
  doorbell();
  collect_errors();
  entry_aw = first_event(AxiEventAw, cq_entry(first.pos), cq_entry(first.pos) + 15);
  result_aw = first_event(AxiEventAw, second.result_addr, result_end(second));
  span = result_aw > entry_aw ? result_aw - entry_aw : 0;
  $display("%s: next result write %0d cycles after the completion write", what, span);

  // the same pair with the completion response held back past the next result write
  snap_counters();
  u_mem.clear_events();
  submit_job(1, 2, 32'h0, pilots_a);
  first = jobs[$];
  jobs[$].cq_error = 1'b1;
  u_mem.add_error_range(cq_entry(first.pos), cq_entry(first.pos) + 15, resp, 1'b0, 1'b1, 1);
  u_mem.add_delay_range(cq_entry(first.pos), cq_entry(first.pos) + 15, span + 200, 1'b0, 1'b1);
  submit_job(0, 6, 32'h0, pilots_b);
  second = jobs[$];
  submit_healthy(1, 3);
  doorbell();
  collect_errors();

  entry_aw  = first_event(AxiEventAw, cq_entry(first.pos), cq_entry(first.pos) + 15);
  entry_b   = first_event(AxiEventB, cq_entry(first.pos), cq_entry(first.pos) + 15);
  result_aw = first_event(AxiEventAw, second.result_addr, result_end(second));
  if (result_aw < entry_b) $display("%s: next result written during the completion write", what);
  else $display("%s: next result write held until the completion response", what);
  $display("%s: completion AW %0d, its B %0d, next result AW %0d", what, entry_aw, entry_b,
           result_aw);
  check(entry_b > entry_aw + span, {what, ": completion response not held past the next result"});
  check_admission(job_last_response(first, 1'b1), first.pos, what);
  check_error_irq(1'b1, what);
  check_counters(3, 0, 1, 0, 0, 0, 0, 1, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();
endtask

// The running job's result write fails while the pilot read of the prefetched job, held
// back until then, fails too.
task prefetch_pilot_case(logic [1:0] resp);
  logic [31:0] pilots_r[];
  logic [31:0] pilots_p[];
  logic [63:0] beats;
  job_t running;
  job_t prefetched;
  longint unsigned pilot_ar;
  longint unsigned pilot_last;
  longint unsigned result_aw;
  longint unsigned result_b;
  longint unsigned span;
  longint unsigned failed_at;
  int unsigned errors_before;
  int unsigned armed;
  string what;
  what =
      $sformatf("%s on a prefetched pilot read and on the running result write", resp_name(resp));
  $display("case: %s", what);
  make_pilots(0, 4, 0.6, 0.02, pilots_r);
  make_pilots(0, 3, 0.6, 0.02, pilots_p);

  // clean pair
  u_mem.clear_events();
  submit_placed(0, result_k, 0, 0, pilots_r);
  running = jobs[$];
  submit_placed(0, 3, 6, 0, pilots_p);
  prefetched = jobs[$];
  doorbell();
  collect_errors();
  pilot_ar  = first_event(AxiEventAr, prefetched.pilot_addr, pilot_end(prefetched));
  result_aw = first_event(AxiEventAw, running.result_addr, result_end(running));
  check(pilot_ar < result_aw, {what, ": pilots of the second job read only after the first ended"});
  span = result_aw > pilot_ar ? result_aw - pilot_ar : 0;
  $display("%s: result write %0d cycles after the prefetched pilot read", what, span);

  snap_counters();
  u_mem.clear_events();
  errors_before = u_mem.error_beats_sent;
  submit_placed(0, result_k, 0, 0, pilots_r);
  running = jobs[$];
  beats   = fail_result(64'h1 << ((1 + running.support) / 2), resp, what);
  u_mem.add_delay_range(running.result_addr, result_end(running), 600, 1'b0, 1'b1);
  running = jobs[$];
  submit_placed(0, 3, 6, 0, pilots_p);
  prefetched = jobs[$];
  armed = arm_beats(prefetched.pilot_addr, pilot_beats(prefetched), 64'h1008, resp, 1'b0);
  u_mem.add_delay_range(prefetched.pilot_addr, pilot_end(prefetched), span + 100, 1'b1, 1'b0);
  expect_fault(prefetched.pos, StatusPilotReadErr, ErrSrcPilotRead);
  submit_healthy(1, 2);
  doorbell();
  collect_errors();

  result_aw  = first_event(AxiEventAw, running.result_addr, result_end(running));
  result_b   = last_event(AxiEventB, running.result_addr, result_end(running));
  pilot_last = last_event(AxiEventRLast, prefetched.pilot_addr, pilot_end(prefetched));
  $display("%s: result AW %0d, result B %0d, last pilot beat %0d", what, result_aw, result_b,
           pilot_last);
  check(pilot_last > result_aw && pilot_last < result_b, {
        what, ": the pilot errors did not arrive while the result write was open"});
  check_eq(u_mem.error_beats_sent - errors_before, armed, {what, ": pilot error beats sent"});
  check_result_beats(running, beats, what);
  failed_at = pilot_last > result_b ? pilot_last : result_b;
  check_admission(failed_at, prefetched.pos, what);
  check_error_irq(1'b1, what);
  check_counters(3, 2, 2, 0, 0, 0, 0, 0, what);
  expect_job_log_empty(what);
  u_mem.clear_error_ranges();
  u_mem.clear_delay_ranges();
endtask

task test_burst_write_errors();
  error_setup(30, 30, 0);
  result_k = min2(10, Cfg.k_max);
  result_burst_case(0, RespSlverr, "a middle beat");
  result_burst_case(0, RespDecerr, "the last beat");
  result_burst_case(5, RespSlverr, "four beats in two bursts");
  completion_overlap_case(RespSlverr);
  completion_overlap_case(RespDecerr);
  prefetch_pilot_case(RespDecerr);
  prefetch_pilot_case(RespSlverr);
  $display("burst_write_errors: worst admission %0d cycles after the last response",
           worst_admission);
  drain_check();
endtask
