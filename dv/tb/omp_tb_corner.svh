// CORNER-CASE HELPERS
// Random complex unit vector on rows first to first + count - 1, zero elsewhere.
function void unit_vector(int unsigned m, int unsigned first, int unsigned count, ref real re[],
                          ref real im[]);
  real norm;
  re   = new[m];
  im   = new[m];
  norm = 0.0;
  for (int unsigned row = first; row < first + count && row < m; row++) begin
    re[row] = rand_gauss();
    im[row] = rand_gauss();
    norm += re[row] * re[row] + im[row] * im[row];
  end
  norm = $sqrt(norm);
  for (int unsigned row = first; row < first + count && row < m; row++) begin
    re[row] /= norm;
    im[row] /= norm;
  end
endfunction

// Removes the part of (re, im) along the unit vector (ure, uim) and normalizes the rest.
function void orthogonalize(ref real re[], ref real im[], ref real ure[], ref real uim[]);
  real dot_re;
  real dot_im;
  real norm;
  dot_re = 0.0;
  dot_im = 0.0;
  foreach (re[row]) begin
    dot_re += ure[row] * re[row] + uim[row] * im[row];
    dot_im += ure[row] * im[row] - uim[row] * re[row];
  end
  norm = 0.0;
  foreach (re[row]) begin
    re[row] -= dot_re * ure[row] - dot_im * uim[row];
    im[row] -= dot_re * uim[row] + dot_im * ure[row];
    norm += re[row] * re[row] + im[row] * im[row];
  end
  norm = $sqrt(norm);
  foreach (re[row]) begin
    re[row] /= norm;
    im[row] /= norm;
  end
endfunction

function void put_column(int unsigned m, int unsigned col, real scale, ref real re[], ref real im[],
                         ref logic [31:0] words[]);
  for (int unsigned row = 0; row < m; row++)
  words[col*m+row] = {q15(scale * im[row]), q15(scale * re[row])};
endfunction

// Pilots equal to a real gain times one stored column of the slot.
function void column_pilots(int unsigned slot, int unsigned col, real gain,
                            ref logic [31:0] pilots[]);
  int unsigned m;
  m = slot_m[slot];
  pilots = new[m];
  for (int unsigned row = 0; row < m; row++) begin
    pilots[row] = {
      q15(gain * from_q15(slot_words[slot][col*m+row][31:16])),
      q15(gain * from_q15(slot_words[slot][col*m+row][15:0]))
    };
  end
endfunction

function void zero_pilots(int unsigned m, ref logic [31:0] pilots[]);
  pilots = new[m];
  foreach (pilots[i]) pilots[i] = 32'd0;
endfunction

// Checks that the reference model gives the result a case was built for, so a case
// that no longer reaches its corner is reported instead of passing quietly.
function void intend(string what, int stop, int support = -1, int iterations = -1,
                     int rejects = -1);
  job_t job;
  bit   ok;
  job = jobs[$];
  ok = job.status == StatusOk && (stop < 0 || job.stop == stop) &&
      (support < 0 || job.support == support) && (iterations < 0 || job.iterations == iterations) &&
      (rejects < 0 || job.rejects == rejects);
  if (!ok)
    fail($sformatf(
         "model result of case '%s' is status %s stop %s support %0d iterations %0d rejects %0d",
         what,
         status_name(
             job.status
         ),
         stop_name(
             job.stop
         ),
         job.support,
         job.iterations,
         job.rejects
         ));
  else checks_passed++;
endfunction

function void intend_status(string what, int unsigned status);
  if (jobs[$].status != status)
    fail($sformatf(
         "model check of case '%s' gives %s, the case was written for %s",
         what,
         status_name(
             jobs[$].status
         ),
         status_name(
             status
         )
         ));
  else checks_passed++;
endfunction

task run_batch();
  doorbell();
  collect_all();
endtask

// ZERO PILOTS AND THRESHOLDS AT E(0)
task test_zero_pilots();
  logic [31:0] pilots[];
  logic [31:0] energy0;
  longint unsigned emant;
  int unsigned m;
  u_mem.configure(2, 20, 10);
  host_init();
  m = 32;
  load_random_dictionary(0, m, 64);
  load_random_dictionary(1, 1, 5);

  // all-zero measurements
  zero_pilots(m, pilots);
  submit_job(0, 4, 32'h0, pilots);
  intend("zero pilots, threshold 0", StopEnergy, 0, 0, 0);
  zero_pilots(m, pilots);
  submit_job(0, 4, 32'h8000_0000, pilots);
  intend("zero pilots, threshold -0", StopEnergy, 0, 0, 0);
  zero_pilots(m, pilots);
  submit_job(0, 1, 32'h3F80_0000, pilots);
  intend("zero pilots, threshold 1", StopEnergy, 0, 0, 0);
  zero_pilots(1, pilots);
  submit_job(1, 1, 32'h0, pilots);
  intend("zero pilots, M 1", StopEnergy, 0, 0, 0);
  run_batch();

  // Small pilots keep Emant below 2^24, so E(0) = Emant * 2^-30 is exact in binary32.
  pilots = new[m];
  emant  = 0;
  foreach (pilots[i]) begin
    logic signed [15:0] re;
    logic signed [15:0] im;
    re = 16'(rand_range(0, 400)) - 16'sd200;
    im = 16'(rand_range(0, 400)) - 16'sd200;
    pilots[i] = {im, re};
    emant += longint'(re * re) + longint'(im * im);
  end
  energy0 = f32_bits(real'(emant) / 1073741824.0);
  $display("small pilots: Emant %0d, E(0) 0x%08h", emant, energy0);
  submit_job(0, 4, energy0, pilots);
  intend("threshold equal to E(0)", StopEnergy, 0, 0, 0);
  submit_job(0, 4, energy0 + 1, pilots);
  intend("threshold one ulp above E(0)", StopEnergy, 0, 0, 0);
  submit_job(0, 4, 32'h7F7F_FFFF, pilots);
  intend("largest finite threshold", StopEnergy, 0, 0, 0);
  submit_job(0, 4, energy0 - 1, pilots);
  check(jobs[$].iterations > 0, "model stopped a job with the threshold one ulp below E(0)");
  run_batch();

  // a full-scale job under a threshold at E(0)
  make_pilots(0, 3, 1.0, 0.0, pilots);
  submit_job(0, 4, f32_bits(pilot_energy(pilots) * 1.01), pilots);
  intend("threshold above the E(0) of full-scale pilots", StopEnergy, 0, 0, 0);
  make_pilots(0, 3, 1.0, 0.0, pilots);
  submit_job(0, 4, f32_bits(pilot_energy(pilots) * 0.5), pilots);
  run_batch();
  drain_check();
endtask

// TIED ATOMS
// Two columns carry the same values on disjoint halves of the rows and the pilots repeat
// one vector on both halves, so both correlations are the same integer.
task tied_case(int unsigned slot, int unsigned m, int unsigned n, int unsigned first,
               int unsigned second, int unsigned k);
  logic [31:0] words[];
  logic [31:0] pilots[];
  real re[];
  real im[];
  int unsigned half;
  half = m / 2;
  make_dictionary(m, n, words);
  unit_vector(m, 0, half, re, im);

  // weak random columns so the tied pair wins the first search
  for (int unsigned col = 0; col < n; col++)
    for (int unsigned row = 0; row < m; row++)
      words[col*m+row] = {
        16'($signed(words[col*m+row][31:16]) >>> 3), 16'($signed(words[col*m+row][15:0]) >>> 3)
      };
  for (int unsigned row = 0; row < half; row++) begin
    words[first*m+row] = {q15(im[row]), q15(re[row])};
    words[first*m+half+row] = 32'd0;
    words[second*m+row] = 32'd0;
    words[second*m+half+row] = {q15(im[row]), q15(re[row])};
  end
  load_dictionary(slot, m, n, $urandom, words);

  pilots = new[m];
  foreach (pilots[i]) pilots[i] = 32'd0;
  for (int unsigned row = 0; row < half; row++) begin
    pilots[row] = {q15(0.45 * im[row]), q15(0.45 * re[row])};
    pilots[half+row] = pilots[row];
  end
  submit_job(slot, k, 32'h0, pilots);
  intend($sformatf("tie of atoms %0d and %0d, M %0d N %0d", first, second, m, n), -1);
  check(jobs[$].support >= 1 && jobs[$].atoms[0] == min2(first, second), $sformatf(
        "model did not take the lower atom %0d of an exact tie first", min2(first, second)));
  if (k >= 2 && jobs[$].support >= 2)
    check(jobs[$].atoms[1] == (first < second ? second : first), $sformatf(
          "model did not take the other tied atom %0d second", first < second ? second : first));
endtask

task test_tied_atoms();
  u_mem.configure(2, 20, 10);
  host_init();
  tied_case(0, 16, 40, 9, 4, 2);
  tied_case(1, 16, 40, 4, 9, 3);
  run_batch();

  // one atom in the lane groups, the other in the packed last group
  tied_case(0, 24, Cfg.lanes + 5, Cfg.lanes + 2, 7, 2);
  tied_case(1, 24, Cfg.lanes + 5, 3, Cfg.lanes + 1, 2);
  run_batch();

  // both atoms in the packed last group, and M above LANES
  tied_case(0, min2(Cfg.m_max, Cfg.lanes + 2), 2 * Cfg.lanes + 9, 2 * Cfg.lanes + 8,
            2 * Cfg.lanes + 1, 2);
  tied_case(1, 2, 3, 2, 0, 1);
  run_batch();
  drain_check();
endtask

// DUPLICATE COLUMN
task test_duplicate_column();
  logic [31:0] words[];
  logic [31:0] pilots[];
  real re[];
  real im[];
  int unsigned m;
  int unsigned n;
  u_mem.configure(2, 20, 10);
  host_init();

  // a copy inside a random dictionary
  m = 24;
  n = 40;
  make_dictionary(m, n, words);
  for (int unsigned row = 0; row < m; row++) words[5*m+row] = words[17*m+row];
  load_dictionary(0, m, n, $urandom, words);
  column_pilots(0, 17, 0.8, pilots);
  submit_job(0, 6, 32'h0, pilots);
  intend("pilots on a duplicated column", -1);
  check(jobs[$].support >= 1 && jobs[$].atoms[0] == 5,
        "model did not take the lower copy of a duplicated column first");
  for (int unsigned i = 1; i < jobs[$].support; i++)
    check(jobs[$].atoms[i] != 17, "model accepted both copies of a duplicated column");
  make_pilots(0, 3, 0.7, 0.01, pilots);
  for (int unsigned row = 0; row < m; row++)
    pilots[row] = {
      q15(from_q15(pilots[row][31:16]) * 0.5 + from_q15(words[17*m+row][31:16]) * 0.5),
      q15(from_q15(pilots[row][15:0]) * 0.5 + from_q15(words[17*m+row][15:0]) * 0.5)
    };
  submit_job(0, 8, 32'h0, pilots);
  run_batch();

  // Three atoms {a, a, b} and K = 3, so the last search can only find the copy.
  m = 16;
  n = 3;
  words = new[m * n];
  unit_vector(m, 0, m, re, im);
  put_column(m, 0, 1.0, re, im, words);
  put_column(m, 1, 1.0, re, im, words);
  begin
    real bre[];
    real bim[];
    unit_vector(m, 0, m, bre, bim);
    orthogonalize(bre, bim, re, im);
    put_column(m, 2, 1.0, bre, bim, words);
    load_dictionary(1, m, n, $urandom, words);
    pilots = new[m];
    for (int unsigned row = 0; row < m; row++)
    pilots[row] = {q15(0.4 * im[row] + 0.2 * bim[row]), q15(0.4 * re[row] + 0.2 * bre[row])};
  end
  submit_job(1, 3, 32'h0, pilots);
  intend("pilots on a, b with atoms {a, a, b}, K 3", StopPivotLimit, 2, 4, 1);
  submit_job(1, 2, 32'h0, pilots);
  intend("pilots on a, b with atoms {a, a, b}, K 2", StopKReached, 2, 2, 0);
  run_batch();
  drain_check();
endtask

// SHAPES
task shape_jobs(int unsigned slot, int unsigned count);
  for (int unsigned j = 0; j < count; j++) submit_random_job(slot);
endtask

task test_shapes();
  logic [31:0] pilots[];
  logic [31:0] words[];
  logic [8:0][31:0] desc;
  int unsigned lanes;
  lanes = Cfg.lanes;
  u_mem.configure(2, 20, 10);
  host_init();

  // M = 1
  load_random_dictionary(0, 1, 1);
  make_pilots(0, 1, 0.9, 0.0, pilots);
  submit_job(0, 1, 32'h0, pilots);
  intend("M 1 N 1", -1, 1);
  load_random_dictionary(1, 1, lanes + 37);
  make_pilots(1, 1, 0.9, 0.0, pilots);
  submit_job(1, 1, 32'h0, pilots);
  intend("M 1 N LANES + 37", -1, 1);
  run_batch();

  // M below, at and above LANES, N not a multiple of LANES
  load_random_dictionary(0, lanes - 1, lanes + 3);
  load_random_dictionary(1, lanes, 2 * lanes + 5);
  shape_jobs(0, 3);
  shape_jobs(1, 3);
  run_batch();
  load_random_dictionary(0, min2(lanes + 1, Cfg.m_max), 200);
  load_random_dictionary(1, 7, 3 * lanes - 1);
  shape_jobs(0, 3);
  shape_jobs(1, 3);
  run_batch();

  // M = M_MAX with full-scale pilots and M*N at 131,072
  load_random_dictionary(0, Cfg.m_max, SlotEntries / Cfg.m_max);
  make_pilots(0, 6, 1.0, 0.0, pilots);
  submit_job(0, min2(8, Cfg.k_max), 32'h0, pilots);
  pilots = new[Cfg.m_max];
  foreach (pilots[i]) pilots[i] = 32'h8000_8000;
  submit_job(0, 4, 32'h0, pilots);
  intend("constant pilots at -1 - j", -1);
  foreach (pilots[i]) pilots[i] = i % 2 ? 32'h7FFF_8000 : 32'h8000_7FFF;
  submit_job(0, 4, 32'h0, pilots);
  foreach (pilots[i])
    pilots[i] = {$urandom % 2 ? 16'h7FFF : 16'h8000, $urandom % 2 ? 16'h7FFF : 16'h8000};
  submit_job(0, min2(16, Cfg.k_max), 32'h0, pilots);
  run_batch();

  // K above M, above N and above K_MAX on matching VALID slots
  load_random_dictionary(1, 4, 40);
  make_pilots(1, 2, 0.5, 0.0, pilots);
  submit_job(1, 5, 32'h0, pilots);
  intend_status("K 5 above M 4", StatusDescInvalid);
  submit_job(1, 4, 32'h0, pilots);
  intend("K equal to M", -1);
  load_random_dictionary(0, 40, 4);
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 5, 32'h0, pilots);
  intend_status("K 5 above N 4", StatusDescInvalid);
  submit_job(0, 4, 32'h0, pilots);
  intend("K equal to N", -1);
  run_batch();

  // largest legal K
  load_random_dictionary(0, 64, 256);
  make_pilots(0, Cfg.k_max, 0.8, 0.02, pilots);
  submit_job(0, Cfg.k_max + 1, 32'h0, pilots);
  intend_status("K above K_MAX", StatusDescInvalid);
  submit_job(0, Cfg.k_max, 32'h0, pilots);
  intend("K at K_MAX", -1);
  make_pilots(0, Cfg.k_max, 0.8, 0.0, pilots);
  submit_job(0, Cfg.k_max, 32'h0, pilots);
  load_random_dictionary(1, Cfg.k_max, Cfg.k_max);
  make_pilots(1, Cfg.k_max, 0.8, 0.0, pilots);
  submit_job(1, Cfg.k_max, 32'h0, pilots);
  intend("K = M = N = K_MAX", -1);
  run_batch();
  drain_check();
endtask

// PIVOT LIMIT
// Atoms a, b and c. The vector e is orthogonal to a, and b = a + 0.45 e (normalized) is
// rejected under a pivot threshold of 0.25. Column c lives on the other half of the rows.
// The pilots 0.8 (a + 0.15 e + 0.03 c) make the search take a, then b, then c.
task near_duplicate_slot(int unsigned slot, ref logic [31:0] pilots[]);
  logic [31:0] words[];
  real are[];
  real aim[];
  real ere[];
  real eim[];
  real bre[];
  real bim[];
  real cre[];
  real cim[];
  int unsigned m;
  m = 32;
  words = new[m * 3];
  unit_vector(m, 0, m / 2, are, aim);
  unit_vector(m, 0, m / 2, ere, eim);
  orthogonalize(ere, eim, are, aim);
  unit_vector(m, m / 2, m / 2, cre, cim);
  bre = new[m];
  bim = new[m];
  pilots = new[m];
  foreach (bre[row]) begin
    bre[row] = (are[row] + 0.45 * ere[row]) / $sqrt(1.2025);
    bim[row] = (aim[row] + 0.45 * eim[row]) / $sqrt(1.2025);
    pilots[row] = {
      q15(0.8 * (aim[row] + 0.15 * eim[row] + 0.03 * cim[row])),
      q15(0.8 * (are[row] + 0.15 * ere[row] + 0.03 * cre[row]))
    };
  end
  put_column(m, 0, 1.0, are, aim, words);
  put_column(m, 1, 1.0, bre, bim, words);
  put_column(m, 2, 1.0, cre, cim, words);
  load_dictionary(slot, m, 3, $urandom, words);
endtask

// Every column is a + eps(i) with a small random eps, so only the first pick passes.
task clustered_slot(int unsigned slot, int unsigned m, int unsigned n, real spread);
  logic [31:0] words[];
  real are[];
  real aim[];
  real re[];
  real im[];
  words = new[m * n];
  unit_vector(m, 0, m, are, aim);
  for (int unsigned col = 0; col < n; col++) begin
    unit_vector(m, 0, m, re, im);
    foreach (re[row]) begin
      re[row] = are[row] + spread * re[row];
      im[row] = aim[row] + spread * im[row];
    end
    put_column(m, col, 1.0 / (1.0 + spread), re, im, words);
  end
  load_dictionary(slot, m, n, $urandom, words);
endtask

task test_pivot_limit();
  logic [31:0] pilots[];
  logic [31:0] value;
  int unsigned rejects;
  u_mem.configure(2, 20, 10);
  host_init();
  rejects = 0;

  // one rejection, at and past the limit
  near_duplicate_slot(0, pilots);
  set_tune(32'h3E80_0000, 1, 32'h0);
  submit_job(0, 2, 32'h0, pilots);
  intend("one rejection with REJECT_LIMIT 1", StopKReached, 2, 3, 1);
  rejects += jobs[$].rejects;
  run_batch();
  set_tune(32'h3E80_0000, 0, 32'h0);
  submit_job(0, 2, 32'h0, pilots);
  intend("one rejection with REJECT_LIMIT 0", StopPivotLimit, 1, 2, 1);
  rejects += jobs[$].rejects;
  run_batch();

  // a cluster of near-duplicates under the reset pivot threshold
  clustered_slot(1, 20, 6, 0.01);
  make_pilots(1, 1, 0.3, 0.05, pilots);
  for (int unsigned limit = 0; limit <= 5; limit++) begin
    set_tune(32'h3A80_0000, limit, 32'h0);
    submit_job(1, 6, 32'h0, pilots);
    intend($sformatf("cluster of 6, REJECT_LIMIT %0d", limit), StopPivotLimit, 1, -1,
           limit < 5 ? limit + 1 : 5);
    rejects += jobs[$].rejects;
    run_batch();
  end

  // every atom masked: N small, K = N, identical columns
  clustered_slot(0, 8, 4, 0.0);
  set_tune(32'h3A80_0000, 4, 32'h0);
  make_pilots(0, 1, 0.5, 0.1, pilots);
  submit_job(0, 4, 32'h0, pilots);
  intend("four identical columns, K 4", StopPivotLimit, 1, 5, 3);
  rejects += jobs[$].rejects;
  set_tune(32'h3A80_0000, 255, 32'h0);
  clustered_slot(1, 3, 3, 0.0);
  make_pilots(1, 1, 0.5, 0.2, pilots);
  submit_job(1, 3, 32'h0, pilots);
  intend("three identical columns, M 3, K 3", StopPivotLimit, 1, 4, 2);
  rejects += jobs[$].rejects;
  run_batch();
  u_apb.read(RegCntPivotRejects, value);
  check_eq(value, rejects, "CNT_PIVOT_REJECTS after the pivot-limit jobs");
  drain_check();
endtask
