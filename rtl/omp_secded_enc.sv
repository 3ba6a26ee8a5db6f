// Hsiao (39,32) SECDED encoder: data in bits 31:0, check bits in bits 38:32.
module omp_secded_enc (
    input  logic [31:0] data_i,
    output logic [38:0] code_o
);

  // H MATRIX
  // Column i of the data part lists the check bits that cover data bit i (bit j of the
  // entry set means check bit j). The columns are the 35 three-of-seven sets in
  // lexicographic order of their row numbers, without {0,1,2}, {0,3,6} and {3,4,5}, so
  // every column has odd weight and each check bit covers 13 or 14 data bits. The check
  // part is the identity. omp_secded_dec holds the same table.
  // verilog_format: off
  localparam logic [6:0] DataColumn[32] = '{
      7'h0b, 7'h13, 7'h23, 7'h43, 7'h0d, 7'h15, 7'h25, 7'h45,
      7'h19, 7'h29, 7'h31, 7'h51, 7'h61, 7'h0e, 7'h16, 7'h26,
      7'h46, 7'h1a, 7'h2a, 7'h4a, 7'h32, 7'h52, 7'h62, 7'h1c,
      7'h2c, 7'h4c, 7'h34, 7'h54, 7'h64, 7'h58, 7'h68, 7'h70
  };
  // verilog_format: on

  logic [6:0] check;

  always_comb begin
    check = '0;
    for (int i = 0; i < 32; i++) begin
      if (data_i[i]) begin
        check = check ^ DataColumn[i];
      end
    end
  end

  assign code_o = {check, data_i};

endmodule
