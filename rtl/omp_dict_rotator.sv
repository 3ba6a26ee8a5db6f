// Bank-to-lane rotator: lane l takes bank (l + amount) mod LANES.
module omp_dict_rotator #(
    parameter  int unsigned Lanes = 128,
    parameter  int unsigned Width = 32,
    localparam int unsigned LaneW = $clog2(Lanes)
) (
    input  logic [Lanes-1:0][Width-1:0] banks_i,
    input  logic [LaneW-1:0]            amount_i,
    output logic [Lanes-1:0][Width-1:0] lanes_o
);

  // LOG SHIFTER
  logic [LaneW:0][Lanes-1:0][Width-1:0] level;

  assign level[0] = banks_i;

  for (genvar s = 0; s < LaneW; s++) begin : g_level
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign level[s+1][l] = amount_i[s] ? level[s][(l+(1<<s))%int'(Lanes)] : level[s][l];
    end
  end

  assign lanes_o = level[LaneW];

endmodule
