// Macro RAM wrappers on the macro models, in the shapes the default and test builds use.
module omp_ram_check_top;

  localparam int unsigned NumRams = 10;

  logic                      clk;
  logic        [NumRams-1:0] done;
  int unsigned               checks[NumRams];
  int unsigned               errors[NumRams];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  omp_ram_check #(
      .Depth(2048),
      .Width(39)
  ) u_dict (
      .clk_i(clk),
      .done_o(done[0]),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );
  omp_ram_check #(
      .Depth(8192),
      .Width(39)
  ) u_dict_lanes32 (
      .clk_i(clk),
      .done_o(done[1]),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );
  omp_ram_check #(
      .Depth(64),
      .Width(4992)
  ) u_qstore (
      .clk_i(clk),
      .done_o(done[2]),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );
  omp_ram_check #(
      .Depth(64),
      .Width(156)
  ) u_pilot (
      .clk_i(clk),
      .done_o(done[3]),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );
  omp_ram_check #(
      .Depth(528),
      .Width(64)
  ) u_r_store (
      .clk_i(clk),
      .done_o(done[4]),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );
  omp_ram_check #(
      .Depth(528),
      .Width(78)
  ) u_r_store_ecc (
      .clk_i(clk),
      .done_o(done[5]),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );
  omp_ram_check #(
      .Depth(2080),
      .Width(78)
  ) u_r_store_k64 (
      .clk_i(clk),
      .done_o(done[6]),
      .checks_o(checks[6]),
      .errors_o(errors[6])
  );
  omp_ram_check #(
      .Depth  (128),
      .Width  (130),
      .TwoPort(1'b1)
  ) u_load_buf (
      .clk_i(clk),
      .done_o(done[7]),
      .checks_o(checks[7]),
      .errors_o(errors[7])
  );
  omp_ram_check #(
      .Depth  (256),
      .Width  (130),
      .TwoPort(1'b1)
  ) u_load_buf_deep (
      .clk_i(clk),
      .done_o(done[8]),
      .checks_o(checks[8]),
      .errors_o(errors[8])
  );
  omp_ram_check #(
      .Depth  (32),
      .Width  (100),
      .TwoPort(1'b1)
  ) u_small_2p (
      .clk_i(clk),
      .done_o(done[9]),
      .checks_o(checks[9]),
      .errors_o(errors[9])
  );

  initial begin
    int unsigned total_checks;
    int unsigned total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < NumRams; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    $display("%0d passed, %0d failed", total_checks - total_errors, total_errors);
    $finish;
  end

endmodule
