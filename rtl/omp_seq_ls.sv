// LS operations of the sequencer: R, z and pivot from the tree sums, and back substitution.
module omp_seq_ls
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // array job
    input  ring_idx_t               ring_idx_i,
    input  logic                    rset_i,
    input  logic        [   KW-1:0] col_i,                  // column of the atom in progress
    input  logic        [AtomW-1:0] atom_i,
    input  logic signed [  ErW-1:0] er_i,
    input  logic                    sum_enable_i,           // sums belong to a live job
    input  logic                    column_start_i,         // new column, R writer restarts
    input  logic                    flush_i,                // drop the array job's pending ops
    // tree sums
    input  logic                    sum_valid_i,
    input  cplx_sum_t               sum_i,
    input  logic        [     15:0] sum_tag_i,
    // back substitution of a finished job
    input  logic                    bs_req_i,
    input  ring_idx_t               bs_ring_idx_i,
    input  logic                    bs_rset_i,
    input  logic        [   KW-1:0] bs_support_i,
    input  logic        [     31:0] bs_energy_i,
    input  logic                    bs_cancel_i,            // kill of the job whose op still waits
    output logic                    bs_pending_o,
    output ring_idx_t               bs_pending_ring_idx_o,
    output logic                    bs_queued_o,            // solve op here or in the output
    output logic                    job_idle_o,             // no op of the array job waits
    output logic                    pivot_owed_o,           // pivot op sent, its result not back
    // LS unit
    output logic                    op_valid_o,
    input  logic                    op_ready_i,
    output omp_ls_op_t              op_o,
    input  logic                    pivot_valid_i
);

  localparam int unsigned RW = OpW + 1;  // c1 + c2
  localparam int unsigned WideW = SumW + 1;
  localparam int unsigned RoundShift = 15;
  localparam logic signed [9:0] RExponent = -10'sd16;
  localparam logic signed [9:0] NormExponent = -10'sd32;

  typedef logic signed [WideW-1:0] wide_t;

  function automatic logic signed [OpW-1:0] coef_round(logic signed [SumW-1:0] x);
    wide_t rounded;
    rounded = (wide_t'(x) + wide_t'(1 << (RoundShift - 1))) >>> RoundShift;
    if (rounded > wide_t'((1 << (OpW - 1)) - 1)) begin
      return OpW'((1 << (OpW - 1)) - 1);
    end else if (rounded < -wide_t'(1 << (OpW - 1))) begin
      return OpW'(-(1 << (OpW - 1)));
    end
    return OpW'(rounded);
  endfunction

  // SUM DECODE
  omp_sum_tag_e           sum_kind;
  logic         [ KW-1:0] sum_col;
  logic signed  [OpW-1:0] coef_re;
  logic signed  [OpW-1:0] coef_im;
  logic                   sum_take;

  assign sum_kind = omp_sum_tag_e'(sum_tag_i[15:12]);
  assign sum_col  = sum_tag_i[KW-1:0];
  assign coef_re  = coef_round(sum_i.re);
  assign coef_im  = coef_round(sum_i.im);
  assign sum_take = sum_valid_i && sum_enable_i;

  // R COEFFICIENTS
  // Entry j holds c1(j) after the MGS pass and c1(j) + c2(j) after reorthogonalization.
  typedef struct packed {
    logic signed [RW-1:0] im;
    logic signed [RW-1:0] re;
  } r_entry_t;

  r_entry_t [Cfg.k_max-1:0] r_q;
  logic     [       KW-1:0] r_avail_q;  // entries complete
  logic     [       KW-1:0] r_next_q;  // next entry to send

  always_ff @(posedge clk_i) begin
    if (sum_take && sum_kind == SumTagC1) begin
      r_q[sum_col].re <= RW'(coef_re);
      r_q[sum_col].im <= RW'(coef_im);
    end else if (sum_take && sum_kind == SumTagC2) begin
      r_q[sum_col].re <= r_q[sum_col].re + RW'(coef_re);
      r_q[sum_col].im <= r_q[sum_col].im + RW'(coef_im);
    end
  end

  logic unused_tag_bits;
  assign unused_tag_bits = ^sum_tag_i[11:KW];

  // PENDING OPS
  logic        [   KW-1:0] r_col_q;
  logic                    pivot_pend_q;
  logic        [ SumW-1:0] pivot_s_q;
  logic        [   KW-1:0] pivot_col_q;
  logic                    z_pend_q;
  logic        [   KW-1:0] z_col_q;
  logic        [AtomW-1:0] z_atom_q;
  logic signed [  OpW-1:0] z_re_q;
  logic signed [  OpW-1:0] z_im_q;
  logic signed [  ErW-1:0] z_er_q;
  logic                    bs_pend_q;
  ring_idx_t               bs_ring_idx_q;
  logic                    bs_rset_q;
  logic        [   KW-1:0] bs_support_q;
  logic        [     31:0] bs_energy_q;
  logic                    pivot_owed_q;

  // OUTPUT SELECT
  // A back substitution waiting here belongs to an older job than every other op.
  logic                    out_free;
  logic                    send_bs;
  logic                    send_r;
  logic                    send_pivot;
  logic                    send_z;
  omp_ls_op_t              next_op;

  assign out_free   = !op_valid_o || op_ready_i;
  assign send_bs    = out_free && bs_pend_q;
  assign send_r     = out_free && !bs_pend_q && r_next_q < r_avail_q;
  assign send_pivot = out_free && !bs_pend_q && !send_r && pivot_pend_q;
  assign send_z     = out_free && !bs_pend_q && !send_r && !pivot_pend_q && z_pend_q;

  always_comb begin
    next_op          = '0;
    next_op.ring_idx = ring_idx_i;
    next_op.rset     = rset_i;
    if (bs_pend_q) begin
      next_op.kind     = LsBacksub;
      next_op.ring_idx = bs_ring_idx_q;
      next_op.rset     = bs_rset_q;
      next_op.support  = bs_support_q;
      next_op.energy   = bs_energy_q;
    end else if (r_next_q < r_avail_q) begin
      next_op.kind     = LsStoreR;
      next_op.col      = r_col_q;
      next_op.row      = r_next_q;
      next_op.value.re = SumW'(r_q[r_next_q].re);
      next_op.value.im = SumW'(r_q[r_next_q].im);
      next_op.exponent = RExponent;
    end else if (pivot_pend_q) begin
      next_op.kind     = LsPivot;
      next_op.col      = pivot_col_q;
      next_op.value.re = pivot_s_q;
      next_op.exponent = NormExponent;
    end else begin
      next_op.kind     = LsStoreZ;
      next_op.col      = z_col_q;
      next_op.atom     = z_atom_q;
      next_op.value.re = SumW'(z_re_q);
      next_op.value.im = SumW'(z_im_q);
      next_op.exponent = 10'(z_er_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_o    <= 1'b0;
      op_o          <= '0;
      r_avail_q     <= '0;
      r_next_q      <= '0;
      r_col_q       <= '0;
      pivot_pend_q  <= 1'b0;
      pivot_s_q     <= '0;
      pivot_col_q   <= '0;
      z_pend_q      <= 1'b0;
      z_col_q       <= '0;
      z_atom_q      <= '0;
      z_re_q        <= '0;
      z_im_q        <= '0;
      z_er_q        <= '0;
      bs_pend_q     <= 1'b0;
      bs_ring_idx_q <= '0;
      bs_rset_q     <= 1'b0;
      bs_support_q  <= '0;
      bs_energy_q   <= '0;
      pivot_owed_q  <= 1'b0;
    end else begin
      // output register
      if (send_bs || send_r || send_pivot || send_z) begin
        op_valid_o <= 1'b1;
        op_o       <= next_op;
      end else if (op_ready_i) begin
        op_valid_o <= 1'b0;
      end

      // R writer
      if (column_start_i || flush_i) begin
        r_avail_q <= '0;
        r_next_q  <= '0;
        r_col_q   <= col_i;
      end else begin
        if (sum_take && sum_kind == SumTagC2) begin
          r_avail_q <= sum_col + 1'b1;
        end
        if (send_r) begin
          r_next_q <= r_next_q + 1'b1;
        end
      end

      // pivot and z
      if (flush_i) begin
        pivot_pend_q <= 1'b0;
        z_pend_q     <= 1'b0;
      end else begin
        if (sum_take && sum_kind == SumTagNorm) begin
          pivot_pend_q <= 1'b1;
          pivot_s_q    <= sum_i.re;
          pivot_col_q  <= col_i;
        end else if (send_pivot) begin
          pivot_pend_q <= 1'b0;
        end
        if (sum_take && sum_kind == SumTagZ) begin
          z_pend_q <= 1'b1;
          z_re_q   <= coef_re;
          z_im_q   <= coef_im;
          z_er_q   <= er_i;
          z_col_q  <= col_i;
          z_atom_q <= atom_i;
        end else if (send_z) begin
          z_pend_q <= 1'b0;
        end
      end

      // A pivot op in the output register stays there through a flush until the LS unit takes
      // it, so its result is owed from here on, also to a killed job.
      if (send_pivot) begin
        pivot_owed_q <= 1'b1;
      end else if (pivot_valid_i) begin
        pivot_owed_q <= 1'b0;
      end

      // back substitution
      if (bs_req_i) begin
        bs_pend_q     <= 1'b1;
        bs_ring_idx_q <= bs_ring_idx_i;
        bs_rset_q     <= bs_rset_i;
        bs_support_q  <= bs_support_i;
        bs_energy_q   <= bs_energy_i;
      end else if (send_bs || bs_cancel_i) begin
        bs_pend_q <= 1'b0;
      end
    end
  end

  assign bs_pending_o = bs_pend_q;
  assign bs_pending_ring_idx_o = bs_ring_idx_q;
  assign bs_queued_o = bs_pend_q || (op_valid_o && op_o.kind == LsBacksub);
  assign job_idle_o = !pivot_pend_q && !z_pend_q && r_next_q >= r_avail_q;
  assign pivot_owed_o = pivot_owed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ));

  a_one_back_substitution :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bs_req_i |-> !bs_pend_q)
  else $error("second back substitution while one waits");

  a_no_pivot_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_take && sum_kind == SumTagNorm |-> !pivot_pend_q);

  a_no_z_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_take && sum_kind == SumTagZ |-> !z_pend_q);

  a_pivot_result_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pivot_valid_i |-> pivot_owed_q)
  else $error("pivot result with no pivot op sent");

  a_one_pivot_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_pivot |-> !pivot_owed_q)
  else $error("pivot op sent while the previous result is owed");

  a_c2_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_take && sum_kind == SumTagC2 && !column_start_i |-> sum_col == r_avail_q)
  else $error("reorthogonalization coefficients out of order");

  a_column_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_start_i |-> r_next_q >= r_avail_q)
  else $error("R writer still busy at the next column");
`endif

endmodule
