// DMA write side: one client request becomes AW bursts, its data beats follow on W.
module omp_dma_wr
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI write channels
    output logic                         aw_valid_o,
    input  logic                         aw_ready_i,
    output addr_t                        aw_addr_o,
    output logic  [                 7:0] aw_len_o,
    output logic                         w_valid_o,
    input  logic                         w_ready_i,
    output logic  [  Cfg.axi_data_w-1:0] w_data_o,
    output logic  [Cfg.axi_data_w/8-1:0] w_strb_o,
    output logic                         w_last_o,
    input  logic                         b_valid_i,
    output logic                         b_ready_o,
    input  logic  [                 1:0] b_resp_i,

    // write client
    input  logic                                wr_req_valid_i,
    output logic                                wr_req_ready_o,
    input  omp_dma_req_t                        wr_req_i,
    input  logic                                wr_data_valid_i,
    output logic                                wr_data_ready_o,
    input  logic         [  Cfg.axi_data_w-1:0] wr_data_i,
    input  logic         [Cfg.axi_data_w/8-1:0] wr_strb_i,
    input  logic                                wr_last_i,
    output logic                                wr_done_valid_o,
    output logic         [                 1:0] wr_done_resp_o
);

  localparam int unsigned MaxBurstBeats = 64;
  localparam int unsigned MaxWrites = 4;  // write bursts between AW issue and B
  localparam int unsigned SkidBeats = 2;
  localparam int unsigned LenW = 8;

  typedef logic [LenW-1:0] len_t;
  typedef logic [$clog2(MaxWrites+1)-1:0] writes_t;

  typedef struct packed {
    logic [Cfg.axi_data_w-1:0]   data;
    logic [Cfg.axi_data_w/8-1:0] strb;
    logic                        last;
  } beat_t;

  // REQUEST
  logic  run_q;  // out of reset, ports may take transfers
  logic  active_q;
  logic  split_valid;
  logic  split_ready;
  logic  accept;
  logic  burst_valid;
  logic  burst_ready;
  addr_t burst_addr;
  len_t  burst_len;
  logic  split_idle;

  assign split_valid    = run_q && wr_req_valid_i && !active_q;
  assign wr_req_ready_o = run_q && split_ready && !active_q;
  assign accept         = split_valid && split_ready;

  omp_dma_split #(
      .MaxBeats(MaxBurstBeats)
  ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (split_valid),
      .req_ready_o  (split_ready),
      .req_i        (wr_req_i),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready),
      .burst_addr_o (burst_addr),
      .burst_len_o  (burst_len),
      .idle_o       (split_idle)
  );

  // AW ISSUE
  logic    aw_valid_q;
  addr_t   aw_addr_q;
  len_t    aw_len_q;
  writes_t writes_q;  // bursts issued whose B has not arrived
  logic    b_take;

  assign burst_ready = (!aw_valid_q || aw_ready_i) && writes_q != writes_t'(MaxWrites);
  assign b_take      = b_valid_i && run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      writes_q <= '0;
      run_q <= 1'b0;
    end else begin
      if (burst_valid && burst_ready) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= burst_addr;
        aw_len_q   <= burst_len;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end

      if (burst_valid && burst_ready && !b_take) begin
        writes_q <= writes_q + 1'b1;
      end else if (b_take && !(burst_valid && burst_ready)) begin
        writes_q <= writes_q - 1'b1;
      end

      run_q <= 1'b1;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_addr_o  = aw_addr_q;
  assign aw_len_o   = aw_len_q;
  assign b_ready_o  = run_q;

  // BURSTS OPEN FOR W
  // A burst length enters this queue on its AW handshake, so W never leads its AW.
  logic aw_take;
  logic open_room;
  logic open_valid;
  logic open_pop;
  len_t open_len;
  logic [$clog2(MaxWrites+1)-1:0] open_count;

  assign aw_take = aw_valid_q && aw_ready_i;

  omp_fifo #(
      .Depth(MaxWrites),
      .T    (len_t)
  ) u_open (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_take),
      .in_ready_o (open_room),
      .in_data_i  (aw_len_q),
      .out_valid_o(open_valid),
      .out_ready_i(open_pop),
      .out_data_o (open_len),
      .count_o    (open_count)
  );

  // W DATA
  beat_t beat_in;
  beat_t beat_head;
  logic skid_ready;
  logic skid_valid;
  logic w_load;
  logic w_valid_q;
  beat_t w_q;
  len_t w_beat_q;  // beat index inside the open burst
  logic [$clog2(SkidBeats+1)-1:0] skid_count;

  assign beat_in.data    = wr_data_i;
  assign beat_in.strb    = wr_strb_i;
  assign beat_in.last    = wr_last_i;
  assign wr_data_ready_o = skid_ready && active_q;

  omp_fifo #(
      .Depth(SkidBeats),
      .T    (beat_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_data_valid_i && active_q),
      .in_ready_o (skid_ready),
      .in_data_i  (beat_in),
      .out_valid_o(skid_valid),
      .out_ready_i(w_load),
      .out_data_o (beat_head),
      .count_o    (skid_count)
  );

  assign w_load   = skid_valid && open_valid && (!w_valid_q || w_ready_i);
  assign open_pop = w_load && w_beat_q == open_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_q       <= '0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_q.data  <= beat_head.data;
        w_q.strb  <= beat_head.strb;
        w_q.last  <= open_pop;
        w_beat_q  <= open_pop ? '0 : w_beat_q + 1'b1;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_data_o  = w_q.data;
  assign w_strb_o  = w_q.strb;
  assign w_last_o  = w_q.last;

  // COMPLETION
  logic       done_q;
  logic [1:0] err_q;  // first error response of the request

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
      err_q    <= RespOkay;
    end else begin
      done_q <= active_q && !done_q && split_idle && writes_q == '0;
      if (accept) begin
        active_q <= 1'b1;
      end else if (done_q) begin
        active_q <= 1'b0;
      end
      if (accept) begin
        err_q <= RespOkay;
      end else if (b_take && !err_q[1] && b_resp_i[1]) begin
        err_q <= b_resp_i;
      end
    end
  end

  assign wr_done_valid_o = done_q;
  assign wr_done_resp_o  = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BeatCountW-1:0] beats_left_q;  // client beats still owed to the request

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_left_q <= '0;
    end else if (accept) begin
      beats_left_q <= wr_req_i.beats;
    end else if (wr_data_valid_i && wr_data_ready_o) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  a_data_in_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_i && wr_data_ready_o |-> beats_left_q != '0);

  a_client_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_i && wr_data_ready_o |-> wr_last_i == (beats_left_q == 1));

  a_data_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> beats_left_q == '0);

  a_writes_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= writes_t'(MaxWrites));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> writes_q != '0);

  a_open_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_take |-> open_room && int'(open_count) < int'(writes_q));

  a_skid_drained_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> skid_count == '0);

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_load |-> open_valid);

  a_request_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_load && beat_head.last |-> open_pop);

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_addr_o
  ) && $stable(
      aw_len_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_q
  ));

  a_idle_takes_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q && !active_q |-> wr_req_ready_o);

  a_first_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> wr_data_ready_o);

  a_bready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> b_ready_o);
`endif

endmodule
