// One complex MAC lane with its accumulator and the correlation it squares on its own multipliers.
module omp_lane
  import omp_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  cplx_op_t                a_i,
    input  cplx_op_t                b_i,
    input  logic                    conj_i,
    input  logic                    mac_i,
    input  logic                    first_i,
    input  logic                    pass_end_i,
    input  logic                    square_i,
    input  logic       [ShiftW-1:0] shift_i,
    input  logic                    mask_i,
    output cplx_prod_t              prod_o,
    output cplx_acc_t               acc_o,
    output logic                    cand_valid_o,
    output logic       [  MagW-1:0] cand_mag_o
);

  localparam int unsigned ScaledW = AccW + 1;  // accumulator and one rounding bit
  localparam logic signed [ScaledW-1:0] CorrMax = ScaledW'((1 << (OpW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] CorrMin = -ScaledW'(1 << (OpW - 1));

  // ROUND AND SATURATE
  function automatic logic signed [OpW-1:0] round_sat(logic signed [ScaledW-1:0] scaled);
    logic signed [ScaledW-1:0] rounded;
    rounded = (scaled >>> 1) + ScaledW'($signed({1'b0, scaled[0]}));
    if (rounded > CorrMax) begin
      return OpW'(CorrMax);
    end else if (rounded < CorrMin) begin
      return OpW'(CorrMin);
    end
    return OpW'(rounded);
  endfunction

  // OPERAND REGISTER
  // A square loads the rounded correlation as both operands and multiplies by the conjugate,
  // so the real part of the product is c.re^2 + c.im^2 and the imaginary part is zero.
  logic signed [ScaledW-1:0] scaled_re_q;
  logic signed [ScaledW-1:0] scaled_im_q;
  cplx_op_t                  corr;
  cplx_op_t                  a_q;
  cplx_op_t                  b_q;
  logic                      conj_q;
  logic                      first_q;
  logic        [ ShiftW-1:0] shift_q;
  logic                      mask_q;
  logic                      mac_q;
  logic                      pass_end_q;
  logic                      square_q;

  assign corr.re = round_sat(scaled_re_q);
  assign corr.im = round_sat(scaled_im_q);

  always_ff @(posedge clk_i) begin
    a_q     <= square_i ? corr : a_i;
    b_q     <= square_i ? corr : b_i;
    conj_q  <= square_i || conj_i;
    first_q <= first_i;
    shift_q <= shift_i;
    mask_q  <= mask_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_q      <= 1'b0;
      pass_end_q <= 1'b0;
      square_q   <= 1'b0;
    end else begin
      mac_q      <= mac_i;
      pass_end_q <= mac_i && pass_end_i;
      square_q   <= square_i;
    end
  end

  // COMPLEX PRODUCT
  // Conjugation flips the sign of the a.im terms. We use -x*y = (~x)*y + y, so the flip
  // costs an inverter and one more addend in the same partial-product tree instead of a
  // negation ahead of the multiplier.
  logic signed [   OpW-1:0] a_im_for_re;
  logic signed [   OpW-1:0] a_im_for_im;
  logic signed [   OpW-1:0] re_carry;
  logic signed [   OpW-1:0] im_carry;
  logic signed [ ProdW-1:0] prod_re_d;
  logic signed [ ProdW-1:0] prod_im_d;
  cplx_prod_t               prod_q;
  logic                     mac_2q;
  logic                     first_2q;
  logic                     pass_end_2q;
  logic        [ShiftW-1:0] shift_2q;
  logic                     cand_q;

  assign a_im_for_re = conj_q ? a_q.im : ~a_q.im;
  assign a_im_for_im = conj_q ? ~a_q.im : a_q.im;
  assign re_carry    = conj_q ? '0 : b_q.im;
  assign im_carry    = conj_q ? b_q.re : '0;

  assign prod_re_d   = ProdW'(a_q.re * b_q.re) + ProdW'(a_im_for_re * b_q.im) + ProdW'(re_carry);
  assign prod_im_d   = ProdW'(a_q.re * b_q.im) + ProdW'(a_im_for_im * b_q.re) + ProdW'(im_carry);

  always_ff @(posedge clk_i) begin
    prod_q.re <= prod_re_d;
    prod_q.im <= prod_im_d;
    first_2q  <= first_q;
    shift_2q  <= shift_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_2q      <= 1'b0;
      pass_end_2q <= 1'b0;
      cand_q      <= 1'b0;
    end else begin
      mac_2q      <= mac_q;
      pass_end_2q <= pass_end_q;
      cand_q      <= square_q && mask_q;
    end
  end

  // ACCUMULATOR
  cplx_acc_t acc_q;

  always_ff @(posedge clk_i) begin
    if (mac_2q) begin
      acc_q.re <= first_2q ? AccW'(prod_q.re) : acc_q.re + AccW'(prod_q.re);
      acc_q.im <= first_2q ? AccW'(prod_q.im) : acc_q.im + AccW'(prod_q.im);
    end
  end

  // CORRELATION HOLD
  // The pass's final accumulator is shifted into the hold one cycle after its last MAC has
  // written it, before the next pass's first MAC overwrites it. The shift keeps one fraction
  // bit for the round-half-up step at the operand register.
  logic              pass_end_3q;
  logic [ShiftW-1:0] shift_3q;

  always_ff @(posedge clk_i) begin
    shift_3q <= shift_2q;
    if (pass_end_3q) begin
      scaled_re_q <= $signed({acc_q.re, 1'b0}) >>> shift_3q;
      scaled_im_q <= $signed({acc_q.im, 1'b0}) >>> shift_3q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_end_3q <= 1'b0;
    end else begin
      pass_end_3q <= pass_end_2q;
    end
  end

  // OUTPUTS
  assign prod_o       = prod_q;
  assign acc_o        = acc_q;
  assign cand_valid_o = cand_q;
  assign cand_mag_o   = MagW'(prod_q.re);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (MagW >= 2 * OpW && ProdW >= 2 * OpW + 1)
    else $fatal(1, "product or magnitude too narrow for a saturated correlation squared");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_q |-> !prod_q.re[ProdW-1])
  else $error("negative squared magnitude");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_q |-> prod_q.im == '0)
  else $error("square of the correlation with a nonzero imaginary part");
`endif

endmodule
