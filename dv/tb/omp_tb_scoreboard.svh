// COMPLETION CHECK
function string job_text(job_t job);
  return $sformatf(
      "job %0d (ring %0d, tag 0x%08h, M %0d N %0d K %0d slot %0d thr 0x%08h)",
      job.pos,
      job.pos % 256,
      job.tag,
      job.m,
      job.n,
      job.k,
      job.slot,
      job.desc[8]
  );
endfunction

function bit job_ran(job_t job);
  return job.status == StatusOk;
endfunction

task check_completion(logic [127:0] entry, job_t job);
  string name;
  int unsigned failed_before;
  int unsigned status;
  int unsigned stop;

  name = job_text(job);
  failed_before = checks_failed;
  status = entry[79:72];
  stop = entry[83:80];
`ifndef OMP_NETLIST
  check_q_capture(job, status);
`endif
  check_eq(entry[63:32], next_sequence, {name, ": completion sequence"});
  check_eq(entry[103:96], job.pos % 256, {name, ": completion ring index"});
  check_eq(entry[95], job.pos < 256, {name, ": completion phase"});
  check_eq({entry[94:84], entry[71:64]}, 0, {name, ": completion reserved bits"});
  if (job.status_only) begin
    check_eq(status, job.status, {name, ": completion status"});
    if (job.tag_known) check_eq(entry[31:0], job.tag, {name, ": completion tag"});
    if (job.log_source != 0 && !job.result_unknown && job.result_in_range)
      check_result_untouched(job);
    next_sequence++;
    return;
  end
  check_eq(entry[31:0], job.tag, {name, ": completion tag"});
  if (status != job.status)
    fail($sformatf(
         "%s: completion status expected %s, seen %s",
         name,
         status_name(
             job.status
         ),
         status_name(
             status
         )
         ));
  else checks_passed++;
  if (stop != job.stop)
    fail($sformatf(
         "%s: stop reason expected %s, seen %s", name, stop_name(job.stop), stop_name(stop)));
  else checks_passed++;
  check_eq(entry[111:104], job.support, {name, ": completion support"});
  check_eq(entry[119:112], job.iterations, {name, ": completion iterations"});
  check_eq(entry[127:120], job.rejects, {name, ": completion rejections"});
  if (job.result_error && job.result_in_range) check_result(job, 1'b1);
  else if (job_ran(job) && job.result_in_range) check_result(job);
  else if (job.result_in_range) check_result_untouched(job);
  if (checks_failed != failed_before)
    $display(
        "      %s: expected status %s stop %s support %0d iterations %0d rejects %0d",
        name,
        status_name(
            job.status
        ),
        stop_name(
            job.stop
        ),
        job.support,
        job.iterations,
        job.rejects
    );
  next_sequence++;
endtask

// A failed result write leaves a header that may predate the failure, so only the
// support beats are compared.
task check_result(job_t job, bit skip_header = 1'b0);
  logic [127:0] beat;
  string name;
  name = job_text(job);

  if (!skip_header) begin
    beat = u_mem.read128(job.result_addr);
    check_eq(beat[31:0], job.tag, {name, ": result tag"});
    check_eq(beat[39:32], job.status, {name, ": result status"});
    check_eq(beat[43:40], job.stop, {name, ": result stop reason"});
    check_eq(beat[55:48], job.support, {name, ": result support"});
    check_eq(beat[63:56], job.iterations, {name, ": result iterations"});
    check_eq(beat[95:64], job.energy, {name, ": result final energy"});
    check_eq(beat[103:96], job.rejects, {name, ": result rejections"});
    check_eq({beat[127:104], beat[47:44]}, 0, {name, ": result header reserved bits"});
  end

  for (int unsigned i = 0; i < job.support && i < MaxK; i++) begin
    beat = u_mem.read128(job.result_addr + 16 * longint'(1 + i));
    check_eq(beat[31:0], job.atoms[i], $sformatf("%s: atom %0d", name, i));
    check_eq(beat[63:32], job.coef_re[i], $sformatf("%s: coefficient %0d real", name, i));
    check_eq(beat[95:64], job.coef_im[i], $sformatf("%s: coefficient %0d imaginary", name, i));
    check_eq(beat[127:96], 0, $sformatf("%s: atom %0d reserved bits", name, i));
  end

  // nothing past the support
  beat = u_mem.read128(job.result_addr + 16 * longint'(1 + job.support));
  check(beat == {16{Poison}}, $sformatf(
        "%s: beat %0d past the support was written", name, 1 + job.support));
endtask

task check_result_untouched(job_t job);
  logic [127:0] beat;
  beat = u_mem.read128(job.result_addr);
  check(beat == {16{Poison}}, $sformatf(
        "%s: result buffer written for a job that never ran", job_text(job)));
endtask

// COMPLETION RING
// Reads CQ_TAIL once, checks every new entry in ring order and hands the space back.
task collect_some(output bit progress);
  logic [31:0] tail;
  progress = 1'b0;
  u_apb.peek(RegCqTail, tail);
  tail = tail & 32'h1FF;
  if (((tail - cq_head) & 32'h1FF) > submitted - completed) begin
    fail($sformatf(
         "CQ_TAIL %0d is %0d entries past CQ_HEAD %0d with only %0d jobs outstanding",
         tail,
         (tail - cq_head) & 32'h1FF,
         cq_head,
         submitted - completed
         ));
  end
  while (cq_head != tail) begin
    logic [127:0] entry;
    entry = u_mem.read128(CqBase + longint'(cq_head % RingEntries) * CompletionBytes);
    if (jobs.size() == 0) begin
      fail($sformatf(
           "completion at ring position %0d with no job outstanding: %032h", cq_head, entry));
    end else begin
      job_t job;
      job = jobs.pop_front();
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

// Waits until at most `left` jobs are outstanding.
task collect_until(int unsigned left, longint unsigned stall_limit = 3_000_000);
  bit progress;
  longint unsigned last_progress = cycle;
  while (submitted - completed > left) begin
    collect_some(progress);
    if (progress) last_progress = cycle;
    if (cycle - last_progress > stall_limit) begin
      fail($sformatf(
           "no completion for %0d cycles with %0d jobs outstanding (next: %s)",
           stall_limit,
           submitted - completed,
           job_text(
               jobs[0]
           )
           ));
      finish_test();
    end
  end
endtask

task collect_all();
  collect_until(0);
endtask

// Nothing more may arrive once every submitted entry has its completion.
task drain_check();
  logic [ 31:0] value;
  logic [127:0] entry;
  wait_cycles(2000);
  u_apb.read_check(RegCqTail, cq_head, 32'h1FF, "after the drain");
  u_apb.read_check(RegSqHead, sq_tail, 32'h1FF, "after the drain");
  u_apb.read_check(RegCqSequence, next_sequence, 32'hFFFF_FFFF, "after the drain");
  u_apb.read_check(RegCntJobs, completed, 32'hFFFF_FFFF, "CNT_JOBS after the drain");
  u_apb.read_check(RegStatus, 0, 32'h1, "STATUS.BUSY after the drain");
  entry = u_mem.read128(CqBase + longint'(cq_head % RingEntries) * CompletionBytes);
  check(entry[63:32] != next_sequence, "a completion entry beyond CQ_TAIL was written");
  u_apb.read(RegCntJobErrors, value);
  check_eq(value, completions_error, "CNT_JOB_ERRORS after the drain");
endtask

// TEST END
task finish_test();
`ifndef OMP_NETLIST
  if (port_monitor_on) begin
    check_descriptor_reads("end of test");
    $display("AXI port monitor: at most %0d write bursts outstanding", most_writes_open);
  end
`endif
  $display("AXI: %0d reads, %0d writes, at most %0d reads outstanding", u_mem.reads_issued,
           u_mem.writes_issued, u_mem.most_reads_outstanding);
  $display("APB: %0d transfers, %0d back to back", u_apb.transfers, u_apb.back_to_back);
  $display("jobs: %0d submitted, %0d completed, %0d OK, %0d with an error status", submitted,
           completed, completions_ok, completions_error);
  $display("Q: %0d jobs compared with the model, %0d of them checked against the bound",
           q_jobs_compared, q_jobs_bounded);
  summary();
  if (checks_failed != 0 || checks_passed == 0) $fatal(1, "test failed");
  $finish;
endtask

// Q COLUMNS
// The model's Q and the pilots of every job that runs are kept by ring position, so the
// capture taken at the Q store's write port can be matched and compared at completion.
logic [31:0] model_q[int][];  // column j, element m at j*M + m
int unsigned model_q_columns[int];
logic [31:0] model_pilots[int][];
bit q_bound_job[int];
int unsigned q_jobs_compared;
int unsigned q_jobs_bounded;

function void note_model_job(job_t job, ref logic [31:0] pilots[]);
  int unsigned columns;
  int faults;
  if (job.status != StatusOk) begin
    model_pilots.delete(job.pos);
    return;
  end

  faults = omp_model_invariant_faults();
  for (int i = 0; i < faults && i < 8; i++)
  fail($sformatf("%s: model invariant: %s", job_text(job), omp_model_invariant_text(i)));
  check(faults == 0, $sformatf("%s: model invariants", job_text(job)));

  columns = omp_model_q_columns();
  model_q_columns[job.pos] = columns;
  model_q[job.pos] = new[columns * job.m];
  for (int unsigned j = 0; j < columns; j++)
  for (int unsigned m = 0; m < job.m; m++) model_q[job.pos][j*job.m+m] = omp_model_q_word(j, m);
  model_pilots[job.pos] = new[job.m];
  for (int unsigned m = 0; m < job.m; m++) model_pilots[job.pos][m] = pilots[m];
  q_bound_job[job.pos] = tune_pivot >= 32'h3A80_0000;
endfunction

`ifndef OMP_NETLIST
function bit capture_matches(q_capture capture, job_t job);
  int unsigned differ = 0;
  for (int unsigned m = 0; m < job.m; m++)
  if (!capture.pilots.exists(m) || capture.pilots[m] != model_pilots[job.pos][m]) differ++;
  // one word may carry an injected fault
  return differ == 0 || (differ == 1 && job.m >= 8);
endfunction

function void check_q_capture(job_t job, int unsigned status);
  q_capture capture;
  int found = -1;
  string name;
  if (!model_pilots.exists(job.pos)) return;
  name = job_text(job);

  for (int i = 0; i < captures.size() && i < 4; i++) begin
    if (capture_matches(captures[i], job)) begin
      found = i;
      break;
    end
  end
  if (found < 0) begin
    if (job.status == StatusOk && status == StatusOk)
      fail($sformatf("%s: no job start seen at the pilot buffer", name));
    return;
  end
  capture = captures[found];
  for (int i = 0; i <= found; i++) void'(captures.pop_front());
  if (job.status != StatusOk || status != StatusOk) return;
  compare_q(capture, job, name);
endfunction

function void compare_q(q_capture capture, job_t job, string name);
  int unsigned columns;
  int unsigned seen_columns = 0;
  int unsigned m_count;
  int re[][];
  int im[][];
  columns = model_q_columns[job.pos];
  m_count = job.m;
  foreach (capture.rows[row]) if (row / QFolds + 1 > seen_columns) seen_columns = row / QFolds + 1;
  check_eq(seen_columns, columns, {name, ": Q columns written"});
  if (seen_columns < columns) columns = seen_columns;

  re = new[columns];
  im = new[columns];
  for (int unsigned j = 0; j < columns; j++) begin
    int unsigned differ = 0;
    int unsigned first = 0;
    re[j] = new[m_count];
    im[j] = new[m_count];
    for (int unsigned m = 0; m < m_count; m++) begin
      int unsigned row;
      logic [31:0] word;
      row = j * QFolds + m / Cfg.lanes;
      word = capture.rows.exists(row) ? capture.rows[row][CodeW*(m%Cfg.lanes)+:32] : 32'hDEAD_DEAD;
      re[j][m] = int'($signed(word[15:0]));
      im[j][m] = int'($signed(word[31:16]));
      if (word != model_q[job.pos][j*m_count+m]) begin
        if (differ == 0) first = m;
        differ++;
      end
    end
    if (differ != 0)
      fail($sformatf(
           "%s: Q column %0d differs from the model in %0d entries, first m %0d: 0x%08h, model 0x%08h",
           name,
           j,
           differ,
           first,
           capture.rows.exists(j * QFolds + first / Cfg.lanes) ?
               capture.rows[j*QFolds+first/Cfg.lanes][CodeW*(first%Cfg.lanes)+:32] : 32'hDEAD_DEAD,
           model_q[job.pos][j*m_count+first]
           ));
    else checks_passed++;
  end
  q_jobs_compared++;

  // |q(i)^H q(j) - delta(i,j)| <= 2^-9, in units of 2^-30
  if (!q_bound_job[job.pos]) return;
  for (int unsigned i = 0; i < columns; i++) begin
    for (int unsigned j = i; j < columns; j++) begin
      longint dot_re = 0;
      longint dot_im = 0;
      real dev_re;
      real dev_im;
      for (int unsigned m = 0; m < m_count; m++) begin
        dot_re += longint'(re[i][m]) * re[j][m] + longint'(im[i][m]) * im[j][m];
        dot_im += longint'(re[i][m]) * im[j][m] - longint'(im[i][m]) * re[j][m];
      end
      dev_re = real'(dot_re - (i == j ? 64'sd1 << 30 : 0));
      dev_im = real'(dot_im);
      if (dev_re * dev_re + dev_im * dev_im > 2.0 ** 42)
        fail($sformatf(
             "%s: Q columns %0d and %0d off orthonormal by %g, bound 2^-9",
             name,
             i,
             j,
             $sqrt(
                 dev_re * dev_re + dev_im * dev_im
             ) / 2.0 ** 30
             ));
      else checks_passed++;
    end
  end
  q_jobs_bounded++;
endfunction
`endif
