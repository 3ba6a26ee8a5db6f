// Binary32 fused multiply-add a*b + c, round to nearest even, five pipeline stages.
module omp_fp32_fma (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    input  logic [31:0] c_i,
    output logic        valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned SigW = 24;  // significand with the hidden bit
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned HalfW = SigW / 2;
  localparam int unsigned ExpW = 11;  // signed exponent arithmetic
  localparam int unsigned FrameW = 78;  // sum frame, carry bit included
  localparam int unsigned AlignW = FrameW + SigW;  // frame plus the sticky window
  localparam int unsigned ShiftW = 7;
  localparam int unsigned MaxAlign = FrameW - 1;  // addend fully in the sticky window
  localparam int unsigned LzcW = 7;
  localparam int unsigned PackW = 33;  // exponent base above the significand

  localparam logic [31:0] QuietNan = 32'h7FC0_0000;

  typedef logic signed [ExpW-1:0] exp_t;
  typedef logic [FrameW-1:0] frame_t;

  // Frame layout: the product sits at bits 50:3, the unshifted addend at bits 76:53.
  // Bit 0 only ever holds a jammed sticky bit, so it is always below the round bit.
  localparam int unsigned ProdLsb = 3;
  localparam exp_t AlignBias = exp_t'(27);

  // UNPACK
  typedef struct packed {
    logic            sign;
    logic [SigW-1:0] sig;
    logic [7:0]      exp;       // biased, subnormals read as one
    logic            zero;
    logic            infinity;
    logic            nan;
  } operand_t;

  function automatic operand_t unpack(logic [31:0] x);
    operand_t op;
    op.sign = x[31];
    op.sig = {x[30:23] != 8'd0, x[22:0]};
    op.exp = (x[30:23] == 8'd0) ? 8'd1 : x[30:23];
    op.zero = (x[30:0] == 31'd0);
    op.infinity = (x[30:23] == 8'hFF) && (x[22:0] == 23'd0);
    op.nan = (x[30:23] == 8'hFF) && (x[22:0] != 23'd0);
    return op;
  endfunction

  operand_t op_a;
  operand_t op_b;
  operand_t op_c;

  assign op_a = unpack(a_i);
  assign op_b = unpack(b_i);
  assign op_c = unpack(c_i);

  // STAGE 1: SPECIALS, EXPONENTS, PARTIAL PRODUCTS
  logic        prod_sign;
  logic        prod_zero;
  logic        prod_inf;
  logic        is_nan;
  logic        is_special;
  logic [31:0] special_value;
  exp_t        prod_exp;
  exp_t        align_dist;
  logic        prod_frame;

  assign prod_sign = op_a.sign ^ op_b.sign;
  assign prod_zero = op_a.zero || op_b.zero;
  assign prod_inf = op_a.infinity || op_b.infinity;
  assign is_nan = op_a.nan || op_b.nan || op_c.nan || (prod_inf && prod_zero) ||
      (prod_inf && op_c.infinity && (prod_sign != op_c.sign));
  assign is_special = is_nan || prod_inf || op_c.infinity;

  always_comb begin
    if (is_nan) begin
      special_value = QuietNan;
    end else if (prod_inf) begin
      special_value = {prod_sign, 8'hFF, 23'd0};
    end else begin
      special_value = {op_c.sign, 8'hFF, 23'd0};
    end
  end

  assign prod_exp   = exp_t'(op_a.exp) + exp_t'(op_b.exp) - exp_t'(127);
  assign align_dist = prod_exp - exp_t'(op_c.exp) + AlignBias;
  // A zero product, or one that lies wholly below the addend, leaves the frame on the addend.
  assign prod_frame = !prod_zero && (align_dist >= 0);

  logic                  s1_valid_q;
  logic                  s1_special_q;
  logic [          31:0] s1_special_value_q;
  logic                  s1_prod_sign_q;
  logic                  s1_add_sign_q;
  logic                  s1_prod_frame_q;
  logic                  s1_prod_jam_q;
  exp_t                  s1_frame_exp_q;
  logic [    ShiftW-1:0] s1_align_q;
  logic [      SigW-1:0] s1_add_sig_q;
  logic [SigW+HalfW-1:0] s1_pp_lo_q;
  logic [SigW+HalfW-1:0] s1_pp_hi_q;

  always_ff @(posedge clk_i) begin
    s1_special_q       <= is_special;
    s1_special_value_q <= special_value;
    s1_prod_sign_q     <= prod_sign;
    s1_add_sign_q      <= op_c.sign;
    s1_prod_frame_q    <= prod_frame;
    s1_prod_jam_q      <= !prod_zero && !prod_frame;
    s1_frame_exp_q     <= prod_frame ? (prod_exp + AlignBias) : exp_t'(op_c.exp);
    if (!prod_frame) begin
      s1_align_q <= '0;
    end else if (align_dist > exp_t'(MaxAlign)) begin
      s1_align_q <= ShiftW'(MaxAlign);
    end else begin
      s1_align_q <= ShiftW'(align_dist);
    end
    s1_add_sig_q <= op_c.zero ? '0 : op_c.sig;
    s1_pp_lo_q   <= (SigW + HalfW)'(op_a.sig) * (SigW + HalfW)'(op_b.sig[HalfW-1:0]);
    s1_pp_hi_q   <= (SigW + HalfW)'(op_a.sig) * (SigW + HalfW)'(op_b.sig[SigW-1:HalfW]);
  end

  // STAGE 2: PRODUCT SUM AND ADDEND ALIGNMENT
  logic   [ ProdW-1:0] product;
  logic   [AlignW-1:0] add_aligned;
  frame_t              frame_x;
  frame_t              frame_y;

  assign product = ProdW'(s1_pp_lo_q) + (ProdW'(s1_pp_hi_q) << HalfW);
  assign add_aligned = {1'b0, s1_add_sig_q, (AlignW - SigW - 1)'(0)} >> s1_align_q;

  always_comb begin
    if (s1_prod_frame_q) begin
      frame_x = frame_t'(product) << ProdLsb;
    end else begin
      frame_x = frame_t'(s1_prod_jam_q);
    end
    frame_y = add_aligned[AlignW-1-:FrameW];
    frame_y[0] = frame_y[0] | (|add_aligned[SigW-1:0]);
  end

  logic          s2_valid_q;
  logic          s2_special_q;
  logic   [31:0] s2_special_value_q;
  logic          s2_prod_sign_q;
  logic          s2_add_sign_q;
  exp_t          s2_frame_exp_q;
  frame_t        s2_x_q;
  frame_t        s2_y_q;

  always_ff @(posedge clk_i) begin
    s2_special_q       <= s1_special_q;
    s2_special_value_q <= s1_special_value_q;
    s2_prod_sign_q     <= s1_prod_sign_q;
    s2_add_sign_q      <= s1_add_sign_q;
    s2_frame_exp_q     <= s1_frame_exp_q;
    s2_x_q             <= frame_x;
    s2_y_q             <= frame_y;
  end

  // STAGE 3: ADD OR SUBTRACT
  logic              subtract;
  logic   [FrameW:0] diff_xy;
  frame_t            diff_yx;
  frame_t            sum_mag;
  logic              sum_sign;

  assign subtract = s2_prod_sign_q ^ s2_add_sign_q;
  assign diff_xy  = {1'b0, s2_x_q} - {1'b0, s2_y_q};
  assign diff_yx  = s2_y_q - s2_x_q;

  always_comb begin
    if (!subtract) begin
      sum_mag  = s2_x_q + s2_y_q;
      sum_sign = s2_prod_sign_q;
    end else if (!diff_xy[FrameW]) begin
      sum_mag  = diff_xy[FrameW-1:0];
      sum_sign = s2_prod_sign_q;
    end else begin
      sum_mag  = diff_yx;
      sum_sign = s2_add_sign_q;
    end
  end

  logic          s3_valid_q;
  logic          s3_special_q;
  logic   [31:0] s3_special_value_q;
  logic          s3_sign_q;
  logic          s3_zero_sign_q;
  exp_t          s3_frame_exp_q;
  frame_t        s3_sum_q;

  always_ff @(posedge clk_i) begin
    s3_special_q       <= s2_special_q;
    s3_special_value_q <= s2_special_value_q;
    s3_sign_q          <= sum_sign;
    s3_zero_sign_q     <= s2_prod_sign_q & s2_add_sign_q;
    s3_frame_exp_q     <= s2_frame_exp_q;
    s3_sum_q           <= sum_mag;
  end

  // STAGE 4: NORMALIZE
  // The left shift stops at the subnormal boundary, which the frame exponent marks.
  logic   [LzcW-1:0] lead_zeros;
  exp_t              norm_shift;
  exp_t              exp_base;
  frame_t            normalized;

  omp_lzc #(
      .Width(FrameW)
  ) u_lzc (
      .data_i (s3_sum_q),
      .count_o(lead_zeros)
  );


  assign norm_shift = (exp_t'(lead_zeros) < s3_frame_exp_q) ? exp_t'(lead_zeros) : s3_frame_exp_q;
  assign exp_base   = s3_frame_exp_q - norm_shift;
  assign normalized = s3_sum_q << norm_shift[LzcW-1:0];

  logic          s4_valid_q;
  logic          s4_special_q;
  logic   [31:0] s4_special_value_q;
  logic          s4_sign_q;
  logic          s4_zero_q;
  logic          s4_zero_sign_q;
  logic   [ 9:0] s4_exp_base_q;
  frame_t        s4_norm_q;

  always_ff @(posedge clk_i) begin
    s4_special_q       <= s3_special_q;
    s4_special_value_q <= s3_special_value_q;
    s4_sign_q          <= s3_sign_q;
    s4_zero_q          <= (s3_sum_q == '0);
    s4_zero_sign_q     <= s3_zero_sign_q;
    s4_exp_base_q      <= exp_base[9:0];
    s4_norm_q          <= normalized;
  end

  // STAGE 5: ROUND AND PACK
  // The hidden bit lands on the exponent field, so a rounding carry moves the exponent and
  // a subnormal that rounds up becomes the smallest normal on its own.
  logic [ SigW-1:0] mantissa;
  logic             round_bit;
  logic             sticky_bit;
  logic             round_up;
  logic [PackW-1:0] packed_sum;
  logic             overflow;
  logic [     31:0] result_d;

  assign mantissa   = s4_norm_q[FrameW-1-:SigW];
  assign round_bit  = s4_norm_q[FrameW-1-SigW];
  assign sticky_bit = |s4_norm_q[FrameW-2-SigW:0];
  assign round_up   = round_bit && (sticky_bit || mantissa[0]);
  assign packed_sum = {s4_exp_base_q, 23'd0} + PackW'(mantissa) + PackW'(round_up);
  assign overflow   = (packed_sum[PackW-1:23] >= 10'd255);

  always_comb begin
    if (s4_special_q) begin
      result_d = s4_special_value_q;
    end else if (s4_zero_q) begin
      result_d = {s4_zero_sign_q, 31'd0};
    end else if (overflow) begin
      result_d = {s4_sign_q, 8'hFF, 23'd0};
    end else begin
      result_d = {s4_sign_q, packed_sum[30:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    result_o <= result_d;
  end

  // VALID PIPE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      valid_o    <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      valid_o    <= s4_valid_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_exp_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_special_q |-> s3_frame_exp_q > 0);
  a_base_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_special_q |-> exp_base >= 0 && exp_base < exp_t'(512));
  a_nan_canonical :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && (result_o[30:23] == 8'hFF) && (result_o[22:0] != '0) |-> result_o == QuietNan);
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(result_o));
`endif

endmodule
