// Write-side DMA between a free client and a free AXI subordinate.
module omp_dma_wr_formal
  import omp_pkg::*;
(
    input logic clk_i,

    // client choices
    input logic                            req_valid_i,
    input omp_dma_req_t                    req_i,
    input logic                            data_valid_i,
    input logic [DefaultCfg.axi_data_w-1:0] data_i,

    // AXI subordinate choices
    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       b_valid_i,
    input logic [1:0] b_resp_i
);

  localparam omp_cfg_t Cfg = DefaultCfg;
  localparam int unsigned MaxBeats = 8;  // two bursts when the request crosses a page
  localparam int unsigned MaxWrites = 4;

  typedef logic [BeatCountW-1:0] count_t;

  // RESET
  logic rst_ni;
  logic past_valid_q = 1'b0;
  logic run_q = 1'b0;  // the first cycle out of reset is over

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    run_q        <= past_valid_q;
  end

  assign rst_ni = past_valid_q;

  // DESIGN
  logic                          aw_valid;
  addr_t                         aw_addr;
  logic   [                 7:0] aw_len;
  logic                          w_valid;
  logic   [  Cfg.axi_data_w-1:0] w_data;
  logic   [Cfg.axi_data_w/8-1:0] w_strb;
  logic                          w_last;
  logic                          b_ready;
  logic                          req_ready;
  logic                          data_ready;
  logic                          data_last;
  logic                          done_valid;
  logic   [                 1:0] done_resp;

  omp_dma_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (aw_ready_i),
      .aw_addr_o      (aw_addr),
      .aw_len_o       (aw_len),
      .w_valid_o      (w_valid),
      .w_ready_i      (w_ready_i),
      .w_data_o       (w_data),
      .w_strb_o       (w_strb),
      .w_last_o       (w_last),
      .b_valid_i      (b_valid_i),
      .b_ready_o      (b_ready),
      .b_resp_i       (b_resp_i),
      .wr_req_valid_i (req_valid_i),
      .wr_req_ready_o (req_ready),
      .wr_req_i       (req_i),
      .wr_data_valid_i(data_valid_i),
      .wr_data_ready_o(data_ready),
      .wr_data_i      (data_i),
      .wr_strb_i      ('1),
      .wr_last_i      (data_last),
      .wr_done_valid_o(done_valid),
      .wr_done_resp_o (done_resp)
  );

  // CLIENT
  // A request holds until taken, and exactly its beats follow it, the last one marked.
  logic         accept;
  logic         push;
  logic         req_hold_q;
  omp_dma_req_t req_q;
  logic         open_q;  // a request was taken and its done is still to come
  logic         taken_q;  // a request was taken in the cycle before
  count_t       left_q;  // beats of the open request still to push

  assign accept    = req_valid_i && req_ready;
  assign push      = data_valid_i && data_ready;
  assign data_last = left_q == count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hold_q <= 1'b0;
      req_q      <= '0;
      open_q     <= 1'b0;
      taken_q    <= 1'b0;
      left_q     <= '0;
    end else begin
      req_hold_q <= req_valid_i && !req_ready;
      req_q      <= req_i;
      taken_q    <= accept;
      if (accept) begin
        open_q <= 1'b1;
        left_q <= req_i.beats;
      end else begin
        if (done_valid) begin
          open_q <= 1'b0;
        end
        if (push) begin
          left_q <= left_q - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!req_hold_q || (req_valid_i && req_i == req_q));
      assume (!req_valid_i || (req_i.addr[3:0] == '0 && req_i.beats != '0
          && 32'(req_i.beats) <= MaxBeats));
      assume (!data_valid_i || left_q != '0);
    end else begin
      assume (!req_valid_i && !data_valid_i);
    end
  end

  // AXI SUBORDINATE
  // A burst's B comes only after its last W beat.
  logic [2:0] w_done_q;  // bursts whose last W beat was taken and whose B has not come
  logic       w_end;
  logic       b_take;

  assign w_end  = w_valid && w_ready_i && w_last;
  assign b_take = b_valid_i && b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_done_q <= '0;
    end else if (w_end && !b_take) begin
      w_done_q <= w_done_q + 1'b1;
    end else if (b_take && !w_end) begin
      w_done_q <= w_done_q - 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!b_valid_i || w_done_q != '0);
    end
  end

  // CONTRACT
  // Out of reset, a request is taken whenever the one before it has had its done, the first
  // beat of a request is taken in the cycle after the request, and the done follows the
  // request's last beat.
  always_comb begin
    if (rst_ni) begin
      assert (!run_q || open_q || req_ready);
      assert (!taken_q || data_ready);
      assert (!done_valid || (open_q && left_q == '0));
      assert (!accept || !open_q);
    end
  end

  // INDUCTION
  // Beats not yet loaded into W, in the skid buffer or still with the client, are exactly the
  // beats of the bursts not yet fully loaded. The sums are 10 bits wide, which the bounds below
  // keep exact.
  typedef logic [9:0] sum_t;

  sum_t open_beats;
  sum_t owed_beats;

  always_comb begin
    open_beats = '0;
    for (int j = 0; j < MaxWrites; j++) begin
      if (3'(j) < u_wr.open_count) begin
        open_beats += sum_t'(u_wr.u_open.mem_q[2'(u_wr.u_open.rd_ptr_q + 2'(j))]) + 1'b1;
      end
    end
    if (u_wr.open_count != '0) begin
      open_beats -= sum_t'(u_wr.w_beat_q);
    end
    owed_beats = open_beats + (u_wr.aw_valid_q ? sum_t'(u_wr.aw_len_q) + 1'b1 : '0)
        + (u_wr.u_split.valid_q ? sum_t'(u_wr.u_split.len_q) + 1'b1 : '0)
        + (u_wr.u_split.busy_q ? sum_t'(u_wr.u_split.remaining_q) : '0);
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_wr.active_q == open_q);
      assert (u_wr.run_q == run_q);
      assert (sum_t'(u_wr.skid_count) + sum_t'(left_q) == owed_beats);
      assert (32'(left_q) <= MaxBeats && 32'(u_wr.u_split.remaining_q) <= MaxBeats);
      assert (!u_wr.aw_valid_q || u_wr.aw_len_q < 8'd64);
      assert (!u_wr.u_split.valid_q || u_wr.u_split.len_q < 8'd64);
      for (int j = 0; j < MaxWrites; j++) begin
        assert (3'(j) >= u_wr.open_count
            || u_wr.u_open.mem_q[2'(u_wr.u_open.rd_ptr_q + 2'(j))] < 8'd64);
      end
      assert (32'(u_wr.writes_q) == 32'(u_wr.aw_valid_q) + 32'(u_wr.open_count)
          + 32'(u_wr.w_valid_q && u_wr.w_q.last) + 32'(w_done_q));
      assert (!(u_wr.w_valid_q && !u_wr.w_q.last) || u_wr.open_count != '0);
      assert (u_wr.open_count != '0 || u_wr.w_beat_q == '0);
      assert (u_wr.open_count == '0
          || u_wr.w_beat_q <= u_wr.u_open.mem_q[u_wr.u_open.rd_ptr_q]);
      assert (u_wr.active_q || (!u_wr.u_split.busy_q && !u_wr.u_split.valid_q
          && u_wr.writes_q == '0 && u_wr.skid_count == '0 && !u_wr.done_q));
      assert (!u_wr.done_q || (!u_wr.u_split.busy_q && !u_wr.u_split.valid_q
          && u_wr.writes_q == '0));
      assert (!u_wr.u_split.busy_q || (u_wr.u_split.remaining_q != '0
          && u_wr.u_split.to_page_q != '0 && u_wr.u_split.to_page_q <= 9'd256));
      assert (32'(u_wr.writes_q) <= MaxWrites);
      // FIFO pointers
      assert (u_wr.open_count <= 3'd4);
      assert (u_wr.u_open.wr_ptr_q == 2'(u_wr.u_open.rd_ptr_q + 2'(u_wr.open_count)));
      assert (u_wr.skid_count <= 2'd2);
      assert (u_wr.u_skid.wr_ptr_q == 1'(u_wr.u_skid.rd_ptr_q + 1'(u_wr.skid_count)));
    end
  end

  // REACH
  always_comb begin
    if (rst_ni) begin
      cover (done_valid && open_q);
    end
  end

endmodule
