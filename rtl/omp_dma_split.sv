// Cuts one DMA request into INCR bursts that never cross a 4 KiB page.
module omp_dma_split
  import omp_pkg::*;
#(
    parameter int unsigned MaxBeats = 64
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  omp_dma_req_t       req_i,
    output logic               burst_valid_o,
    input  logic               burst_ready_i,
    output addr_t              burst_addr_o,
    output logic         [7:0] burst_len_o,    // AXI length, beats minus one
    output logic               idle_o
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatOffW = $clog2(BeatBytes);
  localparam int unsigned PageByteW = $clog2(PageBytes);
  localparam int unsigned PageOffW = PageByteW - BeatOffW;  // beat index inside a page
  localparam int unsigned PageW = AddrW - PageByteW;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned ToPageW = PageOffW + 1;
  localparam int unsigned LenW = 8;

  typedef logic [PageW-1:0] page_t;
  typedef logic [PageOffW-1:0] offset_t;
  typedef logic [ToPageW-1:0] to_page_t;
  typedef logic [BeatCountW-1:0] count_t;

  localparam to_page_t FullPage = to_page_t'(PageBeats);
  localparam to_page_t MaxBurst = to_page_t'(MaxBeats);

  // REQUEST STATE
  logic                busy_q;
  page_t               page_q;
  offset_t             offset_q;
  to_page_t            to_page_q;  // beats left before the next page boundary
  count_t              remaining_q;

  // BURST OUTPUT
  logic                valid_q;
  addr_t               addr_q;
  logic     [LenW-1:0] len_q;

  logic                accept;
  logic                step;
  logic                page_over_max;
  logic                rest_over_max;
  logic                rest_over_page;
  to_page_t            beats;
  to_page_t            to_page_left;
  count_t              remaining_left;

  assign req_ready_o   = !busy_q;
  assign accept        = req_valid_i && req_ready_o;
  assign step          = busy_q && (!valid_q || burst_ready_i);

  assign burst_valid_o = valid_q;
  assign burst_addr_o  = addr_q;
  assign burst_len_o   = len_q;
  assign idle_o        = !busy_q && !valid_q;

  // NEXT BURST SIZE
  // The three compares run side by side, so one compare and one subtract sit in series.
  always_comb begin
    page_over_max  = to_page_q > MaxBurst;
    rest_over_max  = remaining_q > count_t'(MaxBurst);
    rest_over_page = remaining_q > count_t'(to_page_q);
    if (page_over_max) begin
      beats = rest_over_max ? MaxBurst : to_page_t'(remaining_q);
    end else begin
      beats = rest_over_page ? to_page_q : to_page_t'(remaining_q);
    end
    to_page_left   = to_page_q - beats;
    remaining_left = remaining_q - count_t'(beats);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      page_q      <= '0;
      offset_q    <= '0;
      to_page_q   <= '0;
      remaining_q <= '0;
      valid_q     <= 1'b0;
      addr_q      <= '0;
      len_q       <= '0;
    end else begin
      if (accept) begin
        busy_q      <= 1'b1;
        page_q      <= req_i.addr[AddrW-1:PageByteW];
        offset_q    <= req_i.addr[PageByteW-1:BeatOffW];
        to_page_q   <= FullPage - to_page_t'(req_i.addr[PageByteW-1:BeatOffW]);
        remaining_q <= req_i.beats;
      end else if (step) begin
        busy_q      <= remaining_left != '0;
        offset_q    <= offset_q + offset_t'(beats);
        remaining_q <= remaining_left;
        if (to_page_left == '0) begin
          page_q    <= page_q + 1'b1;
          to_page_q <= FullPage;
        end else begin
          to_page_q <= to_page_left;
        end
      end

      if (step) begin
        valid_q <= 1'b1;
        addr_q  <= {page_q, offset_q, {BeatOffW{1'b0}}};
        len_q   <= LenW'(beats - 1'b1);
      end else if (burst_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.addr[BeatOffW-1:0] == '0);

  a_req_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> req_i.beats != '0);

  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable(
      burst_addr_o
  ) && $stable(
      burst_len_o
  ));

  a_burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> (ToPageW'(burst_addr_o[PageByteW-1:BeatOffW]) + ToPageW'(burst_len_o))
      < FullPage);

  a_burst_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> ToPageW'(burst_len_o) < MaxBurst);

  a_busy_has_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> remaining_q != '0 && to_page_q != '0 && to_page_q <= FullPage);
`endif

endmodule
