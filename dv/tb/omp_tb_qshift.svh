// Q SCALE SHIFT OF 23
// Columns that are not unit-norm, among them the case that takes the Q scale shift to 23, then
// an ordinary job. The shift of every accepted pivot is read at the LS unit's output.
localparam int unsigned QshiftRows = 256;
localparam int unsigned QshiftAtoms = 32;
localparam logic [31:0] QshiftPivot = 32'h3A00_0000;  // 2^-11, below the Q bound's 2^-10

int unsigned qshift_seen[32];  // accepted pivots by Q scale shift
bit qshift_watch_on = 1'b0;

task qshift_watch_start();
  foreach (qshift_seen[i]) qshift_seen[i] = 0;
  if (qshift_watch_on) return;
  qshift_watch_on = 1'b1;
  fork
    forever begin
      @(negedge clk);
      if (u_dut.u_ls.pivot_valid_o && u_dut.u_ls.pivot_o.accept)
        qshift_seen[u_dut.u_ls.pivot_o.rs_shift]++;
    end
  join_none
endtask

// One entry of a column or of the pilots that repeats a pair down the rows: u + w on even
// rows and u - w on odd rows, each part in units of 2^-9 as {re, im}.
function logic [31:0] qshift_entry(int unsigned row, int u[2], int w[2]);
  int sign;
  int re;
  int im;
  sign = row % 2 == 0 ? 1 : -1;
  re   = (u[0] + sign * w[0]) * 64;
  im   = (u[1] + sign * w[1]) * 64;
  return {im[15:0], re[15:0]};
endfunction

// Every column lies in the two-dimensional space of the patterns, so the 31 Q columns ahead of
// the last pick are far from orthogonal (their Gram matrix has an eigenvalue near 29). A search
// on the model found this dictionary, and pilots along w take its columns in index order.
function void qshift_words(ref logic [31:0] words[]);
  words = new[QshiftRows * QshiftAtoms];
  for (int unsigned n = 0; n < QshiftAtoms; n++) begin
    int u[2];
    int w[2];
    u = '{-320, 0};
    w = '{0, 0};
    if (n == 0) begin
      u = '{320, -320};
      w = '{48, 0};
    end else if (n == 1) begin
      u = '{320, 320};
      w = '{0, -48};
    end else if (n == 2) begin
      u = '{320, 0};
      w = '{0, 48};
    end else if (n == 8) begin
      w = '{-48, 0};
    end else if (n >= 28) begin
      u = '{320, 320};
    end
    for (int unsigned row = 0; row < QshiftRows; row++)
    words[n*QshiftRows+row] = qshift_entry(row, u, w);
  end
endfunction

function void qshift_pilots(int u[2], int w[2], ref logic [31:0] pilots[]);
  pilots = new[QshiftRows];
  foreach (pilots[row]) pilots[row] = qshift_entry(row, u, w);
endfunction

// Every entry at full scale with a random sign, and a few columns repeated.
function void full_scale_words(int unsigned m, int unsigned n, ref logic [31:0] words[]);
  words = new[m * n];
  foreach (words[i])
  words[i] = {$urandom % 2 ? 16'h8000 : 16'h7FFF, $urandom % 2 ? 16'h8000 : 16'h7FFF};
  for (int unsigned col = 1; col < 4; col++)
  for (int unsigned row = 0; row < m; row++) words[col*m+row] = words[row];
endfunction

function void show_shifts(string what);
  string text;
  text = "";
  foreach (qshift_seen[t])
  if (qshift_seen[t] != 0) text = {text, $sformatf(" %0d:%0d", t, qshift_seen[t])};
  $display("qshift: %s, accepted pivots by shift%s", what, text);
endfunction

task test_qshift_reach();
  logic [31:0] words [];
  logic [31:0] pilots[];
  u_mem.configure(2, 20, 10);
  host_init();
  qshift_watch_start();
  set_tune(QshiftPivot, 4, 32'h0);

  // the last pick of the full job takes s to about 1929 and t to 23
  qshift_words(words);
  load_dictionary(0, QshiftRows, QshiftAtoms, 32'h0A5B_0023, words);
  qshift_pilots('{0, 0}, '{64, 64}, pilots);
  submit_job(0, 32, 32'h0, pilots);
  intend("shift 23 on the last pick", StopKReached, 32, 32, 0);
  run_batch();
  show_shifts("full job");
  check(qshift_seen[23] == 1, "the full job did not apply a Q scale shift of 23 exactly once");

  // sparse pilots on the same dictionary
  make_pilots(0, 3, 0.9, 0.02, pilots);
  submit_job(0, 12, 32'h0, pilots);
  run_batch();

  // fetched columns at the largest norm
  full_scale_words(QshiftRows, 36, words);
  load_dictionary(1, QshiftRows, 36, 32'h0A5B_0022, words);
  for (int j = 0; j < 2; j++) begin
    make_pilots(1, 4, 0.9, 0.02, pilots);
    submit_job(1, 8, 32'h0, pilots);
  end
  run_batch();
  show_shifts("all non-unit-norm jobs");

  // an ordinary job afterwards
  set_tune(32'h3A80_0000, 4, 32'h0);
  load_random_dictionary(1, 64, 128);
  make_pilots(1, 4, 0.6, 0.02, pilots);
  submit_job(1, 8, 32'h0, pilots);
  run_batch();
  check(q_jobs_bounded != 0, "the ordinary job was not checked against the Q bound");
  drain_check();
endtask
