// Bank address and enable generation for the skewed and packed dictionary layouts.
module omp_dict_addr
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter int unsigned TagW = 1,
    parameter int unsigned CtrlW = 1,
    localparam int unsigned Lanes = Cfg.lanes,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned SlotAddrW = $clog2(Cfg.slot_words),
    localparam int unsigned BankAddrW = SlotAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // access, one per cycle
    input logic                 valid_i,
    input logic                 column_i,       // one element per lane down a column
    input logic                 direct_i,       // broadcast of direct_addr_i to every bank
    input logic                 slot_i,
    input logic [     RowW-1:0] row_i,
    input logic [    AtomW-1:0] atom_i,
    input logic [    FoldW-1:0] fold_i,
    input logic [       MW-1:0] m_i,
    input logic [       NW-1:0] n_i,
    input logic [SlotAddrW-1:0] direct_addr_i,
    input logic [     TagW-1:0] tag_i,

    // per-bank controls, decoded by the parent from s1_tag_o
    output logic [ TagW-1:0]            s1_tag_o,
    input  logic [Lanes-1:0][CtrlW-1:0] bank_ctrl_i,

    // bank side, two cycles later
    output logic                            valid_o,
    output logic [Lanes-1:0]                bank_en_o,
    output logic [Lanes-1:0][BankAddrW-1:0] bank_addr_o,
    output logic [Lanes-1:0][    CtrlW-1:0] bank_ctrl_o,  // bank_ctrl_i of enabled banks
    output logic [LaneW-1:0]                amount_o,     // lane l reads bank l + amount
    output logic [ TagW-1:0]                tag_o
);

  localparam int unsigned GroupW = AtomW - LaneW;
  localparam int unsigned ProdGW = GroupW + MW;
  localparam int unsigned ProdKW = LaneW + MW;
  localparam int unsigned LaneCountW = LaneW + 1;
  localparam int unsigned DiffW = MW + FoldW + LaneW;

  typedef logic [SlotAddrW-1:0] slot_addr_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [LaneCountW-1:0] count_t;

  // STAGE 1: GROUP PRODUCTS
  logic   [GroupW-1:0] group;
  logic                packed_group;
  logic   [ DiffW-1:0] fold_rows;
  logic   [ DiffW-1:0] rows_left;
  count_t              lane_count;

  assign group = atom_i[AtomW-1:LaneW];
  assign packed_group = 32'(group) == 32'(n_i >> LaneW);
  assign fold_rows = DiffW'({fold_i, lane_t'(0)});
  assign rows_left = DiffW'(m_i) - fold_rows;

  always_comb begin
    if (!column_i) begin
      lane_count = count_t'(Lanes);
    end else if (DiffW'(m_i) <= fold_rows) begin
      lane_count = '0;
    end else if (rows_left >= DiffW'(Lanes)) begin
      lane_count = count_t'(Lanes);
    end else begin
      lane_count = count_t'(rows_left);
    end
  end

  logic                    s1_valid_q;
  logic                    s1_column_q;
  logic                    s1_direct_q;
  logic                    s1_slot_q;
  logic                    s1_packed_q;
  logic       [  RowW-1:0] s1_row_q;
  lane_t                   s1_atom_low_q;
  logic       [ FoldW-1:0] s1_fold_q;
  slot_addr_t              s1_prod_group_q;  // (n / LANES) * M
  logic       [ProdKW-1:0] s1_prod_packed_q;  // k * M in the packed group
  count_t                  s1_count_q;
  slot_addr_t              s1_direct_addr_q;
  logic       [  TagW-1:0] s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_column_q      <= column_i;
    s1_direct_q      <= direct_i;
    s1_slot_q        <= slot_i;
    s1_packed_q      <= packed_group;
    s1_row_q         <= row_i;
    s1_atom_low_q    <= atom_i[LaneW-1:0];
    s1_fold_q        <= fold_i;
    s1_prod_group_q  <= slot_addr_t'(ProdGW'(group) * ProdGW'(m_i));
    s1_prod_packed_q <= ProdKW'(atom_i[LaneW-1:0]) * ProdKW'(m_i);
    s1_count_q       <= lane_count;
    s1_direct_addr_q <= direct_addr_i;
    s1_tag_q         <= tag_i;
  end

  assign s1_tag_o = s1_tag_q;

  // STAGE 2: PER-BANK ADDRESS
  lane_t      amount;
  slot_addr_t prod_group;
  slot_addr_t broadcast_addr;
  slot_addr_t fold_base;
  slot_addr_t packed_low;
  slot_addr_t packed_high;

  assign prod_group = s1_prod_group_q;

  always_comb begin
    if (!s1_column_q) begin
      amount = s1_direct_q ? '0 : s1_row_q[LaneW-1:0];
    end else if (s1_packed_q) begin
      amount = s1_prod_packed_q[LaneW-1:0];
    end else begin
      amount = s1_atom_low_q;
    end
  end

  assign broadcast_addr = s1_direct_q ? s1_direct_addr_q : prod_group + slot_addr_t'(s1_row_q);
  assign fold_base = prod_group + slot_addr_t'({s1_fold_q, lane_t'(0)});
  assign packed_low = prod_group + slot_addr_t'(s1_prod_packed_q >> LaneW)
      + slot_addr_t'(s1_fold_q);
  assign packed_high = packed_low + slot_addr_t'(1);

  logic [Lanes-1:0]                bank_en;
  logic [Lanes-1:0][BankAddrW-1:0] bank_addr;

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    logic       [LaneW:0] difference;
    lane_t                lane;
    logic                 wrap;
    slot_addr_t           addr;

    assign difference = {1'b0, lane_t'(b)} - {1'b0, amount};
    assign lane = difference[LaneW-1:0];
    assign wrap = difference[LaneW];

    // In the packed group a bank below the rotation holds the next slot word.
    always_comb begin
      if (!s1_column_q) begin
        addr = broadcast_addr;
      end else if (s1_packed_q) begin
        addr = wrap ? packed_high : packed_low;
      end else begin
        addr = fold_base + slot_addr_t'(lane);
      end
    end

    assign bank_en[b]   = s1_valid_q && count_t'(lane) < s1_count_q;
    assign bank_addr[b] = {s1_slot_q, addr};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o   <= 1'b0;
      bank_en_o <= '0;
    end else begin
      valid_o   <= s1_valid_q;
      bank_en_o <= bank_en;
    end
  end

  // Every bank's control register is gated by its own enable, so that synthesis cannot
  // merge the copies back into one register driving every bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ctrl_o <= '0;
    end else begin
      for (int b = 0; b < int'(Lanes); b++) begin
        bank_ctrl_o[b] <= bank_en[b] ? bank_ctrl_i[b] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bank_addr_o <= bank_addr;
    amount_o    <= amount;
    tag_o       <= s1_tag_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_enable_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o |-> bank_en_o == '0);

  a_broadcast_all_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && !s1_column_q |=> bank_en_o == '1);

  for (genvar b = 0; b < Lanes; b++) begin : g_ctrl
    a_ctrl_only_when_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bank_en_o[b] |-> bank_ctrl_o[b] == '0);
  end
`endif

endmodule
