// Hsiao (39,32) SECDED decoder: corrects one flipped bit and flags two.
module omp_secded_dec (
    input  logic [38:0] code_i,
    output logic [31:0] data_o,
    output logic        corrected_o,
    output logic        uncorrectable_o
);

  // same table as omp_secded_enc
  // verilog_format: off
  localparam logic [6:0] DataColumn[32] = '{
      7'h0b, 7'h13, 7'h23, 7'h43, 7'h0d, 7'h15, 7'h25, 7'h45,
      7'h19, 7'h29, 7'h31, 7'h51, 7'h61, 7'h0e, 7'h16, 7'h26,
      7'h46, 7'h1a, 7'h2a, 7'h4a, 7'h32, 7'h52, 7'h62, 7'h1c,
      7'h2c, 7'h4c, 7'h34, 7'h54, 7'h64, 7'h58, 7'h68, 7'h70
  };
  // verilog_format: on

  logic [ 6:0] syndrome;
  logic [31:0] flip;
  logic        check_hit;

  // SYNDROME
  always_comb begin
    syndrome = code_i[38:32];
    for (int i = 0; i < 32; i++) begin
      if (code_i[i]) begin
        syndrome = syndrome ^ DataColumn[i];
      end
    end
  end

  // CORRECTION
  always_comb begin
    for (int i = 0; i < 32; i++) begin
      flip[i] = syndrome == DataColumn[i];
    end
  end

  assign check_hit = syndrome != '0 && (syndrome & (syndrome - 7'd1)) == '0;

  assign data_o = code_i[31:0] ^ flip;
  assign corrected_o = |flip || check_hit;
  assign uncorrectable_o = syndrome != '0 && !corrected_o;

  // ASSERTIONS
  // The exhaustive check of single and double errors needs the written word, so it runs in
  // the formal harness. Here a corrected word must re-encode to within one bit of the input.
`ifndef SYNTHESIS
  logic [6:0] recheck;

  always_comb begin
    recheck = '0;
    for (int i = 0; i < 32; i++) begin
      if (data_o[i]) begin
        recheck = recheck ^ DataColumn[i];
      end
    end
  end

  always_comb begin
    a_flags_exclusive : assert (!(corrected_o && uncorrectable_o));
    a_corrected_one_bit :
    assert (uncorrectable_o || $countones({recheck, data_o} ^ code_i) == (corrected_o ? 1 : 0));
  end
`endif

endmodule
