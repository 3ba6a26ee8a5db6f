// Binary32 FMA, conversion and reciprocal square root against SoftFloat vectors.
module tb_omp_fp32 #(
    parameter int unsigned MaxVectors = 4096
);

  import omp_pkg::FmaLatency;
  import omp_pkg::CvtLatency;

  localparam int unsigned RsqrtTimeout = 100;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DEVICES UNDER TEST
  logic        fma_valid_in;
  logic [31:0] fma_a;
  logic [31:0] fma_b;
  logic [31:0] fma_c;
  logic        fma_valid_out;
  logic [31:0] fma_result;

  omp_fp32_fma u_fma (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (fma_valid_in),
      .a_i     (fma_a),
      .b_i     (fma_b),
      .c_i     (fma_c),
      .valid_o (fma_valid_out),
      .result_o(fma_result)
  );

  logic               cvt_valid_in;
  logic signed [47:0] cvt_value;
  logic signed [ 9:0] cvt_exponent;
  logic               cvt_valid_out;
  logic        [31:0] cvt_result;

  omp_fp32_from_int u_cvt (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (cvt_valid_in),
      .value_i   (cvt_value),
      .exponent_i(cvt_exponent),
      .valid_o   (cvt_valid_out),
      .result_o  (cvt_result)
  );

  logic        rsqrt_valid_in;
  logic        rsqrt_ready;
  logic [31:0] rsqrt_s;
  logic        rsqrt_valid_out;
  logic [31:0] rsqrt_result;

  omp_fp32_rsqrt u_rsqrt (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (rsqrt_valid_in),
      .ready_o (rsqrt_ready),
      .s_i     (rsqrt_s),
      .valid_o (rsqrt_valid_out),
      .result_o(rsqrt_result)
  );

  // VECTORS
  logic  [31:0] fma_vec_a [MaxVectors];
  logic  [31:0] fma_vec_b [MaxVectors];
  logic  [31:0] fma_vec_c [MaxVectors];
  logic  [31:0] fma_vec_r [MaxVectors];
  logic  [47:0] cvt_vec_v [MaxVectors];
  logic  [ 9:0] cvt_vec_e [MaxVectors];
  logic  [31:0] cvt_vec_r [MaxVectors];
  logic  [31:0] rsq_vec_s [MaxVectors];
  logic  [31:0] rsq_vec_r [MaxVectors];
  int           num_fma;
  int           num_cvt;
  int           num_rsq;
  int           passed;
  int           failed;
  string        cases_dir;

  // The first line of every case file names its generator.
  task automatic skip_header(int fd);
    string line;
    if ($fgets(line, fd) == 0 || line.substr(0, 1) != "//") $fatal(1, "case file without its header line");
  endtask

  task automatic read_vectors();
    int fd;
    int n;
    fd = $fopen({cases_dir, "/fma.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fma.txt", cases_dir);
    skip_header(fd);
    num_fma = 0;
    while (num_fma < MaxVectors) begin
      n = $fscanf(
          fd,
          "%h %h %h %h\n",
          fma_vec_a[num_fma],
          fma_vec_b[num_fma],
          fma_vec_c[num_fma],
          fma_vec_r[num_fma]
      );
      if (n != 4) break;
      num_fma++;
    end
    $fclose(fd);

    fd = $fopen({cases_dir, "/from_int.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/from_int.txt", cases_dir);
    skip_header(fd);
    num_cvt = 0;
    while (num_cvt < MaxVectors) begin
      n = $fscanf(fd, "%h %h %h\n", cvt_vec_v[num_cvt], cvt_vec_e[num_cvt], cvt_vec_r[num_cvt]);
      if (n != 3) break;
      num_cvt++;
    end
    $fclose(fd);

    fd = $fopen({cases_dir, "/rsqrt.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/rsqrt.txt", cases_dir);
    skip_header(fd);
    num_rsq = 0;
    while (num_rsq < MaxVectors) begin
      n = $fscanf(fd, "%h %h\n", rsq_vec_s[num_rsq], rsq_vec_r[num_rsq]);
      if (n != 2) break;
      num_rsq++;
    end
    $fclose(fd);
    $display("read %0d fma, %0d conversion and %0d rsqrt vectors", num_fma, num_cvt, num_rsq);
    if (num_fma == 0 || num_cvt == 0 || num_rsq == 0) $fatal(1, "missing vectors");
  endtask

  function automatic void check(string what, int index, logic [31:0] got, logic [31:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s %0d: got %08h expected %08h", what, index, got, expected);
      end
    end
  endfunction

  // STREAMED CHECKS
  // FMA and conversion take one vector per cycle, with a gap now and then. Each output is
  // matched against the oldest vector in flight, which must have entered exactly its
  // latency earlier.
  typedef struct {
    int index;
    longint cycle;
  } issue_t;

  longint cycle;
  int     fma_index_in;
  int     cvt_index_in;
  int     fma_checked;
  int     cvt_checked;
  issue_t fma_queue    [$];
  issue_t cvt_queue    [$];

  always @(posedge clk) begin
    issue_t entry;
    cycle++;
    if (rst_n && fma_valid_in) fma_queue.push_back('{fma_index_in, cycle});
    if (rst_n && cvt_valid_in) cvt_queue.push_back('{cvt_index_in, cycle});
    if (rst_n && fma_valid_out) begin
      fma_checked++;
      if (fma_queue.size() == 0) begin
        failed++;
        $display("FAIL fma output without an input");
      end else begin
        entry = fma_queue.pop_front();
        if (cycle - entry.cycle != longint'(FmaLatency)) begin
          failed++;
          $display("FAIL fma %0d latency %0d", entry.index, cycle - entry.cycle);
        end
        check("fma", entry.index, fma_result, fma_vec_r[entry.index]);
        if (fma_result !== fma_vec_r[entry.index] && failed <= 20) begin
          $display("  a %08h b %08h c %08h", fma_vec_a[entry.index], fma_vec_b[entry.index],
                   fma_vec_c[entry.index]);
        end
      end
    end
    if (rst_n && cvt_valid_out) begin
      cvt_checked++;
      if (cvt_queue.size() == 0) begin
        failed++;
        $display("FAIL conversion output without an input");
      end else begin
        entry = cvt_queue.pop_front();
        if (cycle - entry.cycle != longint'(CvtLatency)) begin
          failed++;
          $display("FAIL from_int %0d latency %0d", entry.index, cycle - entry.cycle);
        end
        check("from_int", entry.index, cvt_result, cvt_vec_r[entry.index]);
        if (cvt_result !== cvt_vec_r[entry.index] && failed <= 20) begin
          $display("  value %012h exponent %03h", cvt_vec_v[entry.index], cvt_vec_e[entry.index]);
        end
      end
    end
  end

  task automatic run_streams();
    int fma_issued;
    int cvt_issued;
    fma_issued = 0;
    cvt_issued = 0;
    while (fma_issued < num_fma || cvt_issued < num_cvt) begin
      @(negedge clk);
      fma_valid_in = 1'b0;
      cvt_valid_in = 1'b0;
      if (fma_issued < num_fma && ($urandom_range(7) != 0)) begin
        fma_valid_in = 1'b1;
        fma_index_in = fma_issued;
        fma_a = fma_vec_a[fma_issued];
        fma_b = fma_vec_b[fma_issued];
        fma_c = fma_vec_c[fma_issued];
        fma_issued++;
      end
      if (cvt_issued < num_cvt && ($urandom_range(7) != 0)) begin
        cvt_valid_in = 1'b1;
        cvt_index_in = cvt_issued;
        cvt_value    = cvt_vec_v[cvt_issued];
        cvt_exponent = cvt_vec_e[cvt_issued];
        cvt_issued++;
      end
    end
    @(negedge clk);
    fma_valid_in = 1'b0;
    cvt_valid_in = 1'b0;
    repeat (FmaLatency + CvtLatency + 2) @(negedge clk);
    if (fma_checked != num_fma || cvt_checked != num_cvt) begin
      failed++;
      $display("FAIL %0d of %0d fma and %0d of %0d conversion results seen", fma_checked, num_fma,
               cvt_checked, num_cvt);
    end
  endtask

  // RECIPROCAL SQUARE ROOT
  task automatic run_rsqrt();
    for (int i = 0; i < num_rsq; i++) begin
      int wait_cycles;
      @(negedge clk);
      while (!rsqrt_ready) @(negedge clk);
      rsqrt_valid_in = 1'b1;
      rsqrt_s = rsq_vec_s[i];
      @(negedge clk);
      rsqrt_valid_in = 1'b0;
      rsqrt_s = '0;
      wait_cycles = 0;
      while (!rsqrt_valid_out && wait_cycles < RsqrtTimeout) begin
        @(negedge clk);
        wait_cycles++;
      end
      if (!rsqrt_valid_out) begin
        failed++;
        $display("FAIL rsqrt %0d: no result", i);
      end else begin
        check("rsqrt", i, rsqrt_result, rsq_vec_r[i]);
        if (rsqrt_result !== rsq_vec_r[i] && failed <= 20) begin
          $display("  s %08h", rsq_vec_s[i]);
        end
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    fma_checked = 0;
    cvt_checked = 0;
    fma_valid_in = 1'b0;
    cvt_valid_in = 1'b0;
    rsqrt_valid_in = 1'b0;
    fma_a = '0;
    fma_b = '0;
    fma_c = '0;
    cvt_value = '0;
    cvt_exponent = '0;
    rsqrt_s = '0;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/fp32";
    read_vectors();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_streams();
    run_rsqrt();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fp32 unit test failed");
    $finish;
  end

endmodule
