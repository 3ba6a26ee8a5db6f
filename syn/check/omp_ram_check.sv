// Random check of one macro RAM wrapper against a plain array.
module omp_ram_check #(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Width   = 32,
    parameter bit          TwoPort = 1'b0,
    parameter int unsigned Cycles  = 3000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [Width-1:0] data_t;

  // STIMULUS
  logic  en;
  logic  we;
  addr_t addr;
  logic  re;
  addr_t raddr;
  data_t wdata;
  data_t rdata;

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < Width; i += 32) begin
      value = (value << 32) | data_t'($urandom);
    end
    return value;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'($urandom % Depth);
  endfunction

  // DEVICE
  if (TwoPort) begin : g_2p
    omp_ram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (en && we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end else begin : g_sp
    omp_ram_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (en),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // REFERENCE
  data_t       ref_mem        [Depth];
  data_t       expected;
  logic        expected_valid;
  int unsigned cycle;

  always @(posedge clk_i) begin
    if (TwoPort) begin
      if (re) begin
        expected       <= ref_mem[raddr];
        expected_valid <= 1'b1;
      end
    end else if (en && !we) begin
      expected       <= ref_mem[addr];
      expected_valid <= 1'b1;
    end
    if (en && we) begin
      ref_mem[addr] <= wdata;
    end
  end

  // Outputs are checked every cycle after the first read, so a lost hold shows too.
  initial begin
    done_o         = 1'b0;
    checks_o       = 0;
    errors_o       = 0;
    expected_valid = 1'b0;
    en             = 1'b0;
    we             = 1'b0;
    re             = 1'b0;
    addr           = '0;
    raddr          = '0;
    wdata          = '0;
    for (cycle = 0; cycle < Depth + Cycles; cycle++) begin
      @(negedge clk_i);
      if (expected_valid) begin
        checks_o++;
        if (rdata !== expected) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ram %0dx%0d two-port %0d: cycle %0d read %h, expected %h", Depth, Width,
                     TwoPort, cycle, rdata, expected);
          end
        end
      end
      if (cycle < Depth) begin
        en    = 1'b1;
        we    = 1'b1;
        addr  = addr_t'(cycle);
        wdata = random_data();
        re    = 1'b0;
      end else begin
        en    = ($urandom % 4) != 0;
        we    = ($urandom % 3) == 0;
        addr  = random_addr();
        wdata = random_data();
        re    = ($urandom % 3) != 0;
        raddr = random_addr();
        if (re && en && we && raddr == addr) begin
          raddr = addr_t'((32'(addr) + 1) % Depth);
        end
      end
    end
    @(negedge clk_i);
    done_o = 1'b1;
  end

endmodule
