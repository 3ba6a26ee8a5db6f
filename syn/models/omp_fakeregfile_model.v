// Behavioural model of an ASAP7 fakeregfile one-read one-write macro for netlist simulation.
module omp_fakeregfile_model #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out
);

  // A mask bit of one writes its data bit. Unknown write controls spoil what they could
  // have written. A read of the word written on the same edge returns X.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          mem[i] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
