// Two-port RAM wrapper, one read and one write port, one cycle of read latency.
module omp_ram_2p #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 130
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // Contents are never reset, because the macro has no reset. Testbenches reach mem by
  // hierarchy. A read of the word written in the same cycle is not allowed, because the
  // register file macro does not define its result.
`ifndef SYNTHESIS
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end
`else
  // Arrays up to 4,096 bits stay in flops, larger ones go to register file macros.
  if (Depth * Width <= 4096) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end else begin : g_macro
    // TILE SHAPE
    // Footprints with the 2 um halo plus a 400 um^2 charge per macro, in 0.01 um^2, as in
    // the single-port grid.
    localparam int unsigned Cost128 = ((Depth + 127) / 128) * ((Width + 63) / 64) * (46474 + 40000);
    localparam int unsigned Cost64 = ((Depth + 63) / 64) * ((Width + 63) / 64) * (39552 + 40000);
    localparam bit Deep = Cost128 <= Cost64;
    localparam int unsigned TileDepth = Deep ? 128 : 64;
    localparam int unsigned TileW = 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Slices = (Width + TileW - 1) / TileW;
    localparam int unsigned PadW = Slices * TileW;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

    typedef logic [TileAddrW-1:0] tile_addr_t;
    typedef logic [BankW-1:0] bank_t;

    // ADDRESS SPLIT
    tile_addr_t            tile_waddr;
    tile_addr_t            tile_raddr;
    bank_t                 wbank;
    bank_t                 rbank;
    logic       [PadW-1:0] wdata_pad;

    assign tile_waddr = tile_addr_t'(waddr_i);
    assign tile_raddr = tile_addr_t'(raddr_i);
    assign wbank      = bank_t'(32'(waddr_i) >> TileAddrW);
    assign rbank      = bank_t'(32'(raddr_i) >> TileAddrW);
    assign wdata_pad  = PadW'(wdata_i);

    // TILE GRID
    logic [Banks-1:0][PadW-1:0] bank_rdata;

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic wen;
      logic ren;

      assign wen = we_i && (Banks == 1 || wbank == bank_t'(b));
      assign ren = re_i && (Banks == 1 || rbank == bank_t'(b));

      for (genvar s = 0; s < Slices; s++) begin : g_slice
        logic [TileW-1:0] wd;
        logic [TileW-1:0] rd;

        assign wd = wdata_pad[TileW*s+:TileW];
        assign bank_rdata[b][TileW*s+:TileW] = rd;

        if (Deep) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(rd)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(rd)
          );
        end
      end
    end

    // READ SELECT
    // The bank select has no reset, like the data it steers. The padding columns of the
    // last slice are written with zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Banks == 1) begin : g_one_bank
      assign rdata_pad = bank_rdata[0];
    end else begin : g_banks
      bank_t rd_bank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rd_bank_q <= rbank;
        end
      end

      assign rdata_pad = bank_rdata[rd_bank_q];
    end

    assign rdata_o = rdata_pad[Width-1:0];
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);

  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  a_no_read_of_written_word :
  assert property (@(posedge clk_i) !(we_i && re_i && waddr_i == raddr_i));
`endif

endmodule
