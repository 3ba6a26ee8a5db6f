// Pipelined masked argmax over the lane magnitudes, lowest index on a tie.
module omp_argmax_tree
  import omp_pkg::*;
#(
    parameter  int unsigned Lanes   = 128,
    parameter  int unsigned Latency = 4,
    localparam int unsigned IndexW  = $clog2(Lanes)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [ Lanes-1:0]           valid_i,
    input  logic [ Lanes-1:0][MagW-1:0] mag_i,
    output logic                        found_o,
    output logic [IndexW-1:0]           index_o,
    output logic [  MagW-1:0]           mag_o
);

  localparam int unsigned Levels = IndexW;
  // Registers sit after every second compare level and after the root, and the rest of
  // the latency is taken up by delay registers on the winner.
  localparam int unsigned TreeRegs = (Levels + 1) / 2;
  localparam int unsigned RootDelay = Latency - TreeRegs;

  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] index;
    logic [MagW-1:0]   mag;
  } cand_t;

  // COMPARE LEVELS
  for (genvar lev = 0; lev < Levels; lev++) begin : g_level
    localparam int unsigned Nodes = Lanes >> (lev + 1);

    cand_t [2*Nodes-1:0] in;
    cand_t [  Nodes-1:0] win_d;
    cand_t [  Nodes-1:0] win;

    if (lev == 0) begin : g_inputs
      for (genvar l = 0; l < Lanes; l++) begin : g_lane
        assign in[l] = '{valid: valid_i[l], index: IndexW'(l), mag: mag_i[l]};
      end
    end else begin : g_inner
      assign in = g_level[lev-1].win;
    end

    // the upper half wins only when strictly larger, so ties keep the lower index
    for (genvar n = 0; n < Nodes; n++) begin : g_node
      logic take_upper;
      assign take_upper = in[2*n+1].valid && (!in[2*n].valid || in[2*n+1].mag > in[2*n].mag);
      assign win_d[n]   = take_upper ? in[2*n+1] : in[2*n];
    end

    if (lev % 2 == 1 || lev == Levels - 1) begin : g_reg
      logic [Nodes-1:0]             valid_q;
      logic [Nodes-1:0][IndexW-1:0] index_q;
      logic [Nodes-1:0][  MagW-1:0] mag_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= '0;
        end else begin
          for (int unsigned n = 0; n < Nodes; n++) begin
            valid_q[n] <= win_d[n].valid;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        for (int unsigned n = 0; n < Nodes; n++) begin
          index_q[n] <= win_d[n].index;
          mag_q[n]   <= win_d[n].mag;
        end
      end

      for (genvar n = 0; n < Nodes; n++) begin : g_out
        assign win[n] = '{valid: valid_q[n], index: index_q[n], mag: mag_q[n]};
      end
    end else begin : g_comb
      assign win = win_d;
    end
  end

  // WINNER DELAY
  cand_t root;

  if (RootDelay == 0) begin : g_no_delay
    assign root = g_level[Levels-1].win[0];
  end else begin : g_delay
    cand_t [RootDelay-1:0] delay_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_q <= '0;
      end else begin
        delay_q[0] <= g_level[Levels-1].win[0];
        for (int unsigned i = 1; i < RootDelay; i++) begin
          delay_q[i] <= delay_q[i-1];
        end
      end
    end

    assign root = delay_q[RootDelay-1];
  end

  assign found_o = root.valid;
  assign index_o = root.index;
  assign mag_o   = root.mag;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Lanes >= 2 && (1 << Levels) == Lanes)
    else $fatal(1, "Lanes must be a power of two");
    assert (Latency >= TreeRegs)
    else $fatal(1, "argmax tree needs more stages than its latency");
  end

  // winner by a linear scan, compared after the pipeline
  cand_t               scan;
  cand_t [Latency-1:0] scan_history_q;

  always_comb begin
    scan = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (valid_i[l] && (!scan.valid || mag_i[l] > scan.mag)) begin
        scan = '{valid: 1'b1, index: IndexW'(l), mag: mag_i[l]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_history_q <= '0;
    end else begin
      scan_history_q[0] <= scan;
      for (int unsigned i = 1; i < Latency; i++) begin
        scan_history_q[i] <= scan_history_q[i-1];
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      found_o == scan_history_q[Latency-1].valid)
  else $error("argmax found flag differs from a scan of its candidates");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      found_o |-> index_o == scan_history_q[Latency-1].index &&
      mag_o == scan_history_q[Latency-1].mag)
  else $error("argmax winner differs from a scan of its candidates");
`endif

endmodule
