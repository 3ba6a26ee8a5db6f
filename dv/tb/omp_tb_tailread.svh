// SQ_TAIL BEHIND AN OPEN DESCRIPTOR READ
// Each round uses a fresh lap of the ring: ten one-atom jobs, then twenty descriptors of M = 0
// that must never be read. The read of the sixth entry is held, and SQ_TAIL is written back to
// that entry once, on a chosen cycle around the start or the end of that read.
localparam int unsigned TailJobs = 10;
localparam int unsigned TailDead = 20;  // entries of M = 0 behind the jobs
localparam int unsigned TailHeld = 5;  // entry whose read is held
localparam int unsigned TailHold = 200;  // cycles before its first beat

// A job read is issued up to 4 cycles before its ARVALID rises, so a write whose setup cycle
// comes that close before the AR handshake may get either answer. In this test the writes are
// refused from 4 cycles before on.
localparam int TailEarly = 4;

localparam int TailStartLow = -16;
localparam int TailStartHigh = 20;
localparam int TailEndLow = -4;
localparam int TailEndHigh = 10;

longint tail_ar_delay;  // doorbell setup to the held entry's AR, 0 until measured
longint tail_end_delay;  // held entry's AR to its last beat, 0 until measured
longint tail_first_refused;  // lowest offset from the AR that was refused
longint tail_last_accepted;  // highest offset from the AR that was accepted
longint tail_head_moved;  // lowest read offset from the last beat that saw the head past it
longint tail_head_stayed;  // highest read offset from the last beat that saw the head on it
bit tail_start_seen[int];
bit tail_end_seen[int];

// An APB access whose setup cycle is returned in the memory's cycle count, the count that
// the AXI events carry. The answer is returned, not judged.
task tail_access(logic [31:0] addr, bit write, logic [31:0] wdata, output longint setup,
                 output logic [31:0] rdata, output logic slverr);
  bit timed_out;
  fork
    u_apb.transfer(addr, write, wdata, write ? 4'hF : 4'h0, rdata, slverr, timed_out);
    begin
      @(negedge clk);
      while (!(apb_req.psel && !apb_req.penable)) @(negedge clk);
      setup = longint'(u_mem.cycle) + 1;
    end
  join
  if (timed_out) fail($sformatf("APB access 0x%03h: PREADY never rose", addr));
endtask

function void write_dead_entry(int unsigned pos);
  logic [8:0][31:0] desc;
  desc = make_desc($urandom, 0, slot_n[0], 1, 0, slot_id[0], pilot_buffer(pos), result_buffer(pos),
                   32'h0);
  for (int w = 0; w < DescBytes / 4; w++)
  u_mem.write32(sq_entry(pos) + longint'(w) * 4, w < 9 ? desc[w] : 32'h0);
endfunction

function int unsigned ar_count(int unsigned pos);
  int unsigned count = 0;
  foreach (u_mem.events[i]) if (event_in(i, AxiEventAr, sq_entry(pos), sq_entry(pos))) count++;
  return count;
endfunction

function int unsigned ring_ahead(logic [31:0] to, logic [31:0] from);
  return (to - from) & 32'h1FF;
endfunction

task tail_round(bit at_end, int offset);
  int unsigned base;
  int unsigned held_pos;
  int unsigned full_tail;
  longint unsigned held;
  logic [31:0] pilots[];
  logic [31:0] data;
  logic [31:0] head;
  logic [31:0] tail;
  logic slverr;
  logic head_slverr;
  longint unsigned issued;
  longint rung;
  longint setup;
  longint head_setup;
  longint target;
  longint held_ar;
  longint held_last;
  longint seen_offset;
  string mark;
  string what;

  base = sq_tail;
  held_pos = (base + TailHeld) % 512;
  full_tail = (base + TailJobs) % 512;
  held = sq_entry(held_pos);
  mark = at_end ? string'("last beat") : string'("AR handshake");
  what = $sformatf(
      "SQ_TAIL %0d written %0d cycles from the %s of the read of entry %0d",
      held_pos,
      offset,
      mark,
      held_pos
  );

  // fresh lap
  u_mem.clear_events();
  for (int j = 0; j < TailJobs; j++) begin
    make_pilots(0, 1, 0.5, 0.0, pilots);
    submit_job(0, 1, 32'h0, pilots);
  end
  for (int j = 0; j < TailDead; j++) write_dead_entry(base + TailJobs + j);
  u_mem.add_delay_range(held, held + DescBytes - 1, TailHold, 1'b1, 1'b0);
  tail_access(RegSqTail, 1'b1, full_tail, rung, data, slverr);
  check(!slverr, {what, ": doorbell refused"});

  // place the write
  if (!at_end && tail_ar_delay != 0) begin
    target = rung + tail_ar_delay + offset;
  end else begin
    wait_event(AxiEventAr, held, held, issued, what);
    held_ar = longint'(issued);
    if (!at_end && tail_ar_delay == 0) tail_ar_delay = held_ar - rung;
    target = at_end ? held_ar + tail_end_delay + offset : held_ar + offset;
  end
  if (longint'(u_mem.cycle) + 2 > target) begin
    fail($sformatf("%s: cycle %0d already past the placement", what, u_mem.cycle));
    target = longint'(u_mem.cycle) + 2;
  end
  at_cycle(target - 2);
  tail_access(RegSqTail, 1'b1, held_pos, setup, data, slverr);
  if (setup != target) fail($sformatf("%s: setup cycle %0d, placed on %0d", what, setup, target));

  // pointers right after the write
  tail_access(RegSqHead, 1'b0, 0, head_setup, head, head_slverr);
  check(!head_slverr, {what, ": PSLVERR on the SQ_HEAD read"});
  u_apb.read(RegSqTail, tail);
  head = head & 32'h1FF;
  tail = tail & 32'h1FF;
  check_eq(tail, slverr ? full_tail : held_pos, {what, ": SQ_TAIL read back"});
  check(ring_ahead(tail, head) <= RingEntries, $sformatf(
        "%s: SQ_HEAD %0d past SQ_TAIL %0d", what, head, tail));

  // an accepted write stops the fetch at the new tail
  if (!slverr) begin
    wait_until(setup + TailHold + 100);
    for (int j = TailHeld; j < TailJobs + TailDead; j++)
    check(ar_count(base + j) == 0, $sformatf(
          "%s: write accepted, but entry %0d was read", what, (base + j) % 512));
    u_apb.read(RegSqHead, data);
    check_eq(data & 32'h1FF, held_pos, {what, ": SQ_HEAD stopped at the accepted tail"});
    doorbell();
  end

  // every job once, in ring order, and nothing of M = 0
  collect_all();
  u_apb.read_check(RegSqHead, full_tail, 32'h1FF, {what, ", SQ_HEAD at the end of the lap"});
  for (int j = 0; j < TailJobs; j++)
    check_eq(ar_count(base + j), 1, $sformatf("%s: reads of entry %0d", what, (base + j) % 512));
  for (int j = TailJobs; j < TailJobs + TailDead; j++)
    check_eq(ar_count(base + j), 0, $sformatf(
             "%s: reads of entry %0d, whose M is 0", what, (base + j) % 512));

  // the answer against the AR that was seen before the write
  held_ar   = longint'(first_event(AxiEventAr, held, held));
  held_last = longint'(first_event(AxiEventRLast, held, held));
  if (slverr)
    check(held_ar != 0 && setup + TailEarly >= held_ar, $sformatf(
          "%s: PSLVERR with the read of entry %0d not started (AR at %0d, setup at %0d)",
          what,
          held_pos,
          held_ar,
          setup
          ));

  // the offsets that the round met
  if (!at_end) begin
    if (slverr) begin
      seen_offset = setup - held_ar;
      check_eq(held_ar - rung, tail_ar_delay, {what, ": doorbell to AR as in the first round"});
      if (seen_offset < tail_first_refused) tail_first_refused = seen_offset;
    end else begin
      seen_offset = offset;
      if (seen_offset > tail_last_accepted) tail_last_accepted = seen_offset;
    end
    tail_start_seen[int'(seen_offset)] = 1'b1;
    if (tail_end_delay == 0 && held_ar != 0 && held_last > held_ar)
      tail_end_delay = held_last - held_ar;
  end else begin
    seen_offset = setup - held_last;
    tail_end_seen[int'(seen_offset)] = 1'b1;
    check(slverr, {what, ": accepted, though the entry's read had begun"});
    if (head == held_pos) begin
      if (head_setup - held_last > tail_head_stayed) tail_head_stayed = head_setup - held_last;
    end else begin
      check(head_setup > held_last, $sformatf(
            "%s: SQ_HEAD %0d before the last beat of entry %0d", what, head, held_pos));
      if (head_setup - held_last < tail_head_moved) tail_head_moved = head_setup - held_last;
    end
  end
  mark = slverr ? string'("PSLVERR") : string'("accepted");
  $display("%s: %s at offset %0d, SQ_HEAD %0d", what, mark, seen_offset, head);
  u_mem.clear_delay_ranges();
endtask

// COMPLETION SPACE OF AN OPEN DESCRIPTOR READ
// With the read of entry X held and every earlier completion collected, CQ_HEAD is moved back
// so that 256 entries (refused) or 255 entries (accepted) wait before the one in flight. The
// entries that the host still holds must survive that job's completion.
task tail_completion_case();
  logic [127:0] held_entries[RingEntries];
  logic [31:0] pilots[];
  logic [127:0] entry;
  longint unsigned issued;
  int unsigned x;
  job_t job;
  string what;
  x = sq_tail;
  what = $sformatf("CQ_HEAD moved back while entry %0d is read", x);
  for (int i = 0; i < RingEntries; i++) held_entries[i] = u_mem.read128(cq_entry(i));
  u_mem.clear_events();

  make_pilots(0, 1, 0.5, 0.0, pilots);
  submit_job(0, 1, 32'h0, pilots);
  job = jobs[$];
  u_mem.add_delay_range(sq_entry(x), sq_entry(x) + DescBytes - 1, TailHold, 1'b1, 1'b0);
  doorbell();
  wait_event(AxiEventAr, sq_entry(x), sq_entry(x), issued, what);
  at_cycle(issued + 20);
  u_apb.write(RegCqHead, (x + 256) % 512, 1'b1);
  u_apb.read_check(RegCqHead, x, 32'h1FF, {what, ", 256 behind, refused"});
  u_apb.write(RegCqHead, (x + 257) % 512);
  u_apb.read_check(RegCqHead, (x + 257) % 512, 32'h1FF, {what, ", 255 behind, accepted"});
  check(first_event(AxiEventRLast, sq_entry(x), sq_entry(x)) == 0, {
        what, ": read still open after both writes"});

  wait_register(RegCqTail, (x + 1) % 512, 32'h1FF, what);
  void'(jobs.pop_front());
  check_completion(u_mem.read128(cq_entry(x)), job);
  completions_ok += job.status == StatusOk;
  completions_error += job.status != StatusOk;
  completed++;
  for (int i = 0; i < RingEntries; i++) begin
    if (i == x % RingEntries) continue;
    entry = u_mem.read128(cq_entry(i));
    if (entry != held_entries[i])
      fail($sformatf("%s: completion entry %0d overwritten: %032h", what, i, entry));
    else checks_passed++;
  end
  cq_head = (x + 1) % 512;
  u_apb.write(RegIrqStatus, IrqCompletion);
  u_apb.write(RegCqHead, cq_head);

  // with no read open, 256 behind is legal
  u_apb.write(RegCqHead, (cq_head + 256) % 512);
  u_apb.read_check(RegCqHead, (cq_head + 256) % 512, 32'h1FF, "CQ_HEAD 256 behind, no read open");
  u_apb.write(RegCqHead, cq_head);
  u_mem.clear_delay_ranges();
endtask

task test_tail_behind_read();
  u_mem.configure(8, 8, 0);
  u_mem.b_latency_max = 1;
  u_mem.interleave = 1'b0;
  u_mem.keep_events = 1'b1;
  u_apb.set_gaps(0, 0);
  host_init();
  port_monitor();
  load_random_dictionary(0, 4, 6);
  tail_ar_delay = 0;
  tail_end_delay = 0;
  tail_first_refused = TailStartHigh + 1;
  tail_last_accepted = TailStartLow - 1;
  tail_head_moved = TailEndHigh + 3;
  tail_head_stayed = TailEndLow - 1;

  // start of the read, the first round measures the AR
  for (int offset = TailStartHigh; offset >= TailStartLow; offset--) tail_round(1'b0, offset);
  for (int offset = TailStartLow; offset <= TailStartHigh; offset++)
    check(tail_start_seen.exists(offset), $sformatf(
          "no round met offset %0d from the AR handshake", offset));
  $display("start of the read: refused from offset %0d, accepted up to offset %0d",
           tail_first_refused, tail_last_accepted);

  // end of the read
  for (int offset = TailEndLow; offset <= TailEndHigh; offset++) tail_round(1'b1, offset);
  for (int offset = TailEndLow; offset <= TailEndHigh; offset++)
    check(tail_end_seen.exists(offset), $sformatf(
          "no round met offset %0d from the last beat", offset));
  check(tail_head_stayed < tail_head_moved, $sformatf(
        "SQ_HEAD read on the entry %0d cycles after its last beat, past it at %0d",
        tail_head_stayed,
        tail_head_moved
        ));
  check(tail_head_moved + 3 <= TailEndHigh, $sformatf(
        "SQ_HEAD moved %0d cycles after the last beat, too late for the sweep", tail_head_moved));
  $display("end of the read: SQ_HEAD first past the entry %0d cycles after its last beat",
           tail_head_moved);

  tail_completion_case();
  check_descriptor_reads("tail behind read");
  drain_check();
endtask
