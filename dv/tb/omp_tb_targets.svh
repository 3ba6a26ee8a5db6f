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

// CASE FILES
// Jobs read from dv/tests/cases/ (the binaries run from the repository root). Each job
// carries its pilots and the double-precision support, and crossing jobs also carry the
// true channel and the weighted error energy of the double-precision estimate.
typedef struct {
  string       name;
  int unsigned m;
  int unsigned n;
  int unsigned k;
  logic [31:0] threshold;
  logic [31:0] pivot;
  int unsigned reject;
  logic [31:0] stall;
  logic [31:0] pilots[];
  int unsigned double_support[$];
  int          snr;
  real         weight;
  real         channel_re[];
  real         channel_im[];
  real         double_error;
} case_job_t;

typedef struct {
  int unsigned index;
  longint unsigned result_addr;
} case_pending_t;

string case_dir = "dv/tests/cases";

function int open_case(string name);
  int fd;
  void'($value$plusargs("CASE_DIR=%s", case_dir));
  fd = $fopen({case_dir, "/", name}, "r");
  if (fd == 0) fail($sformatf("cannot open case file %s/%s", case_dir, name));
  return fd;
endfunction

function bit read_case_dictionary(string name, output int unsigned m, output int unsigned n,
                                  ref logic [31:0] words[]);
  int fd;
  string token;
  string line;
  fd = open_case(name);
  if (fd == 0) return 1'b0;
  void'($fgets(line, fd));
  if ($fscanf(fd, "%s %d %d", token, m, n) != 3 || token != "shape") begin
    fail($sformatf("%s: no shape line", name));
    $fclose(fd);
    return 1'b0;
  end
  words = new[m * n];
  foreach (words[i])
  if ($fscanf(fd, "%h", words[i]) != 1) begin
    fail($sformatf("%s: dictionary ends after %0d of %0d words", name, i, m * n));
    $fclose(fd);
    return 1'b0;
  end
  $fclose(fd);
  return 1'b1;
endfunction

// Reads the next job of an open jobs file. Returns 0 at the end of the file.
function bit read_case_job(int fd, string file, output case_job_t job);
  string token;
  string line;
  logic [63:0] bits;
  int unsigned count;
  job.name = "";
  job.pilots.delete();
  job.double_support.delete();
  job.channel_re.delete();
  job.channel_im.delete();
  job.snr = 0;
  job.weight = 0.0;
  job.double_error = 0.0;
  while ($fscanf(fd, "%s", token) == 1) begin
    case (token)
      "job":
      if ($fscanf(fd, "%s %d %d %d %h %h %d %h", job.name, job.m, job.n, job.k, job.threshold,
                  job.pivot, job.reject, job.stall) != 8)
        fail($sformatf("%s: short job line", file));
      "pilots": begin
        job.pilots = new[job.m];
        foreach (job.pilots[i]) void'($fscanf(fd, "%h", job.pilots[i]));
      end
      "double": begin
        void'($fscanf(fd, "%d", count));
        for (int i = 0; i < count; i++) begin
          int unsigned atom;
          void'($fscanf(fd, "%d", atom));
          job.double_support.push_back(atom);
        end
      end
      "snr": void'($fscanf(fd, "%d", job.snr));
      "weight": begin
        void'($fscanf(fd, "%h", bits));
        job.weight = $bitstoreal(bits);
      end
      "channel": begin
        job.channel_re = new[job.m];
        job.channel_im = new[job.m];
        for (int row = 0; row < job.m; row++) begin
          void'($fscanf(fd, "%h", bits));
          job.channel_re[row] = $bitstoreal(bits);
          void'($fscanf(fd, "%h", bits));
          job.channel_im[row] = $bitstoreal(bits);
        end
      end
      "double_error": begin
        void'($fscanf(fd, "%h", bits));
        job.double_error = $bitstoreal(bits);
      end
      "end": begin
        if (job.pilots.size() != job.m) fail($sformatf("%s: job %s has no pilots", file, job.name));
        return 1'b1;
      end
      default: void'($fgets(line, fd));
    endcase
  end
  return 1'b0;
endfunction

// Opens a jobs file and loads its dictionary into the slot.
function int open_case_jobs(string name, output string dict_name);
  int fd;
  string token;
  string line;
  fd = open_case(name);
  if (fd == 0) return 0;
  void'($fgets(line, fd));
  if ($fscanf(fd, "%s %s", token, dict_name) != 2 || token != "dict") begin
    fail($sformatf("%s: no dict line", name));
    $fclose(fd);
    return 0;
  end
  return fd;
endfunction

task load_case_dictionary(int unsigned slot, string name);
  logic [31:0] words[];
  int unsigned m;
  int unsigned n;
  if (read_case_dictionary(name, m, n, words)) load_dictionary(slot, m, n, $urandom, words);
endtask

task submit_case_job(int unsigned slot, case_job_t job, ref case_pending_t pending[$],
                     input int unsigned index);
  logic [8:0][31:0] desc;
  case_pending_t entry;
  if (job.pivot != tune_pivot || job.reject != tune_reject || job.stall != tune_stall) begin
    doorbell();
    collect_all();
    set_tune(job.pivot, job.reject, job.stall);
  end
  desc = make_desc($urandom, job.m, job.n, job.k, slot, slot_id[slot], pilot_buffer(sq_tail),
                   result_buffer(sq_tail), job.threshold);
  submit_desc(desc, job.pilots);
  entry.index = index;
  entry.result_addr = jobs[$].result_addr;
  pending.push_back(entry);
endtask

// Support and atoms as the RTL wrote them to the result buffer.
task read_result_support(longint unsigned addr, output int unsigned atoms[$]);
  logic [127:0] beat;
  atoms.delete();
  beat = u_mem.read128(addr);
  for (int unsigned i = 0; i < beat[55:48] && i < MaxK; i++)
  atoms.push_back(u_mem.read128(addr + 16 * longint'(1 + i))[31:0]);
endtask

function string atom_text(int unsigned atoms[$]);
  string text = "[";
  foreach (atoms[i]) text = {text, i ? " " : "", $sformatf("%0d", atoms[i])};
  return {text, "]"};
endfunction

// SUPPORT IDENTITY
// Noiseless 8-atom jobs on Gaussian dictionaries. The RTL's support must equal the
// double-precision OMP support, as a set, in at least 98 % of the jobs.
localparam int unsigned SupportFiles = 4;
localparam int unsigned SupportBatch = 32;

task test_support();
  int unsigned limit;
  int unsigned total = 0;
  int unsigned same = 0;
  int unsigned same_order = 0;
  case_job_t cases[$];
  case_pending_t pending[$];
  int first_file = 0;
  int last_file = SupportFiles - 1;
  bit shard;
  if (!$value$plusargs("SUPPORT_JOBS=%d", limit)) limit = 16;
  shard = $value$plusargs("SUPPORT_FILE=%d", first_file);
  if (shard) last_file = first_file;
  u_mem.configure(2, 8, 0);
  host_init();
  for (int file = first_file; file <= last_file && total < limit; file++) begin
    string name;
    string dict_name;
    int fd;
    case_job_t job;
    name = $sformatf("support_m128_n512_%0d.jobs", file);
    fd = open_case_jobs(name, dict_name);
    if (fd == 0) break;
    load_case_dictionary(0, dict_name);
    cases.delete();
    while (total + cases.size() < limit && read_case_job(fd, name, job)) cases.push_back(job);
    $fclose(fd);
    if (job.m > Cfg.m_max || job.n > Cfg.n_max || job.k > Cfg.k_max) begin
      fail($sformatf("%s does not fit build %0d", name, BUILD));
      break;
    end

    for (int first = 0; first < cases.size(); first += SupportBatch) begin
      for (int i = first; i < first + SupportBatch && i < cases.size(); i++)
      submit_case_job(0, cases[i], pending, i);
      doorbell();
      collect_all();
      while (pending.size() > 0) begin
        case_pending_t entry;
        int unsigned atoms[$];
        int unsigned rtl_sorted[$];
        int unsigned double_sorted[$];
        entry = pending.pop_front();
        read_result_support(entry.result_addr, atoms);
        rtl_sorted = atoms;
        rtl_sorted.sort();
        double_sorted = cases[entry.index].double_support;
        double_sorted.sort();
        total++;
        if (rtl_sorted == double_sorted) same++;
        else
          $display("support miss: job %s, RTL %s, double %s", cases[entry.index].name,
                   atom_text(atoms), atom_text(cases[entry.index].double_support));
        if (atoms == cases[entry.index].double_support) same_order++;
      end
    end
  end
  check_eq(total, limit, "support jobs run");
  $display("support identity: %0d of %0d jobs (%0.2f %%), %0d in selection order, target 98 %%",
           same, total, 100.0 * same / (total ? total : 1), same_order);
  // A run of one file is a shard of the full set, and make support judges the sum.
  if (!shard)
    check(same * 100 >= total * 98, $sformatf(
        "support identical to double precision in %0d of %0d jobs, below 98 %%", same, total));
  drain_check();
endtask

// LS CROSSING POINT
// Off-grid delay channels over an SNR sweep. The SNR at which the engine's estimate
// error crosses the LS error (the pilots themselves) must lie within 1 dB of the
// crossing of double-precision OMP.
function real crossing_snr(real snr[$], real ls_db[$], real omp_db[$]);
  for (int i = 1; i < snr.size(); i++) begin
    real lower;
    real upper;
    lower = omp_db[i-1] - ls_db[i-1];
    upper = omp_db[i] - ls_db[i];
    if (lower < 0.0 && upper >= 0.0)
      return snr[i-1] + (snr[i] - snr[i-1]) * (-lower) / (upper - lower);
  end
  return -1000.0;
endfunction

task test_crossing();
  string dict_name;
  int fd;
  int unsigned limit;
  case_job_t job;
  case_job_t cases[$];
  case_pending_t pending[$];
  real snrs[$];
  real power[$];
  real ls_error[$];
  real rtl_error[$];
  real double_error[$];
  real ls_db[$];
  real rtl_db[$];
  real double_db[$];
  real rtl_cross;
  real double_cross;

  if (!$value$plusargs("CROSSING_JOBS=%d", limit)) limit = 100_000;
  u_mem.configure(2, 8, 0);
  host_init();
  fd = open_case_jobs("crossing_m64_n256.jobs", dict_name);
  if (fd == 0) return;
  load_case_dictionary(0, dict_name);
  while (cases.size() < limit && read_case_job(fd, "crossing_m64_n256.jobs", job))
    cases.push_back(job);
  $fclose(fd);

  for (int first = 0; first < cases.size(); first += SupportBatch) begin
    for (int i = first; i < first + SupportBatch && i < cases.size(); i++)
    submit_case_job(0, cases[i], pending, i);
    doorbell();
    collect_all();
    while (pending.size() > 0) begin
      case_pending_t entry;
      logic [127:0] beat;
      real est_re[];
      real est_im[];
      real energy;
      int point;
      entry = pending.pop_front();
      job = cases[entry.index];
      if (snrs.size() == 0 || snrs[$] != real'(job.snr)) begin
        snrs.push_back(job.snr);
        power.push_back(0.0);
        ls_error.push_back(0.0);
        rtl_error.push_back(0.0);
        double_error.push_back(0.0);
      end
      point = snrs.size() - 1;

      // engine estimate from the RTL's atoms and binary32 coefficients
      est_re = new[job.m];
      est_im = new[job.m];
      foreach (est_re[row]) begin
        est_re[row] = 0.0;
        est_im[row] = 0.0;
      end
      beat = u_mem.read128(entry.result_addr);
      for (int unsigned i = 0; i < beat[55:48] && i < MaxK; i++) begin
        logic [127:0] atom_beat;
        int unsigned atom;
        real c_re;
        real c_im;
        atom_beat = u_mem.read128(entry.result_addr + 16 * longint'(1 + i));
        atom = atom_beat[31:0];
        c_re = f32_value(atom_beat[63:32]);
        c_im = f32_value(atom_beat[95:64]);
        for (int row = 0; row < job.m; row++) begin
          real d_re;
          real d_im;
          d_re = from_q15(slot_words[0][atom*slot_m[0]+row][15:0]);
          d_im = from_q15(slot_words[0][atom*slot_m[0]+row][31:16]);
          est_re[row] += d_re * c_re - d_im * c_im;
          est_im[row] += d_re * c_im + d_im * c_re;
        end
      end

      // weighted error energies
      for (int row = 0; row < job.m; row++) begin
        real ch_re;
        real ch_im;
        ch_re = job.channel_re[row];
        ch_im = job.channel_im[row];
        power[point] += (ch_re ** 2 + ch_im ** 2) * job.weight;
        ls_error[point] += ((from_q15(job.pilots[row][15:0]) - ch_re) ** 2 +
                            (from_q15(job.pilots[row][31:16]) - ch_im) ** 2) * job.weight;
        rtl_error[point] += ((est_re[row] - ch_re) ** 2 + (est_im[row] - ch_im) ** 2) * job.weight;
      end
      double_error[point] += job.double_error;
    end
  end

  $display("crossing: %0d jobs, %0d SNR points", cases.size(), snrs.size());
  $display("   SNR dB    LS dB   RTL dB  double dB");
  foreach (snrs[i]) begin
    ls_db.push_back(10.0 * $log10(ls_error[i] / power[i]));
    rtl_db.push_back(10.0 * $log10(rtl_error[i] / power[i]));
    double_db.push_back(10.0 * $log10(double_error[i] / power[i]));
    $display("  %7.1f %8.2f %8.2f %9.2f", snrs[i], ls_db[i], rtl_db[i], double_db[i]);
  end
  rtl_cross = crossing_snr(snrs, ls_db, rtl_db);
  double_cross = crossing_snr(snrs, ls_db, double_db);
  $display("LS crossing: RTL %0.2f dB, double %0.2f dB, difference %0.2f dB, target within 1 dB",
           rtl_cross, double_cross, rtl_cross - double_cross);
  check(rtl_cross > -1000.0 && double_cross > -1000.0, "no LS crossing inside the SNR sweep");
  check(rtl_cross - double_cross <= 1.0 && double_cross - rtl_cross <= 1.0, $sformatf(
        "LS crossing of the RTL %0.2f dB is more than 1 dB from double precision %0.2f dB",
        rtl_cross, double_cross));
  drain_check();
endtask

// STOPS AT THE EDGES
// Every atom masked: the search finds no atom left once every column was taken or
// rejected, over several lane groups and with two clusters. E(0) at or below the
// threshold on a slot of several lane groups, with a stall ratio set.
task test_corner_stops();
  logic [31:0] pilots[];
  logic [31:0] value;
  logic [31:0] words[];
  real are[];
  real aim[];
  real bre[];
  real bim[];
  real pre[];
  real pim[];
  bit rose;
  int unsigned n;
  int unsigned rejects;
  u_mem.configure(2, 20, 10);
  host_init();
  rejects = 0;

  // one column repeated over more than one lane group
  n = Cfg.lanes + 3;
  clustered_slot(0, 8, n, 0.0);
  set_tune(32'h3A80_0000, 255, 32'h0);
  make_pilots(0, 1, 0.5, 0.1, pilots);
  submit_job(0, 2, 32'h0, pilots);
  intend($sformatf("%0d identical columns, K 2", n), StopPivotLimit, 1, n + 1, n - 1);
  rejects += jobs[$].rejects;
  run_batch();

  // two orthogonal clusters of three
  unit_vector(16, 0, 16, are, aim);
  unit_vector(16, 0, 16, bre, bim);
  orthogonalize(bre, bim, are, aim);
  words = new[16 * 6];
  for (int col = 0; col < 3; col++) begin
    put_column(16, 2 * col, 1.0, are, aim, words);
    put_column(16, 2 * col + 1, 1.0, bre, bim, words);
  end
  load_dictionary(1, 16, 6, $urandom, words);
  pilots = new[16];
  foreach (pilots[row])
  pilots[row] = {
    q15(0.6 * aim[row] + 0.35 * bim[row] + 0.03 * rand_gauss()),
    q15(0.6 * are[row] + 0.35 * bre[row] + 0.03 * rand_gauss())
  };
  submit_job(1, 5, 32'h0, pilots);
  intend("two clusters of three, K 5", StopPivotLimit, 2, 7, 4);
  rejects += jobs[$].rejects;

  // reject limit at and one below the rejections that mask the last atom
  set_tune(32'h3A80_0000, 4, 32'h0);
  submit_job(1, 5, 32'h0, pilots);
  intend("two clusters of three, REJECT_LIMIT 4", StopPivotLimit, 2, 7, 4);
  rejects += jobs[$].rejects;
  run_batch();
  set_tune(32'h3A80_0000, 3, 32'h0);
  submit_job(1, 5, 32'h0, pilots);
  intend("two clusters of three, REJECT_LIMIT 3", StopPivotLimit, 2, -1, 4);
  rejects += jobs[$].rejects;
  run_batch();

  // E(0) at or below the threshold over several lane groups, stall ratio 0.5
  n = 2 * Cfg.lanes + 5;
  set_tune(32'h3A80_0000, 4, 32'h3F00_0000);
  load_random_dictionary(0, 16, n);
  make_pilots(0, 3, 1.0, 0.01, pilots);
  submit_job(0, min2(16, Cfg.k_max), f32_bits(pilot_energy(pilots) * 1.000001), pilots);
  intend("E(0) just below the threshold, full-scale pilots", StopEnergy, 0, 0, 0);
  make_pilots(0, 1, 0.001, 0.0, pilots);
  submit_job(0, 1, f32_bits(pilot_energy(pilots) * 1.5), pilots);
  intend("E(0) of tiny pilots below the threshold, K 1", StopEnergy, 0, 0, 0);
  make_pilots(0, 3, 1.0, 0.01, pilots);
  submit_job(0, min2(16, Cfg.k_max), f32_bits(pilot_energy(pilots) * 0.999), pilots);
  check(jobs[$].iterations > 0, "model stopped a job with the threshold below E(0)");
  run_batch();

  // energy raised by rounding, K 1
  // Pilots orthogonal to both columns leave the update only rounding to remove, and that
  // rounding raises the energy in about one job of four, so jobs go in until one does.
  unit_vector(16, 0, 16, are, aim);
  unit_vector(16, 0, 16, bre, bim);
  words = new[16 * 2];
  put_column(16, 0, 1.0, are, aim, words);
  put_column(16, 1, 1.0, bre, bim, words);
  load_dictionary(1, 16, 2, $urandom, words);
  orthogonalize(bre, bim, are, aim);
  set_tune(32'h3A80_0000, 4, 32'h0);
  rose = 0;
  for (int attempt = 0; attempt < 32 && !rose; attempt++) begin
    unit_vector(16, 0, 16, pre, pim);
    orthogonalize(pre, pim, are, aim);
    orthogonalize(pre, pim, bre, bim);
    pilots = new[16];
    foreach (pilots[row]) pilots[row] = {q15(pim[row]), q15(pre[row])};
    submit_job(1, 1, 32'h0, pilots);
    rejects += jobs[$].rejects;
    rose = jobs[$].stop == StopStalled && jobs[$].support == 0 && jobs[$].iterations == 1;
  end
  check(rose, "model raised the energy of none of the orthogonal-pilot jobs");
  run_batch();
  u_apb.read(RegCntPivotRejects, value);
  check_eq(value, rejects, "CNT_PIVOT_REJECTS after the masked jobs");
  drain_check();
endtask

// K AGAINST M AND N
// Descriptors that match a loaded slot in everything but K, so only the K check fails.
task test_k_limits();
  logic [31:0] pilots[];
  logic [8:0][31:0] desc;
  u_mem.configure(2, 20, 10);
  host_init();
  load_random_dictionary(0, 6, 40);
  load_random_dictionary(1, 40, 5);

  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 6, 32'h0, pilots);
  intend_status("K equal to M", StatusOk);
  desc = make_desc($urandom, 6, 40, 7, 0, slot_id[0], pilot_buffer(sq_tail),
                   result_buffer(sq_tail), 32'h0);
  submit_case(desc, StatusDescInvalid, "K = M + 1, slot shape matches");
  make_pilots(1, 2, 0.5, 0.0, pilots);
  submit_job(1, 5, 32'h0, pilots);
  intend_status("K equal to N", StatusOk);
  desc = make_desc($urandom, 40, 5, 6, 1, slot_id[1], pilot_buffer(sq_tail),
                   result_buffer(sq_tail), 32'h0);
  submit_case(desc, StatusDescInvalid, "K = N + 1, slot shape matches");
  desc = make_desc($urandom, 40, 5, 41, 1, slot_id[1], pilot_buffer(sq_tail),
                   result_buffer(sq_tail), 32'h0);
  submit_case(desc, StatusDescInvalid, "K 41, above M and N");
  desc = make_desc($urandom, 6, 40, 255, 0, slot_id[0], pilot_buffer(sq_tail),
                   result_buffer(sq_tail), 32'h0);
  submit_case(desc, StatusDescInvalid, "K 255");
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  intend_status("good job after the refused ones", StatusOk);
  run_batch();
  drain_check();
endtask
