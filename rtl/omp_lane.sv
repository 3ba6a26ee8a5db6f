// One complex MAC lane with its accumulator and correlation squarer.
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

  // OPERAND REGISTER
  cplx_op_t              a_q;
  cplx_op_t              b_q;
  logic                  conj_q;
  logic                  first_q;
  logic     [ShiftW-1:0] shift_q;
  logic                  mask_q;
  logic                  mac_q;
  logic                  square_q;

  always_ff @(posedge clk_i) begin
    a_q     <= a_i;
    b_q     <= b_i;
    conj_q  <= conj_i;
    first_q <= first_i;
    shift_q <= shift_i;
    mask_q  <= mask_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_q    <= 1'b0;
      square_q <= 1'b0;
    end else begin
      mac_q    <= mac_i;
      square_q <= square_i;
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
  logic                     square_2q;
  logic        [ShiftW-1:0] shift_2q;
  logic                     mask_2q;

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
    mask_2q   <= mask_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_2q    <= 1'b0;
      square_2q <= 1'b0;
    end else begin
      mac_2q    <= mac_q;
      square_2q <= square_q;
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

  // CORRELATION SHIFT
  // The square op reads the accumulator one cycle after the last MAC ahead of it has
  // written it. The shift keeps one fraction bit for the round-half-up step below.
  logic signed [ScaledW-1:0] scaled_re_q;
  logic signed [ScaledW-1:0] scaled_im_q;
  logic                      square_3q;
  logic                      mask_3q;

  always_ff @(posedge clk_i) begin
    if (square_2q) begin
      scaled_re_q <= $signed({acc_q.re, 1'b0}) >>> shift_2q;
      scaled_im_q <= $signed({acc_q.im, 1'b0}) >>> shift_2q;
    end
    mask_3q <= mask_2q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_3q <= 1'b0;
    end else begin
      square_3q <= square_2q;
    end
  end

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

  logic signed [OpW-1:0] corr_re_q;
  logic signed [OpW-1:0] corr_im_q;
  logic                  square_4q;
  logic                  mask_4q;

  always_ff @(posedge clk_i) begin
    if (square_3q) begin
      corr_re_q <= round_sat(scaled_re_q);
      corr_im_q <= round_sat(scaled_im_q);
    end
    mask_4q <= mask_3q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_4q <= 1'b0;
    end else begin
      square_4q <= square_3q;
    end
  end

  // MAGNITUDE
  logic [MagW-1:0] mag_d;
  logic [MagW-1:0] mag_q;
  logic            cand_q;

  assign mag_d = MagW'(corr_re_q * corr_re_q) + MagW'(corr_im_q * corr_im_q);

  always_ff @(posedge clk_i) begin
    if (square_4q) begin
      mag_q <= mag_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= 1'b0;
    end else begin
      cand_q <= square_4q && mask_4q;
    end
  end

  // OUTPUTS
  assign prod_o       = prod_q;
  assign acc_o        = acc_q;
  assign cand_valid_o = cand_q;
  assign cand_mag_o   = mag_q;

endmodule
