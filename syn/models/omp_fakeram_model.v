// Behavioural model of an ASAP7 fakeram single-port macro for netlist simulation.
module omp_fakeram_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  // A write leaves rd_out unchanged and a disabled cycle holds it, as in the RTL wrapper.
  // Unknown controls spoil what they could have written, so X from reset shows up.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (i = 0; i < DEPTH; i = i + 1) begin
            mem[i] <= {WIDTH{1'bx}};
          end
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
