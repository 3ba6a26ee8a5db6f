// LS unit stores, pivot path, back substitution and result sets against the Python model.
module tb_omp_ls #(
    parameter int unsigned Build = 0
);

  import omp_pkg::*;

  localparam omp_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned Timeout = 20000;
  localparam logic [31:0] PivotThreshold = 32'h3980_0000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICE UNDER TEST
  logic                      op_valid;
  logic                      op_ready;
  omp_ls_op_t                op;
  omp_tune_t                 tune;
  logic                      pivot_valid;
  omp_pivot_t                pivot;
  logic                      bs_busy;
  logic                      bs_done_valid;
  ring_idx_t                 bs_done_ring_idx;
  logic                      kill_valid;
  ring_idx_t                 kill_ring_idx;
  logic                      rd_set;
  logic          [   KW-1:0] rd_index;
  logic          [AtomW-1:0] rd_atom;
  logic          [     63:0] rd_coef;
  logic          [     31:0] rd_energy;
  logic                      ecc_valid;
  omp_ecc_flag_t             ecc;

  omp_ls #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .op_valid_i        (op_valid),
      .op_ready_o        (op_ready),
      .op_i              (op),
      .tune_i            (tune),
      .pivot_valid_o     (pivot_valid),
      .pivot_o           (pivot),
      .bs_busy_o         (bs_busy),
      .bs_done_valid_o   (bs_done_valid),
      .bs_done_ring_idx_o(bs_done_ring_idx),
      .kill_valid_i      (kill_valid),
      .kill_ring_idx_i   (kill_ring_idx),
      .rd_set_i          (rd_set),
      .rd_index_i        (rd_index),
      .rd_atom_o         (rd_atom),
      .rd_coef_o         (rd_coef),
      .rd_energy_o       (rd_energy),
      .ecc_valid_o       (ecc_valid),
      .ecc_o             (ecc)
  );

  int passed;
  int failed;

  function automatic void check(string what, logic [63:0] got, logic [63:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %s: got %0h expected %0h", what, got, expected);
    end
  endfunction

  // MONITORS
  longint        cycle;
  longint        solve_start;
  longint        pivot_start;
  longint        pivot_cycles[2];  // by accept
  int            done_count;
  ring_idx_t     done_ring   [$];
  int            pivot_count;
  omp_pivot_t    pivot_seen;
  omp_ecc_flag_t ecc_seen    [$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n && op_valid && op_ready && op.kind == LsBacksub) begin
      solve_start = cycle;
    end
    if (rst_n && op_valid && op_ready && op.kind == LsPivot) begin
      pivot_start = cycle;
    end
    if (rst_n && bs_done_valid) begin
      done_count++;
      done_ring.push_back(bs_done_ring_idx);
      $display("ring index %0d: solve took %0d cycles", bs_done_ring_idx, cycle - solve_start);
    end
    if (rst_n && ecc_valid) begin
      ecc_seen.push_back(ecc);
    end
    if (rst_n && pivot_valid) begin
      pivot_count++;
      pivot_seen = pivot;
      pivot_cycles[pivot.accept] = cycle - pivot_start;
    end
  end

  // DRIVERS
  task automatic send(omp_ls_op_t next);
    repeat ($urandom_range(2)) @(negedge clk);
    op_valid = 1'b1;
    op = next;
    @(posedge clk);
    for (int cycles = 0; !op_ready; cycles++) begin
      if (cycles == Timeout) begin
        $display("FAIL op_ready stayed low for %0d cycles", Timeout);
        $fatal(1, "cycle watchdog");
      end
      @(posedge clk);
    end
    @(negedge clk);
    op_valid = 1'b0;
    op = omp_ls_op_t'($urandom);
  endtask

  task automatic read_entry(logic set, int index, output logic [AtomW-1:0] atom,
                            output logic [63:0] coef, output logic [31:0] energy);
    @(negedge clk);
    rd_set   = set;
    rd_index = KW'(index);
    @(negedge clk);
    atom   = rd_atom;
    coef   = rd_coef;
    energy = rd_energy;
  endtask

  task automatic wait_pivot(int pivots_seen);
    int cycles;
    cycles = 0;
    while (pivot_count == pivots_seen && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    if (pivot_count == pivots_seen) begin
      failed++;
      $display("FAIL no pivot result");
    end
  endtask

  task automatic wait_done(ring_idx_t ring);
    int cycles;
    cycles = 0;
    while (done_ring.size() == 0 && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    if (done_ring.size() == 0) begin
      failed++;
      $display("FAIL no bs_done for ring index %0d", ring);
    end else begin
      check("bs_done ring index", 64'(done_ring.pop_front()), 64'(ring));
      @(negedge clk);
      check("bs_busy after done", 64'(bs_busy), 64'(0));
      check("op_ready after done", 64'(op_ready), 64'(1));
    end
  endtask

  // FAULT INJECTION
  // Before every solve with an off-diagonal R entry, one or two bits of one component's
  // codeword are flipped in the RAM array, and restored once the solve is done.
  typedef enum int {
    InjectNone   = 0,
    InjectSingle = 1,
    InjectDouble = 2
  } inject_e;

  localparam int unsigned CodeW = 39;

  int          inject_addr;
  logic [77:0] inject_mask;
  bit          inject_armed;
  bit          solve_killed;
  int          solves_injected;

  function automatic logic [77:0] fault_mask(inject_e mode, bit imaginary);
    int first;
    int second;
    logic [CodeW-1:0] word;
    first  = $urandom_range(CodeW - 1);
    second = (first + $urandom_range(1, CodeW - 1)) % CodeW;
    word   = CodeW'(1) << first;
    if (mode == InjectDouble) word |= CodeW'(1) << second;
    return imaginary ? {word, CodeW'(0)} : {CodeW'(0), word};
  endfunction

  task automatic inject_before_solve(inject_e mode, int support);
    int col;
    int row;
    inject_armed = 1'b0;
    solve_killed = 1'b0;
    ecc_seen.delete();
    if (mode == InjectNone || support < 2) return;
    // let the last R write of the job reach the RAM
    repeat (CvtLatency + 2) @(negedge clk);
    col = $urandom_range(1, support - 1);
    row = $urandom_range(col - 1);
    inject_addr = col * (col + 1) / 2 + row;
    inject_mask = fault_mask(mode, 1'($urandom_range(1)));
    u_dut.u_r_store.mem[inject_addr] = u_dut.u_r_store.mem[inject_addr] ^ inject_mask;
    inject_armed = 1'b1;
    solves_injected++;
  endtask

  // A solve reads each off-diagonal row twice, once for each FMA step, so an injected word
  // gives exactly two flags, unless a kill stopped the solve before it got there.
  task automatic check_after_solve(inject_e mode, ring_idx_t ring);
    int expected;
    repeat (3) @(negedge clk);
    expected = inject_armed ? 2 : 0;
    if (solve_killed) begin
      check("ecc flags of a killed solve", 64'(ecc_seen.size() <= expected), 64'(1));
    end else begin
      check("ecc flag count", 64'(ecc_seen.size()), 64'(expected));
    end
    foreach (ecc_seen[i]) begin
      check("ecc ring index", 64'(ecc_seen[i].ring_idx), 64'(ring));
      check("ecc corrected", 64'(ecc_seen[i].corrected), 64'(mode == InjectSingle));
      check("ecc uncorrectable", 64'(ecc_seen[i].uncorrectable), 64'(mode == InjectDouble));
    end
    if (inject_armed) begin
      u_dut.u_r_store.mem[inject_addr] = u_dut.u_r_store.mem[inject_addr] ^ inject_mask;
    end
    inject_armed = 1'b0;
    ecc_seen.delete();
  endtask

  // CASE FILE
  task automatic run_cases(string path, inject_e mode);
    int fd;
    int code;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    begin
      string header;
      if ($fgets(header, fd) == 0 || header.substr(0, 1) != "//") $fatal(1, "%s has no header line", path);
    end
    while (!$feof(
        fd
    )) begin
      omp_ls_op_t next;
      logic [47:0] re;
      logic [47:0] im;
      logic [9:0] exponent;
      logic [7:0] row;
      logic [7:0] col;
      logic [7:0] ring;
      logic [3:0] set;
      logic [11:0] atom;
      logic [7:0] support;
      logic [31:0] word0;
      logic [31:0] word1;
      logic [31:0] word2;
      logic [19:0] mant;
      logic [7:0] shift;
      logic [3:0] accept;
      logic [AtomW-1:0] got_atom;
      logic [63:0] got_coef;
      logic [31:0] got_energy;
      int pivots_seen;

      n = $fscanf(fd, "%d", code);
      if (n != 1) break;
      next = '0;
      unique case (code)
        1: begin
          n = $fscanf(fd, "%h %h %h %h %h\n", row, col, re, im, exponent);
          next.kind = LsStoreR;
          next.row = KW'(row);
          next.col = KW'(col);
          next.value.re = re;
          next.value.im = im;
          next.exponent = exponent;
          send(next);
        end
        2: begin
          n = $fscanf(fd, "%h %h %h %h %h %h\n", set, col, atom, re, im, exponent);
          next.kind = LsStoreZ;
          next.rset = set[0];
          next.col = KW'(col);
          next.atom = AtomW'(atom);
          next.value.re = re;
          next.value.im = im;
          next.exponent = exponent;
          send(next);
        end
        3: begin
          n = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", col, re, exponent, accept, word0, word1,
                      mant, shift);
          next.kind = LsPivot;
          next.col = KW'(col);
          next.value.re = re;
          next.value.im = 48'($urandom);
          next.exponent = exponent;
          pivots_seen = pivot_count;
          send(next);
          wait_pivot(pivots_seen);
          check("pivot accept", 64'(pivot_seen.accept), 64'(accept));
          check("pivot s", 64'(pivot_seen.s), 64'(word0));
          if (accept[0]) begin
            check("pivot rsqrt", 64'(pivot_seen.rsqrt), 64'(word1));
            check("pivot rs_mant", 64'(pivot_seen.rs_mant), 64'(mant));
            check("pivot rs_shift", 64'(pivot_seen.rs_shift), 64'(shift));
          end
        end
        4: begin
          n = $fscanf(fd, "%h %h %h %h\n", ring, set, support, word0);
          next.kind = LsBacksub;
          next.ring_idx = ring;
          next.rset = set[0];
          next.support = KW'(support);
          next.energy = word0;
          inject_before_solve(mode, int'(support));
          send(next);
        end
        5: begin
          n = $fscanf(fd, "%h\n", ring);
          repeat ($urandom_range(1, 60)) @(negedge clk);
          kill_valid = 1'b1;
          kill_ring_idx = ring;
          @(negedge clk);
          kill_valid = 1'b0;
          kill_ring_idx = '0;
          solve_killed = 1'b1;
        end
        0: begin
          n = $fscanf(fd, "%h\n", ring);
          wait_done(ring);
          check_after_solve(mode, ring);
        end
        6: begin
          n = $fscanf(fd, "%h %h %h %h %h\n", set, col, atom, word0, word1);
          read_entry(set[0], int'(col), got_atom, got_coef, got_energy);
          check($sformatf("atom %0d.%0d", set, col), 64'(got_atom), 64'(atom));
          // a double-bit error leaves the coefficients undefined
          if (mode != InjectDouble) begin
            check($sformatf("x %0d.%0d", set, col), got_coef, {word1, word0});
          end
        end
        7: begin
          n = $fscanf(fd, "%h %h\n", set, word0);
          read_entry(set[0], 0, got_atom, got_coef, got_energy);
          check($sformatf("energy %0d", set), 64'(got_energy), 64'(word0));
        end
        default: $fatal(1, "bad case code %0d", code);
      endcase
    end
    $fclose(fd);
  endtask

  // Ops offered during reset must not be taken.
  initial begin
    string path;
    passed = 0;
    failed = 0;
    done_count = 0;
    cycle = 0;
    solve_start = 0;
    pivot_count = 0;
    op_valid = 1'b0;
    op = '0;
    kill_valid = 1'b0;
    kill_ring_idx = '0;
    rd_set = 1'b0;
    rd_index = '0;
    tune = '0;
    tune.pivot_threshold = PivotThreshold;
    if (!$value$plusargs("cases=%s", path)) begin
      path = $sformatf("dv/tests/cases/ls/backsub_k%0d.txt", Cfg.k_max);
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("op_ready in reset", 64'(op_ready), 64'(0));
    rst_n = 1'b1;

    solves_injected = 0;
    inject_armed = 1'b0;
    run_cases(path, InjectNone);
    repeat (10) @(negedge clk);
    check("stray bs_done", 64'(done_ring.size()), 64'(0));

    // The same cases again with single-bit faults must give identical results, and with
    // double-bit faults must flag the solving job.
    run_cases(path, InjectSingle);
    $display("single-bit faults injected into %0d solves", solves_injected);
    solves_injected = 0;
    run_cases(path, InjectDouble);
    $display("double-bit faults injected into %0d solves", solves_injected);
    repeat (10) @(negedge clk);
    check("stray bs_done", 64'(done_ring.size()), 64'(0));
    check("stray ecc flag", 64'(ecc_seen.size()), 64'(0));

    $display("pivot latency %0d cycles on accept, %0d on reject", pivot_cycles[1], pivot_cycles[0]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "LS unit test failed");
    $finish;
  end

endmodule
