// Single-port RAM wrapper with one cycle of read latency.
module omp_ram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 39
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef SYNTHESIS
  if (Depth * Width > 4096) begin : g_macro
    omp_ram_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end
`else
  // Contents are never reset, because the macro has no reset and the store treats the
  // contents as untrusted until they are written. Testbenches reach mem by hierarchy.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

  // ASSERTIONS
  a_addr_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth);
`endif

endmodule
