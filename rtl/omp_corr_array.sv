// Correlation array: complex MAC lanes, adder tree, tree-output squarer and the running argmax.
module omp_corr_array
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         op_valid_i,
    input  omp_lane_op_t                 op_i,
    input  cplx_op_t     [Cfg.lanes-1:0] a_i,
    input  cplx_op_t     [Cfg.lanes-1:0] b_i,
    input  logic         [Cfg.lanes-1:0] lane_mask_i,
    output logic                         prod_valid_o,
    output cplx_prod_t   [Cfg.lanes-1:0] prod_o,
    output cplx_acc_t    [Cfg.lanes-1:0] acc_o,
    output logic                         sum_valid_o,
    output cplx_sum_t                    sum_o,
    output logic         [         15:0] sum_tag_o,
    output logic                         best_valid_o,
    output logic                         best_found_o,
    output logic         [    AtomW-1:0] best_atom_o,
    output logic         [     MagW-1:0] best_mag_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned IndexW = $clog2(Lanes);
  localparam int unsigned TagW = 16;

  // Both candidate paths meet the running compare in the cycle before the report.
  localparam int unsigned CompareStage = SearchLatency - 1;
  localparam int unsigned LaneSquareLatency = LaneMulLatency;  // op to lane magnitude
  localparam int unsigned ArgmaxLatency = CompareStage - LaneSquareLatency;
  localparam int unsigned DotSquareLatency = TreeLatency + 3;  // op to dot magnitude
  localparam int unsigned DotPad = CompareStage - DotSquareLatency;

  localparam int unsigned ScaledW = SumW + 1;  // fold sum and one rounding bit
  localparam logic signed [ScaledW-1:0] CorrMax = ScaledW'((1 << (OpW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] CorrMin = -ScaledW'(1 << (OpW - 1));

  // OP DECODE
  logic is_prod;
  logic is_mac;
  logic is_fold;
  logic is_square;
  logic is_dot_search;

  assign is_prod = op_valid_i && (op_i.kind == LaneMul || op_i.kind == LaneMac);
  assign is_mac = op_valid_i && op_i.kind == LaneMac;
  assign is_fold = op_valid_i && (op_i.kind == LaneDot || op_i.kind == LaneDotSearch);
  assign is_square = op_valid_i && op_i.kind == LaneSquare;
  assign is_dot_search = op_valid_i && op_i.kind == LaneDotSearch;

  // FRONT PIPELINE
  // products and fold control, up to the product register
  typedef struct packed {
    logic            prod;
    logic            fold;
    logic            first;
    logic            report;  // last fold of a plain DOT
    logic [TagW-1:0] tag;
  } front_t;

  front_t front_d;
  front_t front_1q;
  front_t front_2q;

  assign front_d = '{
          prod: is_prod,
          fold: is_fold,
          first: op_i.first,
          report: is_fold && !is_dot_search && op_i.last,
          tag: op_i.tag
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_1q <= '0;
      front_2q <= '0;
    end else begin
      front_1q <= front_d;
      front_2q <= front_1q;
    end
  end

  // SEARCH PIPELINE
  // one entry per op, so the running compare sees the ops in issue order
  typedef struct packed {
    logic              square;
    logic              dot_search_last;
    logic              new_search;
    logic              end_search;
    logic [AtomW-1:0]  atom;
    logic              atom_masked;
    logic [ShiftW-1:0] shift;
  } search_t;

  search_t                  search_d;
  search_t [CompareStage:1] search_q;

  assign search_d = '{
          square: is_square,
          dot_search_last: is_dot_search && op_i.last,
          new_search: op_valid_i && op_i.new_search,
          end_search: op_valid_i && op_i.end_search,
          atom: op_i.atom,
          atom_masked: op_i.atom_masked,
          shift: op_i.shift
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= '0;
    end else begin
      search_q[1] <= search_d;
      for (int unsigned i = 2; i <= CompareStage; i++) begin
        search_q[i] <= search_q[i-1];
      end
    end
  end

  // LANES
  logic [Lanes-1:0]           cand_valid;
  logic [Lanes-1:0][MagW-1:0] cand_mag;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    omp_lane u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .a_i         (a_i[l]),
        .b_i         (b_i[l]),
        .conj_i      (op_i.conj_a),
        .mac_i       (is_mac),
        .first_i     (op_i.first),
        .pass_end_i  (op_i.last),
        .square_i    (is_square),
        .shift_i     (op_i.shift),
        .mask_i      (lane_mask_i[l]),
        .prod_o      (prod_o[l]),
        .acc_o       (acc_o[l]),
        .cand_valid_o(cand_valid[l]),
        .cand_mag_o  (cand_mag[l])
    );
  end

  assign prod_valid_o = front_2q.prod;

  // ADDER TREE
  omp_adder_tree #(
      .Lanes  (Lanes),
      .Latency(TreeLatency - LaneMulLatency),
      .TagW   (TagW)
  ) u_adder_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (front_2q.fold),
      .first_i    (front_2q.first),
      .last_i     (front_2q.report),
      .tag_i      (front_2q.tag),
      .prod_i     (prod_o),
      .sum_valid_o(sum_valid_o),
      .sum_o      (sum_o),
      .sum_tag_o  (sum_tag_o)
  );

  // ARGMAX TREE
  logic              win_found;
  logic [IndexW-1:0] win_index;
  logic [  MagW-1:0] win_mag;

  omp_argmax_tree #(
      .Lanes  (Lanes),
      .Latency(ArgmaxLatency)
  ) u_argmax_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cand_valid),
      .mag_i  (cand_mag),
      .found_o(win_found),
      .index_o(win_index),
      .mag_o  (win_mag)
  );

  // DOT SEARCH SHIFT
  logic signed [ScaledW-1:0] dot_scaled_re_q;
  logic signed [ScaledW-1:0] dot_scaled_im_q;
  logic                      dot_scaled_valid_q;

  always_ff @(posedge clk_i) begin
    if (search_q[TreeLatency].dot_search_last) begin
      dot_scaled_re_q <= $signed({sum_o.re, 1'b0}) >>> search_q[TreeLatency].shift;
      dot_scaled_im_q <= $signed({sum_o.im, 1'b0}) >>> search_q[TreeLatency].shift;
    end
  end

  // DOT SEARCH ROUND AND SATURATE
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

  logic signed [OpW-1:0] dot_corr_re_q;
  logic signed [OpW-1:0] dot_corr_im_q;
  logic                  dot_corr_valid_q;

  always_ff @(posedge clk_i) begin
    if (dot_scaled_valid_q) begin
      dot_corr_re_q <= round_sat(dot_scaled_re_q);
      dot_corr_im_q <= round_sat(dot_scaled_im_q);
    end
  end

  // DOT SEARCH MAGNITUDE
  logic [MagW-1:0] dot_mag_d;
  logic [MagW-1:0] dot_mag_q;
  logic            dot_mag_valid_q;

  assign dot_mag_d = MagW'(dot_corr_re_q * dot_corr_re_q) + MagW'(dot_corr_im_q * dot_corr_im_q);

  always_ff @(posedge clk_i) begin
    if (dot_corr_valid_q) begin
      dot_mag_q <= dot_mag_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dot_scaled_valid_q <= 1'b0;
      dot_corr_valid_q   <= 1'b0;
      dot_mag_valid_q    <= 1'b0;
    end else begin
      dot_scaled_valid_q <= search_q[TreeLatency].dot_search_last;
      dot_corr_valid_q   <= dot_scaled_valid_q;
      dot_mag_valid_q    <= dot_corr_valid_q;
    end
  end

  // DOT SEARCH PAD
  logic            dot_cand_valid;
  logic [MagW-1:0] dot_cand_mag;

  if (DotPad == 0) begin : g_dot_no_pad
    assign dot_cand_valid = dot_mag_valid_q;
    assign dot_cand_mag   = dot_mag_q;
  end else begin : g_dot_pad
    logic [DotPad-1:0]           pad_valid_q;
    logic [DotPad-1:0][MagW-1:0] pad_mag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pad_valid_q <= '0;
      end else begin
        pad_valid_q[0] <= dot_mag_valid_q;
        for (int unsigned i = 1; i < DotPad; i++) begin
          pad_valid_q[i] <= pad_valid_q[i-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      pad_mag_q[0] <= dot_mag_q;
      for (int unsigned i = 1; i < DotPad; i++) begin
        pad_mag_q[i] <= pad_mag_q[i-1];
      end
    end

    assign dot_cand_valid = pad_valid_q[DotPad-1];
    assign dot_cand_mag   = pad_mag_q[DotPad-1];
  end

  // RUNNING COMPARE
  logic             cand_any;
  logic [AtomW-1:0] cand_atom;
  logic [ MagW-1:0] cand_best_mag;
  logic             best_held;
  logic             cand_take;
  logic             best_valid_q;
  logic             best_found_q;
  logic [AtomW-1:0] best_atom_q;
  logic [ MagW-1:0] best_mag_q;

  always_comb begin
    cand_any      = 1'b0;
    cand_atom     = search_q[CompareStage].atom + AtomW'(win_index);
    cand_best_mag = win_mag;
    if (search_q[CompareStage].square) begin
      cand_any = win_found;
    end else if (dot_cand_valid) begin
      cand_any      = !search_q[CompareStage].atom_masked;
      cand_atom     = search_q[CompareStage].atom;
      cand_best_mag = dot_cand_mag;
    end
  end

  assign best_held = best_found_q && !search_q[CompareStage].new_search;
  assign cand_take = cand_any && (!best_held || cand_best_mag > best_mag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      best_found_q <= 1'b0;
      best_atom_q  <= '0;
      best_mag_q   <= '0;
    end else begin
      best_valid_q <= search_q[CompareStage].end_search;
      if (cand_take) begin
        best_found_q <= 1'b1;
        best_atom_q  <= cand_atom;
        best_mag_q   <= cand_best_mag;
      end else if (search_q[CompareStage].new_search) begin
        best_found_q <= 1'b0;
        best_atom_q  <= '0;
        best_mag_q   <= '0;
      end
    end
  end

  assign best_valid_o = best_valid_q;
  assign best_found_o = best_found_q;
  assign best_atom_o  = best_atom_q;
  assign best_mag_o   = best_mag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LaneAccLatency == LaneMulLatency + 1)
    else $fatal(1, "accumulator must follow the product register");
    assert (TreeLatency > LaneMulLatency && CompareStage >= DotSquareLatency)
    else $fatal(1, "dot search path does not fit the search latency");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_i |-> op_i.kind inside {LaneNop, LaneMul, LaneMac, LaneDot, LaneSquare, LaneDotSearch})
  else $error("illegal lane op kind %0d", op_i.kind);

  // report alignment of the two candidate paths
  logic                     end_op;
  logic                     report_op;
  logic [SearchLatency-1:0] end_history_q;
  logic [  TreeLatency-1:0] report_history_q;

  assign end_op    = op_valid_i && op_i.end_search;
  assign report_op = op_valid_i && op_i.kind == LaneDot && op_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_history_q    <= '0;
      report_history_q <= '0;
    end else begin
      end_history_q    <= {end_history_q[SearchLatency-2:0], end_op};
      report_history_q <= {report_history_q[TreeLatency-2:0], report_op};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      best_valid_o == end_history_q[SearchLatency-1])
  else $error("search report not %0d cycles after its end_search op", SearchLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_valid_o == report_history_q[TreeLatency-1])
  else $error("tree sum not %0d cycles after its last DOT", TreeLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni) win_found |-> search_q[CompareStage].square)
  else $error("lane winner arrived outside its square op");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dot_cand_valid == search_q[CompareStage].dot_search_last)
  else $error("dot search magnitude misaligned with its op");

  // a SQUARE finds a correlation held from the last MAC of a pass, SquareGap or more cycles back
  localparam int unsigned SquareGap = LaneAccLatency + 1;
  logic                 pass_end_op;
  logic                 held_now;
  logic                 held_open_q;
  logic [SquareGap-1:0] pass_end_history_q;

  assign pass_end_op = is_mac && op_i.last;
  assign held_now    = pass_end_history_q[SquareGap-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_end_history_q <= '0;
      held_open_q        <= 1'b0;
    end else begin
      pass_end_history_q <= {pass_end_history_q[SquareGap-2:0], pass_end_op};
      held_open_q        <= (held_open_q || held_now) && !is_square;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) is_square |-> held_open_q || held_now)
  else $error("SQUARE without a correlation held since its pass ended");

  // fold protocol
  logic fold_open_q;
  logic fold_search_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_open_q   <= 1'b0;
      fold_search_q <= 1'b0;
    end else if (is_fold) begin
      fold_open_q   <= !op_i.last;
      fold_search_q <= is_dot_search;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_fold && !op_i.first |-> fold_open_q && fold_search_q == is_dot_search)
  else $error("fold without a first, or DOT and DOT_SEARCH folds mixed");

  // candidates in increasing atom order within a search
  logic           in_search_q;
  logic [AtomW:0] next_atom_q;
  logic           cand_op;
  logic [AtomW:0] cand_end;

  assign cand_op  = is_square || (is_dot_search && op_i.last);
  assign cand_end = {1'b0, op_i.atom} + (is_square ? (AtomW + 1)'(Lanes) : (AtomW + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_search_q <= 1'b0;
      next_atom_q <= '0;
    end else if (op_valid_i) begin
      if (op_i.new_search) begin
        in_search_q <= 1'b1;
        next_atom_q <= '0;
      end
      if (cand_op) begin
        next_atom_q <= cand_end;
      end
      if (op_i.end_search) begin
        in_search_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_op && in_search_q && !op_i.new_search |-> {1'b0, op_i.atom} >= next_atom_q)
  else $error("search candidates out of atom order");
`endif

endmodule
