// APB DOORBELL TRAFFIC
// Checks every completion up to CQ_TAIL without writing any register, so the caller
// decides which write follows which.
task collect_quiet(int unsigned left);
  longint unsigned start = cycle;
  logic [31:0] tail;
  while (submitted - completed > left) begin
    u_apb.peek(RegCqTail, tail);
    tail = tail & 32'h1FF;
    while (cq_head != tail && jobs.size() > 0) begin
      job_t job;
      job = jobs.pop_front();
      check_completion(u_mem.read128(CqBase + longint'(cq_head % RingEntries) * CompletionBytes),
                       job);
      if (job.status == StatusOk) completions_ok++;
      else completions_error++;
      cq_head = (cq_head + 1) % 512;
      completed++;
    end
    if (cq_head != tail) begin
      fail($sformatf("CQ_TAIL %0d ahead of every submitted job (CQ_HEAD %0d)", tail, cq_head));
      return;
    end
    if (cycle - start > 2_000_000) begin
      fail($sformatf("no completion for 2,000,000 cycles with %0d jobs outstanding",
                     submitted - completed));
      return;
    end
    wait_cycles(PollInterval);
  end
endtask

// Each round rings the doorbell and hands back the previous round's completions in
// consecutive transfers, in both orders, and sometimes moves SQ_TAIL twice in a row.
task test_doorbell();
  int unsigned m;
  int unsigned n;
  int unsigned count;
  int unsigned tail;
  int unsigned paired;
  u_mem.configure(2, 16, 10);
  host_init();
  m = min2(Cfg.m_max, 32);
  n = Cfg.lanes + 5;
  load_random_dictionary(0, m, n);
  for (int round = 0; round < 18; round++) begin
    count = rand_range(1, 3);
    for (int j = 0; j < count; j++) submit_random_job(0);
    paired = u_apb.back_to_back;
    case (round % 3)
      0: begin
        doorbell();
        u_apb.write(RegCqHead, cq_head);
      end
      1: begin
        u_apb.write(RegCqHead, cq_head);
        doorbell();
      end
      default: begin
        tail = (sq_tail + 511) % 512;
        u_apb.write(RegSqTail, tail);
        doorbell();
        u_apb.write(RegCqHead, cq_head);
      end
    endcase
    if (u_apb.gap_max == 0)
      check(u_apb.back_to_back >= paired + (round % 3 == 2 ? 2 : 1), $sformatf(
            "round %0d: doorbell and CQ_HEAD writes were not back to back", round));
    u_apb.read_check(RegCqHead, cq_head, 32'h1FF, "CQ_HEAD right after its write");
    u_apb.read_check(RegSqTail, sq_tail, 32'h1FF, "SQ_TAIL right after the doorbell");
    collect_quiet(rand_range(0, 1));
  end
  collect_quiet(0);
  u_apb.write(RegCqHead, cq_head);
  u_apb.write(RegIrqStatus, IrqCompletion);
  drain_check();
endtask
