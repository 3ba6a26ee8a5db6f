// DMA read side: three read clients share AR, and R beats are routed back by ID.
module omp_dma_rd
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI read channels
    output logic                       ar_valid_o,
    input  logic                       ar_ready_i,
    output logic  [  Cfg.axi_id_w-1:0] ar_id_o,
    output addr_t                      ar_addr_o,
    output logic  [               7:0] ar_len_o,
    input  logic                       r_valid_i,
    output logic                       r_ready_o,
    input  logic  [  Cfg.axi_id_w-1:0] r_id_i,
    input  logic  [Cfg.axi_data_w-1:0] r_data_i,
    input  logic  [               1:0] r_resp_i,
    input  logic                       r_last_i,

    // descriptor client
    input  logic                              desc_req_valid_i,
    output logic                              desc_req_ready_o,
    input  omp_dma_req_t                      desc_req_i,
    output logic                              desc_beat_valid_o,
    output logic         [Cfg.axi_data_w-1:0] desc_beat_data_o,
    output logic                              desc_beat_last_o,
    output logic                              desc_done_valid_o,
    output logic         [               1:0] desc_done_resp_o,

    // pilot client
    input  logic                              pilot_req_valid_i,
    output logic                              pilot_req_ready_o,
    input  omp_dma_req_t                      pilot_req_i,
    output logic                              pilot_beat_valid_o,
    output logic         [Cfg.axi_data_w-1:0] pilot_beat_data_o,
    output logic                              pilot_beat_last_o,
    output logic                              pilot_done_valid_o,
    output logic         [               1:0] pilot_done_resp_o,

    // dictionary load client
    input  logic                              load_req_valid_i,
    output logic                              load_req_ready_o,
    input  omp_dma_req_t                      load_req_i,
    output logic                              load_beat_valid_o,
    input  logic                              load_beat_ready_i,
    output logic         [Cfg.axi_data_w-1:0] load_beat_data_o,
    output logic                              load_beat_last_o,
    output logic                              load_done_valid_o,
    output logic         [               1:0] load_done_resp_o,

    // load buffer ECC
    output logic          ecc_valid_o,
    output omp_ecc_flag_t ecc_o
);

  localparam int unsigned NumClients = 3;
  localparam int unsigned ClientDesc = 0;
  localparam int unsigned ClientPilot = 1;
  localparam int unsigned ClientLoad = 2;

  localparam int unsigned MaxReads = 8;  // outstanding read bursts
  localparam int unsigned MaxLoadBursts = 2;
  localparam int unsigned MaxBurstBeats = 64;
  localparam int unsigned LoadBufBeats = MaxLoadBursts * MaxBurstBeats;
  localparam int unsigned LenW = 8;

  // The load buffer keeps each beat as one SECDED codeword per 32-bit word, with the
  // response beside them.
  localparam int unsigned CodeW = 39;
  localparam int unsigned BeatWords = Cfg.axi_data_w / 32;
  localparam int unsigned LoadWordW = BeatWords * CodeW + 2;
  localparam int unsigned LoadAddrW = $clog2(LoadBufBeats);
  localparam int unsigned PrefetchDepth = 2;

  typedef logic [Cfg.axi_id_w-1:0] id_t;
  typedef logic [Cfg.axi_data_w-1:0] data_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [BeatCountW-1:0] count_t;
  typedef logic [$clog2(MaxReads+1)-1:0] reads_t;
  typedef logic [$clog2(MaxLoadBursts+1)-1:0] load_reads_t;
  typedef logic [$clog2(LoadBufBeats+1)-1:0] credit_t;

  typedef struct packed {
    logic [1:0]                      resp;
    logic [BeatWords-1:0][CodeW-1:0] code;
  } load_word_t;

  typedef logic [LoadAddrW-1:0] load_addr_t;
  typedef logic [$clog2(PrefetchDepth+1)-1:0] prefetch_count_t;

  localparam id_t IdDesc = id_t'(AxiIdDesc);
  localparam id_t IdPilot = id_t'(AxiIdPilot);
  localparam id_t IdLoad = id_t'(AxiIdLoad);

  // CLIENT REQUESTS
  logic                          run_q;  // out of reset, ports may take transfers
  logic         [NumClients-1:0] client_valid;
  omp_dma_req_t [NumClients-1:0] client_req;
  logic         [NumClients-1:0] active_q;  // request accepted, done not yet given
  logic         [NumClients-1:0] split_valid;
  logic         [NumClients-1:0] split_ready;
  logic         [NumClients-1:0] accept;
  logic         [NumClients-1:0] burst_valid;
  logic         [NumClients-1:0] burst_ready;
  addr_t        [NumClients-1:0] burst_addr;
  len_t         [NumClients-1:0] burst_len;
  logic         [NumClients-1:0] split_idle;

  assign client_valid[ClientDesc]  = desc_req_valid_i;
  assign client_valid[ClientPilot] = pilot_req_valid_i;
  assign client_valid[ClientLoad]  = load_req_valid_i;
  assign client_req[ClientDesc]    = desc_req_i;
  assign client_req[ClientPilot]   = pilot_req_i;
  assign client_req[ClientLoad]    = load_req_i;

  assign desc_req_ready_o          = run_q && split_ready[ClientDesc] && !active_q[ClientDesc];
  assign pilot_req_ready_o         = run_q && split_ready[ClientPilot] && !active_q[ClientPilot];
  assign load_req_ready_o          = run_q && split_ready[ClientLoad] && !active_q[ClientLoad];

  for (genvar c = 0; c < NumClients; c++) begin : g_split
    assign split_valid[c] = run_q && client_valid[c] && !active_q[c];
    assign accept[c]      = split_valid[c] && split_ready[c];

    omp_dma_split #(
        .MaxBeats(MaxBurstBeats)
    ) u_split (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_valid_i  (split_valid[c]),
        .req_ready_o  (split_ready[c]),
        .req_i        (client_req[c]),
        .burst_valid_o(burst_valid[c]),
        .burst_ready_i(burst_ready[c]),
        .burst_addr_o (burst_addr[c]),
        .burst_len_o  (burst_len[c]),
        .idle_o       (split_idle[c])
    );
  end

  // AR ARBITRATION
  // Job reads go ahead of load reads. Load reads are capped at two bursts and need buffer
  // credit for the whole burst, so the remaining six read slots always serve job reads.
  logic        ar_valid_q;
  id_t         ar_id_q;
  addr_t       ar_addr_q;
  len_t        ar_len_q;
  reads_t      reads_q;
  load_reads_t load_reads_q;
  credit_t     credit_q;  // free load buffer beats not yet reserved
  logic        prefer_pilot_q;

  logic        ar_free;
  logic        slot_free;
  logic        load_fits;
  logic        pick_pilot;
  logic        grant_any;
  logic        grant_load;
  logic        read_done;
  logic        load_read_done;
  logic        load_pop;
  logic        load_ram_read;

  assign ar_free = !ar_valid_q || ar_ready_i;
  assign slot_free = reads_q != reads_t'(MaxReads);
  assign load_fits = load_reads_q != load_reads_t'(MaxLoadBursts)
      && credit_q > credit_t'(burst_len[ClientLoad]);
  assign pick_pilot = burst_valid[ClientPilot] && (!burst_valid[ClientDesc] || prefer_pilot_q);

  always_comb begin
    burst_ready = '0;
    if (ar_free && slot_free) begin
      if (burst_valid[ClientDesc] || burst_valid[ClientPilot]) begin
        burst_ready[ClientPilot] = pick_pilot;
        burst_ready[ClientDesc]  = !pick_pilot;
      end else begin
        burst_ready[ClientLoad] = burst_valid[ClientLoad] && load_fits;
      end
    end
  end

  assign grant_any  = |(burst_ready & burst_valid);
  assign grant_load = burst_ready[ClientLoad] && burst_valid[ClientLoad];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      ar_id_q        <= '0;
      ar_addr_q      <= '0;
      ar_len_q       <= '0;
      prefer_pilot_q <= 1'b0;
    end else begin
      if (grant_any) begin
        ar_valid_q <= 1'b1;
        if (burst_ready[ClientDesc]) begin
          ar_id_q        <= IdDesc;
          ar_addr_q      <= burst_addr[ClientDesc];
          ar_len_q       <= burst_len[ClientDesc];
          prefer_pilot_q <= 1'b1;
        end else if (burst_ready[ClientPilot]) begin
          ar_id_q        <= IdPilot;
          ar_addr_q      <= burst_addr[ClientPilot];
          ar_len_q       <= burst_len[ClientPilot];
          prefer_pilot_q <= 1'b0;
        end else begin
          ar_id_q   <= IdLoad;
          ar_addr_q <= burst_addr[ClientLoad];
          ar_len_q  <= burst_len[ClientLoad];
        end
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_id_o    = ar_id_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // OUTSTANDING READS AND LOAD CREDIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q      <= '0;
      load_reads_q <= '0;
      credit_q     <= credit_t'(LoadBufBeats);
    end else begin
      if (grant_any && !read_done) begin
        reads_q <= reads_q + 1'b1;
      end else if (read_done && !grant_any) begin
        reads_q <= reads_q - 1'b1;
      end
      if (grant_load && !load_read_done) begin
        load_reads_q <= load_reads_q + 1'b1;
      end else if (load_read_done && !grant_load) begin
        load_reads_q <= load_reads_q - 1'b1;
      end
      credit_q <= credit_q + credit_t'(load_ram_read)
          - (grant_load ? credit_t'(burst_len[ClientLoad]) + 1'b1 : '0);
    end
  end

  // R INPUT STAGE
  // RREADY is high from the cycle after reset on, because every read has room reserved.
  logic        r_valid_q;
  id_t         r_id_q;
  data_t       r_data_q;
  logic  [1:0] r_resp_q;
  logic        r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= RespOkay;
      r_last_q  <= 1'b0;
    end else begin
      run_q     <= 1'b1;
      r_valid_q <= r_valid_i && run_q;
      if (r_valid_i && run_q) begin
        r_id_q   <= r_id_i;
        r_resp_q <= r_resp_i;
        r_last_q <= r_last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && run_q) begin
      r_data_q <= r_data_i;
    end
  end

  assign r_ready_o = run_q;

  logic [NumClients-1:0] hit;

  assign hit[ClientDesc]  = r_valid_q && r_id_q == IdDesc;
  assign hit[ClientPilot] = r_valid_q && r_id_q == IdPilot;
  assign hit[ClientLoad]  = r_valid_q && r_id_q == IdLoad;
  assign read_done        = r_valid_q && r_last_q;
  assign load_read_done   = hit[ClientLoad] && r_last_q;

  // LOAD BUFFER
  // Beats are written into the RAM as they arrive and read ahead into a two-entry prefetch
  // FIFO. A read is issued when the FIFO has room for it after this cycle's pop, so one
  // beat a cycle can go in and out. Credit returns when a beat leaves the RAM, because the
  // prefetch FIFO always has room for the beats read into it.
  load_word_t      load_wdata;
  load_word_t      load_rdata;
  load_word_t      load_head;
  load_addr_t      load_waddr_q;
  load_addr_t      load_raddr_q;
  credit_t         load_ram_count_q;  // beats in the RAM
  logic            load_read_pending_q;
  logic            load_buf_valid;
  logic            prefetch_ready;
  prefetch_count_t prefetch_count;

  for (genvar w = 0; w < BeatWords; w++) begin : g_load_enc
    omp_secded_enc u_enc (
        .data_i(r_data_q[32*w+:32]),
        .code_o(load_wdata.code[w])
    );
  end

  assign load_wdata.resp = r_resp_q;
  assign load_ram_read = load_ram_count_q != '0
      && 32'(prefetch_count) + 32'(load_read_pending_q) < PrefetchDepth + 32'(load_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_waddr_q        <= '0;
      load_raddr_q        <= '0;
      load_ram_count_q    <= '0;
      load_read_pending_q <= 1'b0;
    end else begin
      load_read_pending_q <= load_ram_read;
      if (hit[ClientLoad]) begin
        load_waddr_q <= load_waddr_q + 1'b1;
      end
      if (load_ram_read) begin
        load_raddr_q <= load_raddr_q + 1'b1;
      end
      load_ram_count_q <= load_ram_count_q + credit_t'(hit[ClientLoad]) - credit_t'(load_ram_read);
    end
  end

  omp_ram_2p #(
      .Depth(LoadBufBeats),
      .Width(LoadWordW)
  ) u_load_ram (
      .clk_i  (clk_i),
      .we_i   (hit[ClientLoad]),
      .waddr_i(load_waddr_q),
      .wdata_i(load_wdata),
      .re_i   (load_ram_read),
      .raddr_i(load_raddr_q),
      .rdata_o(load_rdata)
  );

  omp_fifo #(
      .Depth(PrefetchDepth),
      .T    (load_word_t)
  ) u_load_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load_read_pending_q),
      .in_ready_o (prefetch_ready),
      .in_data_i  (load_rdata),
      .out_valid_o(load_buf_valid),
      .out_ready_i(load_pop),
      .out_data_o (load_head),
      .count_o    (prefetch_count)
  );

  // Words are corrected as the beat leaves for the client. A double-bit error fails the
  // request like a SLVERR, unless the beat already carries an error response.
  data_t                 load_head_data;
  logic  [BeatWords-1:0] load_corrected;
  logic  [BeatWords-1:0] load_uncorrectable;
  logic  [          1:0] load_head_resp;

  for (genvar w = 0; w < BeatWords; w++) begin : g_load_dec
    omp_secded_dec u_dec (
        .code_i         (load_head.code[w]),
        .data_o         (load_head_data[32*w+:32]),
        .corrected_o    (load_corrected[w]),
        .uncorrectable_o(load_uncorrectable[w])
    );
  end

  assign load_head_resp = (!load_head.resp[1] && |load_uncorrectable) ? RespSlverr : load_head.resp;

  logic  load_out_valid_q;
  data_t load_out_data_q;
  logic  load_out_last_q;

  assign load_pop = load_buf_valid && (!load_out_valid_q || load_beat_ready_i);

  // BEAT COUNTS AND ERRORS
  logic   [NumClients-1:0]      beat;
  logic   [NumClients-1:0][1:0] beat_resp;
  logic   [NumClients-1:0]      beat_last;
  count_t [NumClients-1:0]      remaining_q;
  logic   [NumClients-1:0][1:0] err_q;  // first error response of the request

  assign beat[ClientDesc]       = hit[ClientDesc];
  assign beat[ClientPilot]      = hit[ClientPilot];
  assign beat[ClientLoad]       = load_pop;
  assign beat_resp[ClientDesc]  = r_resp_q;
  assign beat_resp[ClientPilot] = r_resp_q;
  assign beat_resp[ClientLoad]  = load_head_resp;

  for (genvar c = 0; c < NumClients; c++) begin : g_count
    assign beat_last[c] = remaining_q[c] == count_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        remaining_q[c] <= '0;
        err_q[c]       <= RespOkay;
      end else if (accept[c]) begin
        remaining_q[c] <= client_req[c].beats;
        err_q[c]       <= RespOkay;
      end else if (beat[c]) begin
        remaining_q[c] <= remaining_q[c] - 1'b1;
        if (!err_q[c][1] && beat_resp[c][1]) begin
          err_q[c] <= beat_resp[c];
        end
      end
    end
  end

  // CLIENT OUTPUTS
  logic  [NumClients-1:0] done_q;
  logic                   desc_beat_q;
  logic                   pilot_beat_q;
  logic                   job_last_q;
  data_t                  job_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q      <= 1'b0;
      pilot_beat_q     <= 1'b0;
      job_last_q       <= 1'b0;
      load_out_valid_q <= 1'b0;
      load_out_last_q  <= 1'b0;
      done_q           <= '0;
      active_q         <= '0;
    end else begin
      desc_beat_q  <= hit[ClientDesc];
      pilot_beat_q <= hit[ClientPilot];
      if (hit[ClientDesc]) begin
        job_last_q <= beat_last[ClientDesc];
      end else if (hit[ClientPilot]) begin
        job_last_q <= beat_last[ClientPilot];
      end

      if (load_pop) begin
        load_out_valid_q <= 1'b1;
        load_out_last_q  <= beat_last[ClientLoad];
      end else if (load_beat_ready_i) begin
        load_out_valid_q <= 1'b0;
      end

      done_q[ClientDesc]  <= desc_beat_q && job_last_q;
      done_q[ClientPilot] <= pilot_beat_q && job_last_q;
      done_q[ClientLoad]  <= load_out_valid_q && load_beat_ready_i && load_out_last_q;

      active_q            <= (active_q | accept) & ~done_q;
    end
  end

  // Descriptor and pilot beats never meet in one cycle, so they share one data register.
  always_ff @(posedge clk_i) begin
    if (hit[ClientDesc] || hit[ClientPilot]) begin
      job_data_q <= r_data_q;
    end
    if (load_pop) begin
      load_out_data_q <= load_head_data;
    end
  end

  assign desc_beat_valid_o  = desc_beat_q;
  assign desc_beat_data_o   = job_data_q;
  assign desc_beat_last_o   = job_last_q;
  assign desc_done_valid_o  = done_q[ClientDesc];
  assign desc_done_resp_o   = err_q[ClientDesc];

  assign pilot_beat_valid_o = pilot_beat_q;
  assign pilot_beat_data_o  = job_data_q;
  assign pilot_beat_last_o  = job_last_q;
  assign pilot_done_valid_o = done_q[ClientPilot];
  assign pilot_done_resp_o  = err_q[ClientPilot];

  assign load_beat_valid_o  = load_out_valid_q;
  assign load_beat_data_o   = load_out_data_q;
  assign load_beat_last_o   = load_out_last_q;
  assign load_done_valid_o  = done_q[ClientLoad];
  assign load_done_resp_o   = err_q[ClientLoad];

  // LOAD BUFFER ECC FLAGS
  logic load_flag;

  assign load_flag = load_pop && (|load_corrected || |load_uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      ecc_valid_o <= load_flag;
      if (load_flag) begin
        ecc_o.corrected     <= |load_corrected;
        ecc_o.uncorrectable <= |load_uncorrectable;
        ecc_o.ring_idx      <= '0;
      end
    end
  end

  // ASSERTIONS
  // Formal tools read this file with SYNTHESIS defined, so their checks stand apart.
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (reads_q <= reads_t'(MaxReads));
      assert (load_reads_q <= load_reads_t'(MaxLoadBursts));
      assert (!(burst_valid[ClientDesc] || burst_valid[ClientPilot]) || slot_free);
    end
  end
`endif

`ifndef SYNTHESIS
  // load beats reserved at AR issue and not yet in the buffer
  credit_t load_in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_in_flight_q <= '0;
    end else begin
      load_in_flight_q <= load_in_flight_q - credit_t'(hit[ClientLoad])
          + (grant_load ? credit_t'(burst_len[ClientLoad]) + 1'b1 : '0);
    end
  end

  a_credit_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(credit_q) + int'(load_in_flight_q) + int'(load_ram_count_q) == LoadBufBeats);

  a_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= reads_t'(MaxReads));

  a_load_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_reads_q <= load_reads_t'(MaxLoadBursts) && reads_t'(load_reads_q) <= reads_q);

  a_load_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && ar_id_o == IdLoad |-> 32'(ar_len_o) < MaxBurstBeats);

  a_job_read_finds_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid[ClientDesc] || burst_valid[ClientPilot] |-> slot_free);

  a_load_read_waits_for_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_load |-> !burst_valid[ClientDesc] && !burst_valid[ClientPilot]);

  a_load_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit[ClientLoad] |-> load_ram_count_q != credit_t'(LoadBufBeats));

  a_load_ram_read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_ram_read |-> load_raddr_q != load_waddr_q
      || load_ram_count_q == credit_t'(LoadBufBeats));

  a_prefetch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_read_pending_q |-> prefetch_ready);

  a_load_ecc_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_o |-> (ecc_o.corrected || ecc_o.uncorrectable) && ecc_o.ring_idx == '0);

  a_load_double_bit_fails_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_pop && |load_uncorrectable |=> err_q[ClientLoad][1]);

  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> |hit);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> reads_q != '0);

  a_beat_in_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit[ClientDesc] || hit[ClientPilot] |-> (active_q & hit) != '0
      && (hit[ClientDesc] ? remaining_q[ClientDesc] : remaining_q[ClientPilot]) != '0);

  a_load_beat_in_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_pop |-> active_q[ClientLoad] && remaining_q[ClientLoad] != '0);

  a_request_at_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept & ~split_idle) == '0);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_id_o
  ) && $stable(
      ar_addr_o
  ) && $stable(
      ar_len_o
  ));

  a_load_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_beat_valid_o && !load_beat_ready_i |=> load_beat_valid_o
      && $stable(
      load_beat_data_o
  ) && $stable(
      load_beat_last_o
  ));

  a_rready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> r_ready_o);
`endif

endmodule
