// AXI4 manager of the engine: read and write sides behind one request/response struct pair.
module omp_dma
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = omp_pkg::axi_req_t,
    parameter type axi_rsp_t = omp_pkg::axi_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output axi_req_t                             axi_req_o,
    input  axi_rsp_t                             axi_rsp_i,
    input  logic                                 desc_req_valid_i,
    output logic                                 desc_req_ready_o,
    input  omp_dma_req_t                         desc_req_i,
    output logic                                 desc_beat_valid_o,
    output logic          [  Cfg.axi_data_w-1:0] desc_beat_data_o,
    output logic                                 desc_beat_last_o,
    output logic                                 desc_done_valid_o,
    output logic          [                 1:0] desc_done_resp_o,
    input  logic                                 pilot_req_valid_i,
    output logic                                 pilot_req_ready_o,
    input  omp_dma_req_t                         pilot_req_i,
    output logic                                 pilot_beat_valid_o,
    output logic          [  Cfg.axi_data_w-1:0] pilot_beat_data_o,
    output logic                                 pilot_beat_last_o,
    output logic                                 pilot_done_valid_o,
    output logic          [                 1:0] pilot_done_resp_o,
    input  logic                                 load_req_valid_i,
    output logic                                 load_req_ready_o,
    input  omp_dma_req_t                         load_req_i,
    output logic                                 load_beat_valid_o,
    input  logic                                 load_beat_ready_i,
    output logic          [  Cfg.axi_data_w-1:0] load_beat_data_o,
    output logic                                 load_beat_last_o,
    output logic                                 load_done_valid_o,
    output logic          [                 1:0] load_done_resp_o,
    input  logic                                 wr_req_valid_i,
    output logic                                 wr_req_ready_o,
    input  omp_dma_req_t                         wr_req_i,
    input  logic                                 wr_data_valid_i,
    output logic                                 wr_data_ready_o,
    input  logic          [  Cfg.axi_data_w-1:0] wr_data_i,
    input  logic          [Cfg.axi_data_w/8-1:0] wr_strb_i,
    input  logic                                 wr_last_i,
    output logic                                 wr_done_valid_o,
    output logic          [                 1:0] wr_done_resp_o,
    output logic                                 ecc_valid_o,
    output omp_ecc_flag_t                        ecc_o
);

  localparam int unsigned IdW = Cfg.axi_id_w;
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned LenW = 8;

  // AXI FIELD VALUES
  localparam logic [2:0] AxSizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCacheBufferable = 4'b0011;  // bufferable, modifiable
  localparam logic [IdW-1:0] IdWrite = AxiIdWrite;

  // Requests count 16-byte beats, so the bus must be 128 bits wide.
  if (DataW != 8 * BeatBytes) begin : g_bad_data_width
    $error("omp_dma: axi_data_w must be %0d", 8 * BeatBytes);
  end
  if (Cfg.axi_addr_w != AddrW) begin : g_bad_addr_width
    $error("omp_dma: axi_addr_w must be %0d", AddrW);
  end

  // READ SIDE
  logic             ar_valid;
  logic  [ IdW-1:0] ar_id;
  addr_t            ar_addr;
  logic  [LenW-1:0] ar_len;
  logic             r_ready;

  omp_dma_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ar_valid_o        (ar_valid),
      .ar_ready_i        (axi_rsp_i.ar_ready),
      .ar_id_o           (ar_id),
      .ar_addr_o         (ar_addr),
      .ar_len_o          (ar_len),
      .r_valid_i         (axi_rsp_i.r_valid),
      .r_ready_o         (r_ready),
      .r_id_i            (axi_rsp_i.r.id),
      .r_data_i          (axi_rsp_i.r.data),
      .r_resp_i          (axi_rsp_i.r.resp),
      .r_last_i          (axi_rsp_i.r.last),
      .desc_req_valid_i  (desc_req_valid_i),
      .desc_req_ready_o  (desc_req_ready_o),
      .desc_req_i        (desc_req_i),
      .desc_beat_valid_o (desc_beat_valid_o),
      .desc_beat_data_o  (desc_beat_data_o),
      .desc_beat_last_o  (desc_beat_last_o),
      .desc_done_valid_o (desc_done_valid_o),
      .desc_done_resp_o  (desc_done_resp_o),
      .pilot_req_valid_i (pilot_req_valid_i),
      .pilot_req_ready_o (pilot_req_ready_o),
      .pilot_req_i       (pilot_req_i),
      .pilot_beat_valid_o(pilot_beat_valid_o),
      .pilot_beat_data_o (pilot_beat_data_o),
      .pilot_beat_last_o (pilot_beat_last_o),
      .pilot_done_valid_o(pilot_done_valid_o),
      .pilot_done_resp_o (pilot_done_resp_o),
      .load_req_valid_i  (load_req_valid_i),
      .load_req_ready_o  (load_req_ready_o),
      .load_req_i        (load_req_i),
      .load_beat_valid_o (load_beat_valid_o),
      .load_beat_ready_i (load_beat_ready_i),
      .load_beat_data_o  (load_beat_data_o),
      .load_beat_last_o  (load_beat_last_o),
      .load_done_valid_o (load_done_valid_o),
      .load_done_resp_o  (load_done_resp_o),
      .ecc_valid_o       (ecc_valid_o),
      .ecc_o             (ecc_o)
  );

  // WRITE SIDE
  logic                aw_valid;
  addr_t               aw_addr;
  logic  [   LenW-1:0] aw_len;
  logic                w_valid;
  logic  [  DataW-1:0] w_data;
  logic  [DataW/8-1:0] w_strb;
  logic                w_last;
  logic                b_ready;

  omp_dma_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .aw_addr_o      (aw_addr),
      .aw_len_o       (aw_len),
      .w_valid_o      (w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .w_data_o       (w_data),
      .w_strb_o       (w_strb),
      .w_last_o       (w_last),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_ready_o      (b_ready),
      .b_resp_i       (axi_rsp_i.b.resp),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_strb_i      (wr_strb_i),
      .wr_last_i      (wr_last_i),
      .wr_done_valid_o(wr_done_valid_o),
      .wr_done_resp_o (wr_done_resp_o)
  );

  // BUS STRUCT
  // Fields the engine does not use (lock, prot, qos and any extra fields of a wider
  // struct) are tied to zero.
  always_comb begin
    axi_req_o          = '0;

    axi_req_o.ar.id    = ar_id;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.len   = ar_len;
    axi_req_o.ar.size  = AxSizeBeat;
    axi_req_o.ar.burst = AxBurstIncr;
    axi_req_o.ar.cache = AxCacheBufferable;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;

    axi_req_o.aw.id    = IdWrite;
    axi_req_o.aw.addr  = aw_addr;
    axi_req_o.aw.len   = aw_len;
    axi_req_o.aw.size  = AxSizeBeat;
    axi_req_o.aw.burst = AxBurstIncr;
    axi_req_o.aw.cache = AxCacheBufferable;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid |-> axi_rsp_i.b.id == IdWrite);

  a_ecc_flag_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_o |-> (ecc_o.corrected || ecc_o.uncorrectable) && ecc_o.ring_idx == '0);

  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> 13'(axi_req_o.ar.addr[11:0]) + 13'({axi_req_o.ar.len, 4'b0}) < 13'd4096);

  a_aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> 13'(axi_req_o.aw.addr[11:0]) + 13'({axi_req_o.aw.len, 4'b0}) < 13'd4096);
`endif

endmodule
