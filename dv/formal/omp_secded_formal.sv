// Exhaustive SECDED check: every data word with every pattern of up to two flipped bits.
module omp_secded_formal (
    input logic [31:0] data_i,
    input logic [ 5:0] first_i,   // flipped bit positions
    input logic [ 5:0] second_i,
    input logic [ 1:0] flips_i    // number of flipped bits
);

  localparam int unsigned CodeW = 39;

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] error;
  logic [     31:0] data;
  logic             corrected;
  logic             uncorrectable;

  omp_secded_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  // ERROR PATTERN
  always_comb begin
    error = '0;
    if (flips_i >= 2'd1) begin
      error[first_i] = 1'b1;
    end
    if (flips_i == 2'd2) begin
      error[second_i] = 1'b1;
    end
  end

  omp_secded_dec u_dec (
      .code_i         (code ^ error),
      .data_o         (data),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // PROPERTIES
  always_comb begin
    assume (flips_i != 2'd3);
    assume (32'(first_i) < CodeW);
    assume (32'(second_i) < CodeW);
    assume (flips_i != 2'd2 || first_i != second_i);

    if (flips_i == 2'd0) begin
      assert (data == data_i && !corrected && !uncorrectable);
    end
    if (flips_i == 2'd1) begin
      assert (data == data_i && corrected && !uncorrectable);
    end
    if (flips_i == 2'd2) begin
      assert (uncorrectable && !corrected);
    end
  end

endmodule
