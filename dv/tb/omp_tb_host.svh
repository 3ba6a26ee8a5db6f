// HOST MEMORY MAP
localparam longint unsigned SqBase = 64'h0000_0001_0000;
localparam longint unsigned CqBase = 64'h0000_0002_0000;
localparam longint unsigned DictBase = 64'h0000_1000_0000;
localparam longint unsigned DictStride = 64'h0000_0100_0000;
localparam longint unsigned PilotBase = 64'h0000_2000_0000;
localparam longint unsigned ResultBase = 64'h0000_0123_0000_0000;  // above 4 GiB on purpose
localparam longint unsigned BufferStride = 64'h2000;
localparam int unsigned ResultBytes = ResultHeaderBytes + MaxK * ResultAtomBytes;
localparam byte unsigned Poison = 8'hA5;
localparam int unsigned PollInterval = 24;

// HOST STATE
int unsigned sq_tail;  // pointers count modulo 512
int unsigned cq_head;
int unsigned submitted;  // since the last reset
int unsigned completed;
int unsigned next_sequence;
int unsigned completions_ok;
int unsigned completions_error;
int unsigned load_count;
longint unsigned last_completion_cycle;
logic [31:0] tune_pivot;
int unsigned tune_reject;
logic [31:0] tune_stall;

// slots as the host believes them to be
omp_slot_state_e slot_state[2];
int unsigned slot_m[2];
int unsigned slot_n[2];
logic [31:0] slot_id[2];
logic [31:0] slot_words[2][];  // column-major, entry (m, n) at n*M + m

typedef struct {
  int unsigned           pos;
  logic [31:0]           tag;
  logic [8:0][31:0]      desc;
  longint unsigned       pilot_addr;
  longint unsigned       result_addr;
  bit                    result_in_range;
  bit                    status_only;      // AXI error jobs: only status and ring fields checked
  bit                    tag_known;        // status-only job whose tag is still checked
  bit                    result_error;     // result write failed, header beat not checked
  bit                    result_unknown;   // killed once its result write had begun
  bit                    cq_error;         // its completion-entry write fails
  int unsigned           log_source;       // error-log source of its first fault, 0 for none
  int unsigned           m;
  int unsigned           n;
  int unsigned           k;
  int unsigned           slot;
  int unsigned           status;
  int unsigned           stop;
  int unsigned           support;
  int unsigned           iterations;
  int unsigned           rejects;
  logic [31:0]           energy;
  logic [MaxK-1:0][15:0] atoms;
  logic [MaxK-1:0][31:0] coef_re;
  logic [MaxK-1:0][31:0] coef_im;
} job_t;

job_t jobs[$];  // submitted and not yet completed

// RESET
localparam int unsigned PowerUpCycles = 16;

// Reset is asserted between edges and released on an edge, so the caller can start an
// APB transfer in the first cycle after the release. Before the first assertion the
// clock runs with reset high long enough for the reset synchronizer to release, so the
// assertion reaches every flop as an edge.
task reset_dut(int unsigned cycles);
  if (!reset_armed) repeat (PowerUpCycles) @(posedge clk);
  @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  if (!reset_armed) $asserton;
  reset_armed = 1'b1;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  sq_tail = 0;
  cq_head = 0;
  submitted = 0;
  completed = 0;
  next_sequence = 1;
  jobs.delete();
  tune_pivot  = 32'h3A80_0000;
  tune_reject = 4;
  tune_stall  = 32'h0;
  for (int s = 0; s < 2; s++) begin
    slot_state[s] = SlotEmpty;
    slot_m[s] = 0;
    slot_n[s] = 0;
    slot_id[s] = 0;
  end
endtask

// The read is posted at the releasing edge, so its setup phase is the first cycle after it.
task reset_with_access(int unsigned cycles, logic [31:0] addr, logic [31:0] expected, string what);
  fork
    reset_dut(cycles);
    begin
      if (!reset_armed) repeat (PowerUpCycles) @(posedge clk);
      @(posedge clk);
      repeat (cycles) @(posedge clk);
      u_apb.read_check(addr, expected, 32'hFFFF_FFFF, what);
    end
  join
endtask

task wait_cycles(int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

// RING SETUP
task host_init(bit enable = 1'b1);
  u_mem.fill(CqBase, CompletionBytes * RingEntries, 8'h00);
  u_apb.write(RegSqBaseLo, SqBase[31:0]);
  u_apb.write(RegSqBaseHi, {16'd0, SqBase[47:32]});
  u_apb.write(RegCqBaseLo, CqBase[31:0]);
  u_apb.write(RegCqBaseHi, {16'd0, CqBase[47:32]});
  u_apb.write(RegIrqEnable, IrqCompletion | IrqError | IrqLoadDone);
  if (enable) u_apb.write(RegCtrl, 32'h1);
endtask

task set_tune(logic [31:0] pivot, int unsigned reject, logic [31:0] stall);
  u_apb.write(RegPivotThreshold, pivot);
  u_apb.write(RegRejectLimit, reject);
  u_apb.write(RegStallRatio, stall);
  tune_pivot  = pivot;
  tune_reject = reject;
  tune_stall  = stall;
endtask

// DICTIONARIES
// Random complex Gaussian columns scaled to unit norm, then rounded to Q1.15.
function void make_dictionary(int unsigned m, int unsigned n, ref logic [31:0] words[]);
  real re[];
  real im[];
  real norm;
  words = new[m * n];
  re = new[m];
  im = new[m];
  for (int unsigned col = 0; col < n; col++) begin
    norm = 0.0;
    for (int unsigned row = 0; row < m; row++) begin
      re[row] = rand_gauss();
      im[row] = rand_gauss();
      norm += re[row] * re[row] + im[row] * im[row];
    end
    norm = $sqrt(norm);
    for (int unsigned row = 0; row < m; row++)
    words[col*m+row] = {q15(im[row] / norm), q15(re[row] / norm)};
  end
endfunction

function logic [31:0] crc_of_words(ref logic [31:0] words[]);
  logic [31:0] crc = 32'hFFFF_FFFF;
  foreach (words[i]) for (int b = 0; b < 4; b++) crc = crc32_update(crc, words[i][8*b+:8]);
  return ~crc;
endfunction

task wait_load(output logic [31:0] status);
  longint unsigned start = cycle;
  do begin
    wait_cycles(PollInterval);
    u_apb.peek(RegLoadStatus, status);
    if (cycle - start > 4_000_000) begin
      fail("dictionary load never finished");
      return;
    end
  end while (status[3:0] == LoadBusy);
endtask

// Loads a dictionary through the LOAD registers and checks the outcome. A corrupted CRC
// must leave the slot FAILED.
task load_dictionary(int unsigned slot, int unsigned m, int unsigned n, logic [31:0] dict_id,
                     ref logic [31:0] words[], input bit corrupt_crc = 1'b0);
  longint unsigned src;
  logic [31:0] crc;
  logic [31:0] status;
  logic [31:0] irq_status;
  int unsigned expected;

  src = DictBase + longint'(load_count % 16) * DictStride + longint'($urandom % 256) * 16;
  load_count++;
  foreach (words[i]) u_mem.write32(src + longint'(i) * 4, words[i]);

  omp_model_dict_shape(slot, m, n);
  foreach (words[i]) omp_model_dict_word(slot, i, words[i]);
  crc = omp_model_dict_crc(slot);
  if (corrupt_crc) crc = crc ^ (32'h1 << ($urandom % 32));

  u_apb.write(RegIrqStatus, IrqLoadDone);
  u_apb.write(RegLoadSrcLo, src[31:0]);
  u_apb.write(RegLoadSrcHi, {16'd0, src[47:32]});
  u_apb.write(RegLoadShape, {n[15:0], m[15:0]});
  u_apb.write(RegLoadDictId, dict_id);
  u_apb.write(RegLoadCrc, crc);
  u_apb.write(RegLoadCtrl, LoadCtrlStart | (slot << 8));
  wait_load(status);

  expected = corrupt_crc ? LoadCrcError : LoadOk;
  check_eq(status, expected | (slot << 8), $sformatf(
           "LOAD_STATUS after loading slot %0d, M %0d N %0d, %s CRC",
           slot,
           m,
           n,
           corrupt_crc ? "corrupted" : "correct"
           ));
  u_apb.read(RegIrqStatus, irq_status);
  check(irq_status[2], "IRQ_STATUS.LOAD_DONE not set at the end of a load");
  u_apb.write(RegIrqStatus, IrqLoadDone);

  slot_words[slot] = words;
  if (corrupt_crc) begin
    slot_state[slot] = SlotFailed;
  end else begin
    slot_state[slot] = SlotValid;
    slot_m[slot] = m;
    slot_n[slot] = n;
    slot_id[slot] = dict_id;
  end
  check_slot_registers(slot);
endtask

task check_slot_registers(int unsigned slot);
  logic [31:0] base;
  base = slot ? RegSlot1State : RegSlot0State;
  u_apb.read_check(base, slot_state[slot], 32'h3, $sformatf("SLOT%0d_STATE", slot));
  if (slot_state[slot] == SlotValid) begin
    u_apb.read_check(base + 4, {slot_n[slot][15:0], slot_m[slot][15:0]}, 32'hFFFF_FFFF, $sformatf(
                     "SLOT%0d_SHAPE", slot));
    u_apb.read_check(base + 8, slot_id[slot], 32'hFFFF_FFFF, $sformatf("SLOT%0d_DICT_ID", slot));
  end
endtask

task load_random_dictionary(int unsigned slot, int unsigned m, int unsigned n);
  logic [31:0] words[];
  make_dictionary(m, n, words);
  load_dictionary(slot, m, n, $urandom, words);
endtask

// PILOTS
// A sparse combination of the slot's columns with random gains, plus a little noise.
function void make_pilots(int unsigned slot, int unsigned paths, real amplitude, real noise,
                          ref logic [31:0] pilots[]);
  int unsigned m;
  int unsigned n;
  real re[];
  real im[];
  real peak;
  m = slot_m[slot];
  n = slot_n[slot];
  pilots = new[m];
  re = new[m];
  im = new[m];
  for (int unsigned row = 0; row < m; row++) begin
    re[row] = noise * rand_gauss();
    im[row] = noise * rand_gauss();
  end
  for (int unsigned p = 0; p < paths; p++) begin
    int unsigned atom;
    real gain_re;
    real gain_im;
    atom = $urandom % n;
    gain_re = rand_gauss();
    gain_im = rand_gauss();
    for (int unsigned row = 0; row < m; row++) begin
      real d_re;
      real d_im;
      d_re = from_q15(slot_words[slot][atom*m+row][15:0]);
      d_im = from_q15(slot_words[slot][atom*m+row][31:16]);
      re[row] += gain_re * d_re - gain_im * d_im;
      im[row] += gain_re * d_im + gain_im * d_re;
    end
  end
  peak = 1e-9;
  for (int unsigned row = 0; row < m; row++) begin
    if (re[row] > peak) peak = re[row];
    if (-re[row] > peak) peak = -re[row];
    if (im[row] > peak) peak = im[row];
    if (-im[row] > peak) peak = -im[row];
  end
  for (int unsigned row = 0; row < m; row++)
  pilots[row] = {q15(im[row] * amplitude / peak), q15(re[row] * amplitude / peak)};
endfunction

function real pilot_energy(ref logic [31:0] pilots[]);
  real energy = 0.0;
  foreach (pilots[i]) begin
    energy += from_q15(pilots[i][15:0]) ** 2 + from_q15(pilots[i][31:16]) ** 2;
  end
  return energy;
endfunction

// DESCRIPTORS
function logic [8:0][31:0] make_desc(logic [31:0] tag, int unsigned m, int unsigned n,
                                     int unsigned k, int unsigned slot, logic [31:0] dict_id,
                                     longint unsigned pilot_addr, longint unsigned result_addr,
                                     logic [31:0] threshold);
  logic [8:0][31:0] desc;
  desc[0] = tag;
  desc[1] = {n[15:0], m[15:0]};
  desc[2] = {23'd0, slot[0], k[7:0]};
  desc[3] = dict_id;
  desc[4] = pilot_addr[31:0];
  desc[5] = pilot_addr[63:32];
  desc[6] = result_addr[31:0];
  desc[7] = result_addr[63:32];
  desc[8] = threshold;
  return desc;
endfunction

function longint unsigned pilot_buffer(int unsigned pos);
  return PilotBase + longint'(pos % 256) * BufferStride + longint'($urandom % 128) * 16;
endfunction

function longint unsigned result_buffer(int unsigned pos);
  return ResultBase + longint'(pos % 256) * BufferStride + longint'($urandom % 128) * 16;
endfunction

// Writes the pilots and the descriptor at the submission tail, asks the model for the
// expected completion and queues it. The doorbell is rung separately.
task submit_desc(logic [8:0][31:0] desc, ref logic [31:0] pilots[]);
  job_t job;
  longint unsigned entry;
  int unsigned slot;
  int status;

  job = '{default: '0};
  job.pos = sq_tail;
  job.desc = desc;
  job.tag = desc[0];
  job.m = desc[1][15:0];
  job.n = desc[1][31:16];
  job.k = desc[2][7:0];
  job.slot = desc[2][8];
  job.pilot_addr = {desc[5], desc[4]};
  job.result_addr = {desc[7], desc[6]};
  job.result_in_range = desc[7][31:16] == 0;
  slot = job.slot;

  // memory
  if (desc[5][31:16] == 0)
    foreach (pilots[i]) u_mem.write32(job.pilot_addr + longint'(i) * 4, pilots[i]);
  // The beat after the largest result is poisoned too, because the scoreboard checks that
  // nothing past the support was written, also when the support is K_MAX.
  if (job.result_in_range) u_mem.fill(job.result_addr, ResultBytes + ResultAtomBytes, Poison);
  entry = SqBase + longint'(sq_tail % RingEntries) * DescBytes;
  for (int w = 0; w < 9; w++) u_mem.write32(entry + longint'(w) * 4, desc[w]);
  for (int w = 9; w < DescBytes / 4; w++) u_mem.write32(entry + longint'(w) * 4, $urandom);

  // reference model
  omp_model_tune(tune_pivot, tune_reject, tune_stall);
  foreach (pilots[i]) omp_model_pilot_word(i, pilots[i]);
  status = omp_model_check(
      Cfg.lanes,
      Cfg.k_max,
      Cfg.m_max,
      Cfg.n_max,
      slot_state[slot],
      slot_m[slot],
      slot_n[slot],
      slot_id[slot],
      desc[0],
      desc[1],
      desc[2],
      desc[3],
      desc[4],
      desc[5],
      desc[6],
      desc[7],
      desc[8]
  );
  job.status = status;
  if (status == StatusOk) begin
    omp_model_run(slot, job.m, job.n, job.k, desc[8]);
    job.stop = omp_model_result(0);
    job.support = omp_model_result(1);
    job.iterations = omp_model_result(2);
    job.rejects = omp_model_result(3);
    job.energy = omp_model_result(4);
    for (int unsigned i = 0; i < job.support && i < MaxK; i++) begin
      job.atoms[i]   = omp_model_atom(i);
      job.coef_re[i] = omp_model_coef(i, 0);
      job.coef_im[i] = omp_model_coef(i, 1);
    end
  end
  note_model_job(job, pilots);

  jobs.push_back(job);
  sq_tail = (sq_tail + 1) % 512;
  submitted++;
endtask

// A well-formed job on a loaded slot.
task submit_job(int unsigned slot, int unsigned k, logic [31:0] threshold,
                ref logic [31:0] pilots[]);
  logic [8:0][31:0] desc;
  desc = make_desc(
      $urandom,
      slot_m[slot],
      slot_n[slot],
      k,
      slot,
      slot_id[slot],
      pilot_buffer(
          sq_tail
      ),
      result_buffer(
          sq_tail
      ),
      threshold
  );
  submit_desc(desc, pilots);
endtask

task doorbell();
  u_apb.write(RegSqTail, sq_tail);
endtask

// RANDOM JOB ON A SLOT
task submit_random_job(int unsigned slot);
  logic [31:0] pilots[];
  int unsigned kmax;
  int unsigned k;
  int unsigned paths;
  logic [31:0] threshold;
  real energy;

  kmax = Cfg.k_max;
  if (slot_m[slot] < kmax) kmax = slot_m[slot];
  if (slot_n[slot] < kmax) kmax = slot_n[slot];
  k = rand_range(1, kmax);
  paths = rand_range(1, k < 8 ? k : 8);
  if (chance(4)) begin
    pilots = new[slot_m[slot]];
    foreach (pilots[i]) pilots[i] = 32'd0;
  end else begin
    make_pilots(slot, paths, 0.05 + 0.9 * rand_unit(), chance(50) ? 0.0 : 0.02, pilots);
  end
  energy = pilot_energy(pilots);
  case ($urandom % 6)
    0, 1, 2: threshold = 32'h0;
    3: threshold = f32_bits(energy * 1e-2);
    4: threshold = f32_bits(energy * 1e-4);
    default: threshold = f32_bits(energy * (0.3 + 2.0 * rand_unit()));
  endcase
  submit_job(slot, k, threshold, pilots);
endtask
