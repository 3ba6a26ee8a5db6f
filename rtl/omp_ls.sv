// LS unit: conversions, pivot test, R and z store, back substitution and result sets.
module omp_ls
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      op_valid_i,
    output logic                      op_ready_o,
    input  omp_ls_op_t                op_i,
    input  omp_tune_t                 tune_i,
    output logic                      pivot_valid_o,
    output omp_pivot_t                pivot_o,
    output logic                      bs_busy_o,
    output logic                      bs_done_valid_o,
    output ring_idx_t                 bs_done_ring_idx_o,
    input  logic                      kill_valid_i,
    input  ring_idx_t                 kill_ring_idx_i,
    input  logic                      rd_set_i,
    input  logic          [   KW-1:0] rd_index_i,
    output logic          [AtomW-1:0] rd_atom_o,
    output logic          [     63:0] rd_coef_o,
    output logic          [     31:0] rd_energy_o,
    output logic                      ecc_valid_o,
    output omp_ecc_flag_t             ecc_o
);

  localparam int unsigned KMax = Cfg.k_max;
  localparam int unsigned IdxW = (KMax > 1) ? $clog2(KMax) : 1;
  // R is kept as the upper triangle with the diagonal, column by column:
  // R(row, col) is at col * (col + 1) / 2 + row.
  localparam int unsigned RDepth = KMax * (KMax + 1) / 2;
  localparam int unsigned RAddrW = $clog2(RDepth);
  localparam int unsigned TriW = 2 * KW;
  localparam int unsigned CodeW = 39;
  localparam int unsigned RWordW = 2 * CodeW;  // imaginary codeword above the real one

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RAddrW-1:0] raddr_t;

  function automatic logic [TriW-1:0] tri_base(logic [KW-1:0] col);
    logic [TriW-1:0] product;
    product = TriW'(col) * (TriW'(col) + 1'b1);
    return product >> 1;
  endfunction

  // OP INTAKE
  logic op_take;
  logic pivot_busy_q;
  logic bs_pending_q;  // a solve was taken and has not finished
  logic engine_busy;
  logic engine_done;

  assign op_take = op_valid_i && op_ready_o;

  // Ops that carry a value go through the two converters. The others ride beside them,
  // so every op reaches the stores in the order it was taken.
  typedef struct packed {
    omp_ls_kind_e     kind;
    logic             rset;
    idx_t             col;
    raddr_t           r_addr;
    logic [AtomW-1:0] atom;
    logic [KW-1:0]    support;
    raddr_t           last_base;
    logic [31:0]      energy;
  } side_t;

  side_t side_in;

  always_comb begin
    side_in.kind      = op_i.kind;
    side_in.rset      = op_i.rset;
    side_in.col       = idx_t'(op_i.col);
    side_in.r_addr    = raddr_t'(tri_base(op_i.col) + TriW'(op_i.row));
    side_in.atom      = op_i.atom;
    side_in.support   = op_i.support;
    side_in.last_base = raddr_t'(tri_base(op_i.support - 1'b1));
    side_in.energy    = op_i.energy;
  end

  // CONVERSION
  logic        cvt_re_valid;
  logic        cvt_im_valid;
  logic [31:0] cvt_re;
  logic [31:0] cvt_im;

  omp_fp32_from_int u_cvt_re (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (op_take),
      .value_i   (op_i.value.re),
      .exponent_i(op_i.exponent),
      .valid_o   (cvt_re_valid),
      .result_o  (cvt_re)
  );

  omp_fp32_from_int u_cvt_im (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (op_take),
      .value_i   (op_i.value.im),
      .exponent_i(op_i.exponent),
      .valid_o   (cvt_im_valid),
      .result_o  (cvt_im)
  );

  side_t [CvtLatency-1:0] side_q;
  logic  [CvtLatency-1:0] side_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[CvtLatency-2:0], op_take};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q <= {side_q[CvtLatency-2:0], side_in};
  end

  side_t out_side;
  logic  out_valid;
  logic  out_pivot;
  logic  out_store_r;
  logic  out_store_z;
  logic  out_solve;

  assign out_side    = side_q[CvtLatency-1];
  assign out_valid   = side_valid_q[CvtLatency-1];
  assign out_pivot   = out_valid && (out_side.kind == LsPivot);
  assign out_store_r = out_valid && (out_side.kind == LsStoreR);
  assign out_store_z = out_valid && (out_side.kind == LsStoreZ);
  assign out_solve   = out_valid && (out_side.kind == LsBacksub);

  // PIVOT TEST
  // s and the threshold are both non-negative in normal use, so their bit patterns
  // order like their values; a negative s is below any positive threshold.
  logic        pivot_reject;
  logic        rsqrt_start;
  logic        rsqrt_ready;
  logic        rsqrt_valid;
  logic [31:0] rsqrt_value;
  logic [31:0] pivot_s_q;
  idx_t        pivot_col_q;

  assign pivot_reject = cvt_re[31] || (cvt_re[30:0] < tune_i.pivot_threshold[30:0]);
  assign rsqrt_start  = out_pivot && !pivot_reject;

  omp_fp32_rsqrt u_rsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (rsqrt_start),
      .ready_o (rsqrt_ready),
      .s_i     (cvt_re),
      .valid_o (rsqrt_valid),
      .result_o(rsqrt_value)
  );

  always_ff @(posedge clk_i) begin
    if (rsqrt_start) begin
      pivot_s_q   <= cvt_re;
      pivot_col_q <= out_side.col;
    end
  end

  // LANE SCALE
  // The 24-bit significand is rounded half up to 17 bits; a carry out to 2^17 is folded
  // back into the exponent.
  logic [   17:0] scale_round;
  logic [OpW-1:0] scale_mant;
  logic [    8:0] scale_exp;  // biased
  logic [    8:0] scale_shift;

  assign scale_round = 18'((25'({1'b1, rsqrt_value[22:0]}) + 25'd64) >> 7);
  always_comb begin
    if (scale_round[17]) begin
      scale_mant = OpW'(1) << 16;
      scale_exp  = {1'b0, rsqrt_value[30:23]} + 9'd1;
    end else begin
      scale_mant = scale_round;
      scale_exp  = {1'b0, rsqrt_value[30:23]};
    end
  end
  assign scale_shift = 9'd144 - scale_exp;  // 17 - (exp - 127)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_valid_o <= 1'b0;
      pivot_o       <= '0;
    end else begin
      pivot_valid_o <= 1'b0;
      if (out_pivot && pivot_reject) begin
        pivot_valid_o <= 1'b1;
        pivot_o       <= '0;
        pivot_o.s     <= cvt_re;
      end else if (rsqrt_valid) begin
        pivot_valid_o    <= 1'b1;
        pivot_o.accept   <= 1'b1;
        pivot_o.s        <= pivot_s_q;
        pivot_o.rsqrt    <= rsqrt_value;
        pivot_o.rs_mant  <= scale_mant;
        pivot_o.rs_shift <= scale_shift[ShiftW-1:0];
      end
    end
  end

  // R STORE
  // Each component is kept as its own SECDED codeword. The read data is decoded in the
  // cycle it leaves the RAM, ahead of the operand registers of the solve.
  logic                ram_en;
  logic                ram_we;
  raddr_t              ram_addr;
  logic                bs_ram_en;
  raddr_t              bs_ram_addr;
  logic   [RWordW-1:0] ram_wdata;
  logic   [RWordW-1:0] ram_rcode;
  logic   [      63:0] ram_rdata;
  logic   [       1:0] ram_use;  // components the solve takes from the read data
  logic   [       1:0] ram_corrected;
  logic   [       1:0] ram_uncorrectable;

  assign ram_en   = out_store_r || bs_ram_en;
  assign ram_we   = out_store_r;
  assign ram_addr = out_store_r ? out_side.r_addr : bs_ram_addr;

  omp_secded_enc u_enc_re (
      .data_i(cvt_re),
      .code_o(ram_wdata[CodeW-1:0])
  );

  omp_secded_enc u_enc_im (
      .data_i(cvt_im),
      .code_o(ram_wdata[RWordW-1:CodeW])
  );

  omp_ram_sp #(
      .Depth(RDepth),
      .Width(RWordW)
  ) u_r_store (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rcode)
  );

  omp_secded_dec u_dec_re (
      .code_i         (ram_rcode[CodeW-1:0]),
      .data_o         (ram_rdata[31:0]),
      .corrected_o    (ram_corrected[0]),
      .uncorrectable_o(ram_uncorrectable[0])
  );

  omp_secded_dec u_dec_im (
      .code_i         (ram_rcode[RWordW-1:CodeW]),
      .data_o         (ram_rdata[63:32]),
      .corrected_o    (ram_corrected[1]),
      .uncorrectable_o(ram_uncorrectable[1])
  );

  // Z, ACCUMULATORS AND RECIPROCAL DIAGONAL
  // The solve updates z in place; the next job writes z again before it solves.
  logic [KMax-1:0][63:0] z_q;
  logic [KMax-1:0][31:0] inv_q;
  idx_t                  acc_rd_idx;
  logic                  acc_we;
  idx_t                  acc_wr_idx;
  logic [    63:0]       acc_wdata;

  always_ff @(posedge clk_i) begin
    if (out_store_z) begin
      z_q[out_side.col] <= {cvt_im, cvt_re};
    end else if (acc_we) begin
      z_q[acc_wr_idx] <= acc_wdata;
    end
    if (rsqrt_valid) begin
      inv_q[pivot_col_q] <= rsqrt_value;
    end
  end

  // BACK SUBSTITUTION
  logic             engine_kill;
  logic             kill_pending_solve;
  logic             solve_killed_q;  // the solve was named by a kill before it started
  ring_idx_t        solve_ring_q;
  logic             solve_rset_q;
  logic             x_we;
  idx_t             x_idx;
  logic      [63:0] x_data;

  // A kill that names the job of a queued or running solve abandons it. Nothing more is
  // issued, results still in the FMAs are dropped, and bs_done still pulses once the pipes
  // are empty, so the sequencer retires the job as usual. A pivot in flight always finishes.
  assign kill_pending_solve = kill_valid_i && bs_pending_q && (kill_ring_idx_i == solve_ring_q);
  assign engine_kill = (out_solve && solve_killed_q) ||
      ((out_solve || engine_busy) && kill_pending_solve);

  omp_ls_backsub #(
      .KMax  (KMax),
      .RAddrW(RAddrW)
  ) u_backsub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (out_solve),
      .support_i   (out_side.support),
      .last_base_i (out_side.last_base),
      .kill_i      (engine_kill),
      .busy_o      (engine_busy),
      .done_o      (engine_done),
      .ram_en_o    (bs_ram_en),
      .ram_addr_o  (bs_ram_addr),
      .ram_rdata_i (ram_rdata),
      .ram_use_o   (ram_use),
      .acc_rd_idx_o(acc_rd_idx),
      .acc_rdata_i (z_q[acc_rd_idx]),
      .inv_rdata_i (inv_q[acc_rd_idx]),
      .acc_we_o    (acc_we),
      .acc_wr_idx_o(acc_wr_idx),
      .acc_wdata_o (acc_wdata),
      .x_we_o      (x_we),
      .x_idx_o     (x_idx),
      .x_data_o    (x_data)
  );

  // RESULT SETS
  logic [1:0][KMax-1:0][AtomW-1:0] res_atom_q;
  logic [1:0][KMax-1:0][     63:0] res_coef_q;
  logic [1:0][    31:0]            res_energy_q;

  always_ff @(posedge clk_i) begin
    if (out_store_z) begin
      res_atom_q[out_side.rset][out_side.col] <= out_side.atom;
    end
    if (out_solve) begin
      res_energy_q[out_side.rset] <= out_side.energy;
    end
    if (x_we) begin
      res_coef_q[solve_rset_q][x_idx] <= x_data;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_atom_o   <= res_atom_q[rd_set_i][idx_t'(rd_index_i)];
    rd_coef_o   <= res_coef_q[rd_set_i][idx_t'(rd_index_i)];
    rd_energy_o <= res_energy_q[rd_set_i];
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_ready_o         <= 1'b0;
      pivot_busy_q       <= 1'b0;
      bs_pending_q       <= 1'b0;
      solve_ring_q       <= '0;
      solve_rset_q       <= 1'b0;
      solve_killed_q     <= 1'b0;
      bs_done_valid_o    <= 1'b0;
      bs_done_ring_idx_o <= '0;
    end else begin
      bs_done_valid_o <= 1'b0;

      if (op_take && op_i.kind == LsPivot) begin
        pivot_busy_q <= 1'b1;
      end else if ((out_pivot && pivot_reject) || rsqrt_valid) begin
        pivot_busy_q <= 1'b0;
      end

      if (op_take && op_i.kind == LsBacksub) begin
        solve_killed_q <= kill_valid_i && (kill_ring_idx_i == op_i.ring_idx);
      end else if (out_solve) begin
        solve_killed_q <= 1'b0;
      end else if (kill_pending_solve) begin
        solve_killed_q <= 1'b1;
      end

      if (op_take && op_i.kind == LsBacksub) begin
        bs_pending_q <= 1'b1;
        solve_ring_q <= op_i.ring_idx;
        solve_rset_q <= op_i.rset;
      end else if (engine_done) begin
        bs_pending_q       <= 1'b0;
        bs_done_valid_o    <= 1'b1;
        bs_done_ring_idx_o <= solve_ring_q;
      end

      // Ready drops in the cycle after a pivot or a solve is taken and comes back in
      // the cycle after it has finished.
      op_ready_o <= !(op_take && op_i.kind inside {LsPivot, LsBacksub}) &&
          !(pivot_busy_q && !((out_pivot && pivot_reject) || rsqrt_valid)) &&
          !(bs_pending_q && !engine_done);
    end
  end

  assign bs_busy_o = bs_pending_q;

  // R STORE ECC FLAGS
  // Every row read of a solve is flagged on both words, although a step takes only one
  // component, so a faulty word counts once per read as the error counters require.
  logic ram_flag_corrected;
  logic ram_flag_uncorrectable;

  assign ram_flag_corrected     = |ram_use && |ram_corrected;
  assign ram_flag_uncorrectable = |ram_use && |ram_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      ecc_valid_o <= ram_flag_corrected || ram_flag_uncorrectable;
      if (ram_flag_corrected || ram_flag_uncorrectable) begin
        ecc_o.corrected     <= ram_flag_corrected;
        ecc_o.uncorrectable <= ram_flag_uncorrectable;
        ecc_o.ring_idx      <= solve_ring_q;
      end
    end
  end

  // Only the pivot threshold is used, and result indices stop at K_MAX.
  logic unused_inputs;
  assign unused_inputs = ^{tune_i.reject_limit, tune_i.stall_ratio, rd_index_i};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CvtLatency >= 2)
    else $fatal(1, "the op sideband needs at least two conversion stages");
  end

  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_i && !op_ready_o |=> op_valid_i && $stable(
      op_i
  ));
  a_op_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_take |-> op_i.kind inside {LsNop, LsPivot, LsStoreR, LsStoreZ, LsBacksub});
  a_col_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_take && op_i.kind inside {LsPivot, LsStoreR, LsStoreZ} |-> 32'(op_i.col) < KMax);
  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_take && op_i.kind == LsStoreR |-> op_i.row <= op_i.col);
  a_support_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_take && op_i.kind == LsBacksub |-> 32'(op_i.support) <= KMax);
  a_threshold_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_pivot |-> !tune_i.pivot_threshold[31] && tune_i.pivot_threshold[30:23] != 8'd0);
  a_rsqrt_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsqrt_start |-> rsqrt_ready);
  a_shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsqrt_valid |-> scale_shift >= 9'd1 && scale_shift <= 9'd23);
  a_converters_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cvt_re_valid == cvt_im_valid && cvt_re_valid == out_valid);
  a_one_pivot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_take && op_i.kind == LsPivot |-> !pivot_busy_q);
  a_solve_owns_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      engine_busy |-> !out_store_r && !out_store_z && !out_pivot);
  a_done_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_done |-> bs_pending_q);
  a_ecc_flag_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_o |-> ecc_o.corrected || ecc_o.uncorrectable);
  a_ecc_flag_during_solve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_valid_o |-> $past(
      bs_pending_q
  ) && $past(
      solve_ring_q
  ) == ecc_o.ring_idx);
  a_ecc_use_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_use != '0 |-> $past(
      bs_ram_en
  ) && !$past(
      ram_we
  ));
`endif

endmodule
