// Read-side DMA in an AXI slave and client environment built from free inputs.
module omp_dma_rd_formal
  import omp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI slave choices
    input logic                    ar_ready_i,
    input logic                    r_valid_i,
    input logic [             1:0] r_pick_i,   // client whose ID answers
    input logic [DefaultCfg.axi_data_w-1:0] r_data_i,
    input logic [             1:0] r_resp_i,

    // client choices
    input logic         desc_req_valid_i,
    input omp_dma_req_t desc_req_i,
    input logic         pilot_req_valid_i,
    input omp_dma_req_t pilot_req_i,
    input logic         load_req_valid_i,
    input omp_dma_req_t load_req_i,
    input logic         load_beat_ready_i
);

  localparam omp_cfg_t Cfg = DefaultCfg;
  localparam int unsigned Clients = 3;
  localparam int unsigned MaxReads = 8;
  localparam int unsigned MaxLoadBursts = 2;
  localparam int unsigned MaxBurstBeats = 64;
  localparam int unsigned QueueDepth = 2;  // bursts per ID the slave remembers
  localparam int unsigned PilotBeats = DefaultCfg.m_max / 4;  // four complex pilots a beat

  typedef logic [Cfg.axi_id_w-1:0] id_t;
  typedef logic [BeatCountW-1:0] count_t;

  // DESIGN
  logic                      ar_valid;
  id_t                       ar_id;
  addr_t                     ar_addr;
  logic   [             7:0] ar_len;
  logic                      r_ready;
  id_t                       r_id;
  logic                      r_last;
  logic   [     Clients-1:0] req_ready;
  logic   [     Clients-1:0] beat_valid;
  logic   [     Clients-1:0] beat_last;
  logic   [     Clients-1:0] done_valid;
  logic   [Clients-1:0][1:0] done_resp;
  logic                      ecc_valid;
  omp_ecc_flag_t             ecc;
  logic   [Cfg.axi_data_w-1:0] desc_data;
  logic   [Cfg.axi_data_w-1:0] pilot_data;
  logic   [Cfg.axi_data_w-1:0] load_data;
  logic   [     Clients-1:0] r_hit;

  omp_dma_rd #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ar_valid_o        (ar_valid),
      .ar_ready_i        (ar_ready_i),
      .ar_id_o           (ar_id),
      .ar_addr_o         (ar_addr),
      .ar_len_o          (ar_len),
      .r_valid_i         (r_valid_i),
      .r_ready_o         (r_ready),
      .r_id_i            (r_id),
      .r_data_i          (r_data_i),
      .r_resp_i          (r_resp_i),
      .r_last_i          (r_last),
      .desc_req_valid_i  (desc_req_valid_i),
      .desc_req_ready_o  (req_ready[0]),
      .desc_req_i        (desc_req_i),
      .desc_beat_valid_o (beat_valid[0]),
      .desc_beat_data_o  (desc_data),
      .desc_beat_last_o  (beat_last[0]),
      .desc_done_valid_o (done_valid[0]),
      .desc_done_resp_o  (done_resp[0]),
      .pilot_req_valid_i (pilot_req_valid_i),
      .pilot_req_ready_o (req_ready[1]),
      .pilot_req_i       (pilot_req_i),
      .pilot_beat_valid_o(beat_valid[1]),
      .pilot_beat_data_o (pilot_data),
      .pilot_beat_last_o (beat_last[1]),
      .pilot_done_valid_o(done_valid[1]),
      .pilot_done_resp_o (done_resp[1]),
      .load_req_valid_i  (load_req_valid_i),
      .load_req_ready_o  (req_ready[2]),
      .load_req_i        (load_req_i),
      .load_beat_valid_o (beat_valid[2]),
      .load_beat_ready_i (load_beat_ready_i),
      .load_beat_data_o  (load_data),
      .load_beat_last_o  (beat_last[2]),
      .load_done_valid_o (done_valid[2]),
      .load_done_resp_o  (done_resp[2]),
      .ecc_valid_o       (ecc_valid),
      .ecc_o             (ecc)
  );

  // CLIENT SIDE
  logic         [Clients-1:0] req_valid;
  omp_dma_req_t [Clients-1:0] req;
  logic         [Clients-1:0] req_take;
  logic         [Clients-1:0] busy_q;  // request taken, done not yet seen
  count_t       [Clients-1:0] owed_q;  // beats of the request not yet delivered
  logic         [Clients-1:0] beat_take;
  count_t       [Clients-1:0] received_q;  // R beats of the client's ID in this request
  count_t       [Clients-1:0] req_beats_q;

  assign req_valid = {load_req_valid_i, pilot_req_valid_i, desc_req_valid_i};
  assign req       = {load_req_i, pilot_req_i, desc_req_i};
  assign req_take  = req_valid & req_ready;
  assign beat_take = {beat_valid[2] && load_beat_ready_i, beat_valid[1], beat_valid[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      owed_q     <= '0;
      received_q <= '0;
      req_beats_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (req_take[c]) begin
          busy_q[c]     <= 1'b1;
          owed_q[c]     <= req[c].beats;
          received_q[c] <= '0;
          req_beats_q[c] <= req[c].beats;
        end else begin
          if (r_hit[c]) received_q[c] <= received_q[c] + 1'b1;
          if (done_valid[c]) busy_q[c] <= 1'b0;
          if (beat_take[c]) owed_q[c] <= owed_q[c] - 1'b1;
        end
      end
    end
  end

  // AXI SLAVE
  // Each ID keeps the lengths of its bursts in AR order, and R answers the oldest burst of
  // the ID it picks, so bursts of one ID return in order and IDs interleave freely.
  localparam int unsigned QueueW = $clog2(QueueDepth);

  logic [Clients-1:0][QueueDepth-1:0][5:0] len_q;
  logic [Clients-1:0][QueueW-1:0] head_q;
  logic [Clients-1:0][QueueW:0] bursts_q;  // bursts accepted on AR, not yet ended
  logic [Clients-1:0][5:0] beat_q;  // beats of the oldest burst already returned
  logic [Clients-1:0] ar_client;
  logic ar_take;
  logic r_take;
  logic [Clients-1:0] r_end;

  assign ar_take = ar_valid && ar_ready_i;
  assign r_take  = r_valid_i && r_ready;
  for (genvar c = 0; c < Clients; c++) begin : g_client_id
    assign ar_client[c] = ar_id == id_t'(c);
    assign r_hit[c]     = r_take && (r_pick_i == 2'(c));
    assign r_end[c]     = r_hit[c] && r_last;
  end
  assign r_id   = id_t'(r_pick_i);
  assign r_last = beat_q[r_pick_i] == len_q[r_pick_i][head_q[r_pick_i]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q    <= '0;
      head_q   <= '0;
      bursts_q <= '0;
      beat_q   <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (ar_take && ar_client[c]) begin
          len_q[c][QueueW'(head_q[c] + QueueW'(bursts_q[c]))] <= ar_len[5:0];
        end
        bursts_q[c] <= bursts_q[c] + (QueueW+1)'(ar_take && ar_client[c]) - (QueueW+1)'(r_end[c]);
        if (r_end[c]) begin
          head_q[c] <= head_q[c] + 1'b1;
          beat_q[c] <= '0;
        end else if (r_hit[c]) begin
          beat_q[c] <= beat_q[c] + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == past_valid_q);
    assume (!r_valid_i || (r_pick_i != 2'd3 && bursts_q[r_pick_i] != '0));
    for (int c = 0; c < Clients; c++) begin
      assume (!req_valid[c] || (req[c].beats != '0 && req[c].addr[3:0] == '0));
    end
    // a descriptor is four beats on a 64-byte boundary, a pilot read at most M_MAX / 4
    assume (!desc_req_valid_i || (desc_req_i.beats == count_t'(DescBeats)
        && desc_req_i.addr[5:0] == '0));
    assume (!pilot_req_valid_i || 32'(pilot_req_i.beats) <= PilotBeats);
    assume (!load_req_valid_i || 32'(load_req_i.beats) <= 2 * MaxBurstBeats);
    // R data names its ID, so job beats show where they came from
    assume (r_data_i[1:0] == r_pick_i);
  end

  // valid requests hold until taken
  always_ff @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      for (int c = 0; c < Clients; c++) begin
        if ($past(req_valid[c] && !req_ready[c])) begin
          assume (req_valid[c] && req[c] == $past(req[c]));
        end
      end
    end
  end

  // PROPERTIES
  logic [3:0] reads;
  logic [3:0] load_reads;

  assign reads      = 4'(bursts_q[0]) + 4'(bursts_q[1]) + 4'(bursts_q[2]);
  assign load_reads = 4'(bursts_q[2]);

  always_comb begin
    if (rst_ni) begin
      // outstanding bursts on the bus
      assert (32'(reads) <= MaxReads);
      assert (32'(load_reads) <= MaxLoadBursts);
      assert (!ar_valid || (ar_id <= id_t'(2) && 32'(ar_len) < MaxBurstBeats));
      // a descriptor read is one burst, a pilot read at most two
      assert (bursts_q[0] <= 1 && bursts_q[1] <= 2);
      assert (!beat_valid[0] || desc_data[1:0] == 2'd0);
      assert (!beat_valid[1] || pilot_data[1:0] == 2'd1);
      for (int c = 0; c < Clients; c++) begin
        // a beat only inside a request, none lost at its done, one done per request
        assert (!beat_take[c] || (busy_q[c] && owed_q[c] != '0));
        assert (!done_valid[c] || (busy_q[c] && owed_q[c] == '0));
        assert (!busy_q[c] || !req_ready[c]);
        // beats reach the client of their ID: never more than its ID brought
        assert (!busy_q[c] || (32'(req_beats_q[c]) - 32'(owed_q[c]) <= 32'(received_q[c])));
        assert (!r_hit[c] || busy_q[c]);
        assert (!done_valid[c] || received_q[c] == req_beats_q[c]);
        // the client's last beat is its request's last
        assert (!beat_take[c] || (beat_last[c] == (owed_q[c] == count_t'(1))));
      end
    end
  end

  // REACH
  // The depth of the proof is chosen from the steps these need.
  always_comb begin
    if (rst_ni) begin
      cover (load_reads == 4'd2 && bursts_q[1] != '0 && bursts_q[0] != '0);
      cover (done_valid[2] && received_q[2] > count_t'(1));
      cover (u_dut.credit_q == '0);
    end
  end

endmodule
