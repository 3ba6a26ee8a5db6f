// Pipelined cross-lane complex adder tree with the fold accumulator.
module omp_adder_tree
  import omp_pkg::*;
#(
    parameter int unsigned Lanes   = 128,
    parameter int unsigned Latency = TreeLatency - LaneMulLatency,
    parameter int unsigned TagW    = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,      // products belong to a fold
    input  logic                   first_i,
    input  logic                   last_i,       // fold sum leaves on sum_o
    input  logic       [ TagW-1:0] tag_i,
    input  cplx_prod_t [Lanes-1:0] prod_i,
    output logic                   sum_valid_o,
    output cplx_sum_t              sum_o,
    output logic       [ TagW-1:0] sum_tag_o
);

  localparam int unsigned Levels = $clog2(Lanes);
  localparam int unsigned RootW = ProdW + Levels;
  // Registers sit after every second tree level, the fold register closes the pipe and
  // the rest of the latency is taken up by delay registers on the root.
  localparam int unsigned TreeRegs = Levels / 2;
  localparam int unsigned RootDelay = Latency - 1 - TreeRegs;

  // TREE LEVELS
  for (genvar lev = 0; lev < Levels; lev++) begin : g_level
    localparam int unsigned Nodes = Lanes >> (lev + 1);
    localparam int unsigned InW = ProdW + lev;
    localparam int unsigned OutW = InW + 1;

    logic [2*Nodes-1:0][ InW-1:0] in_re;
    logic [2*Nodes-1:0][ InW-1:0] in_im;
    logic [  Nodes-1:0][OutW-1:0] sum_re_d;
    logic [  Nodes-1:0][OutW-1:0] sum_im_d;
    logic [  Nodes-1:0][OutW-1:0] out_re;
    logic [  Nodes-1:0][OutW-1:0] out_im;

    if (lev == 0) begin : g_inputs
      for (genvar l = 0; l < Lanes; l++) begin : g_lane
        assign in_re[l] = prod_i[l].re;
        assign in_im[l] = prod_i[l].im;
      end
    end else begin : g_inner
      assign in_re = g_level[lev-1].out_re;
      assign in_im = g_level[lev-1].out_im;
    end

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      assign sum_re_d[n] = OutW'($signed(in_re[2*n])) + OutW'($signed(in_re[2*n+1]));
      assign sum_im_d[n] = OutW'($signed(in_im[2*n])) + OutW'($signed(in_im[2*n+1]));
    end

    if (lev % 2 == 1) begin : g_reg
      always_ff @(posedge clk_i) begin
        out_re <= sum_re_d;
        out_im <= sum_im_d;
      end
    end else begin : g_comb
      assign out_re = sum_re_d;
      assign out_im = sum_im_d;
    end
  end

  // ROOT DELAY
  logic [RootW-1:0] root_re;
  logic [RootW-1:0] root_im;

  if (RootDelay == 0) begin : g_no_delay
    assign root_re = g_level[Levels-1].out_re;
    assign root_im = g_level[Levels-1].out_im;
  end else begin : g_delay
    logic [RootDelay-1:0][RootW-1:0] delay_re_q;
    logic [RootDelay-1:0][RootW-1:0] delay_im_q;

    always_ff @(posedge clk_i) begin
      delay_re_q[0] <= g_level[Levels-1].out_re;
      delay_im_q[0] <= g_level[Levels-1].out_im;
      for (int unsigned i = 1; i < RootDelay; i++) begin
        delay_re_q[i] <= delay_re_q[i-1];
        delay_im_q[i] <= delay_im_q[i-1];
      end
    end

    assign root_re = delay_re_q[RootDelay-1];
    assign root_im = delay_im_q[RootDelay-1];
  end

  // CONTROL DELAY
  // Control moves with the products up to the fold stage.
  localparam int unsigned CtrlDelay = Latency - 1;

  logic            fold_take;
  logic            fold_first;
  logic            fold_last;
  logic [TagW-1:0] fold_tag;

  if (CtrlDelay == 0) begin : g_ctrl_direct
    assign fold_take  = valid_i;
    assign fold_first = first_i;
    assign fold_last  = last_i;
    assign fold_tag   = tag_i;
  end else begin : g_ctrl_delay
    logic [CtrlDelay-1:0]           take_q;
    logic [CtrlDelay-1:0]           first_q;
    logic [CtrlDelay-1:0]           last_q;
    logic [CtrlDelay-1:0][TagW-1:0] tag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        take_q  <= '0;
        first_q <= '0;
        last_q  <= '0;
        tag_q   <= '0;
      end else begin
        take_q[0]  <= valid_i;
        first_q[0] <= first_i;
        last_q[0]  <= last_i;
        tag_q[0]   <= tag_i;
        for (int unsigned i = 1; i < CtrlDelay; i++) begin
          take_q[i]  <= take_q[i-1];
          first_q[i] <= first_q[i-1];
          last_q[i]  <= last_q[i-1];
          tag_q[i]   <= tag_q[i-1];
        end
      end
    end

    assign fold_take  = take_q[CtrlDelay-1];
    assign fold_first = first_q[CtrlDelay-1];
    assign fold_last  = last_q[CtrlDelay-1];
    assign fold_tag   = tag_q[CtrlDelay-1];
  end

  // FOLD ACCUMULATOR
  cplx_sum_t            fold_q;
  logic                 sum_valid_q;
  logic      [TagW-1:0] sum_tag_q;

  always_ff @(posedge clk_i) begin
    if (fold_take) begin
      fold_q.re <= fold_first ? SumW'($signed(root_re)) : fold_q.re + SumW'($signed(root_re));
      fold_q.im <= fold_first ? SumW'($signed(root_im)) : fold_q.im + SumW'($signed(root_im));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_tag_q   <= '0;
    end else begin
      sum_valid_q <= fold_last;
      if (fold_last) begin
        sum_tag_q <= fold_tag;
      end
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_o       = fold_q;
  assign sum_tag_o   = sum_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Lanes >= 2 && (1 << Levels) == Lanes)
    else $fatal(1, "Lanes must be a power of two");
    assert (Latency >= TreeRegs + 1)
    else $fatal(1, "adder tree needs more stages than its latency");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) last_i |-> valid_i)
  else $error("fold report without a fold");
`endif

endmodule
