// Single-port RAM built from a grid of ASAP7 fakeram macros, one cycle of read latency.
module omp_ram_macro #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO SHAPES
  // The grid takes the shape with the lowest footprint, counted with the 2 um placement
  // halo in units of 0.01 um^2. Every macro is also charged 400 um^2 for its power
  // straps and pin escape, so a wide RAM does not split into hundreds of tiny macros.
  localparam int unsigned NumShapes = 9;
  localparam int unsigned MacroOverhead = 40000;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 128;
      4: return 256;
      5: return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned shape_footprint(int unsigned shape);
    case (shape)
      0: return 415070;  // 20.33 x 166.6
      1: return 327800;  // 33.25 x 84.0
      2: return 189230;  // 33.25 x 46.8
      3: return 53043;  // 16.72 x 21.6
      4: return 56856;  // 8.36 x 42.0
      5: return 59478;  // 8.93 x 42.0
      6: return 14455;  // 5.51 x 11.2
      7: return 17110;  // 13.11 x 6.0
      default: return 18630;  // 14.63 x 6.0
    endcase
  endfunction

  function automatic int unsigned grid_cost(int unsigned shape);
    int unsigned banks;
    int unsigned slices;
    banks  = (Depth + shape_depth(shape) - 1) / shape_depth(shape);
    slices = (Width + shape_width(shape) - 1) / shape_width(shape);
    return banks * slices * (shape_footprint(shape) + MacroOverhead);
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    best = 0;
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      if (grid_cost(shape) < grid_cost(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam int unsigned MacroDepth = shape_depth(Shape);
  localparam int unsigned MacroWidth = shape_width(Shape);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadW = Slices * MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  typedef logic [MacroAddrW-1:0] macro_addr_t;
  typedef logic [BankW-1:0] bank_t;

  // ADDRESS SPLIT
  macro_addr_t            macro_addr;
  bank_t                  bank;
  logic        [PadW-1:0] wdata_pad;

  assign macro_addr = macro_addr_t'(addr_i);
  assign bank       = bank_t'(32'(addr_i) >> MacroAddrW);
  assign wdata_pad  = PadW'(wdata_i);

  // MACRO GRID
  logic [Banks-1:0][PadW-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic ce;

    assign ce = en_i && (Banks == 1 || bank == bank_t'(b));

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      logic [MacroWidth-1:0] wd;
      logic [MacroWidth-1:0] rd;

      assign wd = wdata_pad[MacroWidth*s+:MacroWidth];
      assign bank_rdata[b][MacroWidth*s+:MacroWidth] = rd;

      if (Shape == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 1) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 2) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 3) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 4) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 5) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 6) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else if (Shape == 7) begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end else begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wd),
            .rd_out (rd)
        );
      end
    end
  end

  // READ SELECT
  // The bank select has no reset, like the data it steers: it is loaded by every read and
  // rdata_o means nothing before the first one. The padding columns of the last slice are
  // written with zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadW-1:0] rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Banks == 1) begin : g_one_bank
    assign rdata_pad = bank_rdata[0];
  end else begin : g_banks
    bank_t rd_bank_q;

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_bank_q <= bank;
      end
    end

    assign rdata_pad = bank_rdata[rd_bank_q];
  end

  assign rdata_o = rdata_pad[Width-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth);
`endif

endmodule
