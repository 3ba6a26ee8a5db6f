// Sparse-recovery coprocessor top: seven units around one complex MAC array.
module omp_top
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = omp_pkg::apb_req_t,
    parameter type apb_rsp_t = omp_pkg::apb_rsp_t,
    parameter type axi_req_t = omp_pkg::axi_req_t,
    parameter type axi_rsp_t = omp_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output logic     irq_o
);

  localparam int unsigned Lanes = Cfg.lanes;

  // RESET
  logic rst_n;

  omp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // DMA CLIENT WIRES
  logic         desc_req_valid;
  logic         desc_req_ready;
  omp_dma_req_t desc_req;
  logic         desc_beat_valid;
  logic [127:0] desc_beat_data;
  logic         desc_beat_last;
  logic         desc_done_valid;
  logic [1:0]   desc_done_resp;

  logic         pilot_req_valid;
  logic         pilot_req_ready;
  omp_dma_req_t pilot_req;
  logic         pilot_beat_valid;
  logic [127:0] pilot_beat_data;
  logic         pilot_beat_last;
  logic         pilot_done_valid;
  logic [1:0]   pilot_done_resp;

  logic         load_req_valid;
  logic         load_req_ready;
  omp_dma_req_t load_req;
  logic         load_beat_valid;
  logic         load_beat_ready;
  logic [127:0] load_beat_data;
  logic         load_beat_last;
  logic         load_done_valid;
  logic [1:0]   load_done_resp;

  logic         wr_req_valid;
  logic         wr_req_ready;
  omp_dma_req_t wr_req;
  logic         wr_data_valid;
  logic         wr_data_ready;
  logic [127:0] wr_data;
  logic [15:0]  wr_strb;
  logic         wr_last;
  logic         wr_done_valid;
  logic [1:0]   wr_done_resp;

  // JOB MANAGER TO DATAPATH
  logic      job_valid;
  logic      job_ready;
  omp_job_t  job;
  logic      pilot_ready;
  logic      pilot_free;
  logic      done_valid;
  logic      done_ready;
  omp_done_t done;
  logic      kill_valid;
  ring_idx_t kill_ring_idx;
  logic      kill_ack;
  omp_tune_t tune;

  // RESULT STATE READ
  logic                res_rd_set;
  logic [KW-1:0]       res_rd_index;
  logic [AtomW-1:0]    res_rd_atom;
  logic [63:0]         res_rd_coef;
  logic [31:0]         res_rd_energy;

  // DICTIONARY CONTROL
  omp_slot_info_t [1:0] slot_info;
  logic [1:0]           slot_in_use;
  logic                 load_start;
  logic                 load_abort;
  omp_load_desc_t       load_desc;
  omp_load_status_e     load_status;
  logic                 load_done;
  logic                 load_read_error;
  logic [31:0]          scrub_interval;
  logic                 scrub_event_valid;
  omp_scrub_event_t     scrub_event;
  logic                 dma_ecc_valid;
  omp_ecc_flag_t        dma_ecc;
  logic                 ls_ecc_valid;
  omp_ecc_flag_t        ls_ecc;
  logic                 qstore_ecc_valid;
  omp_ecc_flag_t        qstore_ecc;
  logic                 pilot_ecc_valid;
  omp_ecc_flag_t        pilot_ecc;
  logic                 ls_wait;
  ring_idx_t            ls_wait_ring_idx;

  // DICTIONARY READ PATH
  logic                      dict_rd_valid;
  omp_dict_rd_t              dict_rd;
  logic                      dict_data_valid;
  cplx16_t [Lanes-1:0]       dict_data;
  logic                      dict_ecc_valid;
  omp_ecc_flag_t             dict_ecc;

  // LANE ARRAY
  logic                      lane_op_valid;
  omp_lane_op_t              lane_op;
  cplx_op_t   [Lanes-1:0]    lane_a;
  cplx_op_t   [Lanes-1:0]    lane_b;
  logic       [Lanes-1:0]    lane_mask;
  logic                      prod_valid;
  cplx_prod_t [Lanes-1:0]    prod;
  cplx_acc_t  [Lanes-1:0]    acc;
  logic                      sum_valid;
  cplx_sum_t                 sum;
  logic       [15:0]         sum_tag;
  logic                      best_valid;
  logic                      best_found;
  logic       [AtomW-1:0]    best_atom;
  logic       [MagW-1:0]     best_mag;

  // LS UNIT
  logic       ls_op_valid;
  logic       ls_op_ready;
  omp_ls_op_t ls_op;
  logic       pivot_valid;
  omp_pivot_t pivot;
  logic       bs_busy;
  logic       bs_done_valid;
  ring_idx_t  bs_done_ring_idx;

  // SEQUENCER TO ORTHOGONALIZER
  omp_orth_cmd_t  orth_cmd;
  omp_orth_stat_t orth_stat;

  // JOB MANAGER
  omp_job_mgr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_job_mgr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .irq_o             (irq_o),
      .desc_req_valid_o  (desc_req_valid),
      .desc_req_ready_i  (desc_req_ready),
      .desc_req_o        (desc_req),
      .desc_beat_valid_i (desc_beat_valid),
      .desc_beat_data_i  (desc_beat_data),
      .desc_beat_last_i  (desc_beat_last),
      .desc_done_valid_i (desc_done_valid),
      .desc_done_resp_i  (desc_done_resp),
      .pilot_req_valid_o (pilot_req_valid),
      .pilot_req_ready_i (pilot_req_ready),
      .pilot_req_o       (pilot_req),
      .pilot_done_valid_i(pilot_done_valid),
      .pilot_done_resp_i (pilot_done_resp),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_data_valid_o   (wr_data_valid),
      .wr_data_ready_i   (wr_data_ready),
      .wr_data_o         (wr_data),
      .wr_strb_o         (wr_strb),
      .wr_last_o         (wr_last),
      .wr_done_valid_i   (wr_done_valid),
      .wr_done_resp_i    (wr_done_resp),
      .job_valid_o       (job_valid),
      .job_ready_i       (job_ready),
      .job_o             (job),
      .pilot_ready_o     (pilot_ready),
      .pilot_free_i      (pilot_free),
      .done_valid_i      (done_valid),
      .done_ready_o      (done_ready),
      .done_i            (done),
      .kill_valid_o      (kill_valid),
      .kill_ring_idx_o   (kill_ring_idx),
      .kill_ack_i        (kill_ack),
      .tune_o            (tune),
      .ls_wait_i         (ls_wait),
      .ls_wait_ring_idx_i(ls_wait_ring_idx),
      .res_rd_set_o      (res_rd_set),
      .res_rd_index_o    (res_rd_index),
      .res_rd_atom_i     (res_rd_atom),
      .res_rd_coef_i     (res_rd_coef),
      .res_rd_energy_i   (res_rd_energy),
      .slot_info_i       (slot_info),
      .slot_in_use_o     (slot_in_use),
      .load_start_o      (load_start),
      .load_abort_o      (load_abort),
      .load_desc_o       (load_desc),
      .load_status_i     (load_status),
      .load_done_i       (load_done),
      .load_read_error_i (load_read_error),
      .scrub_interval_o  (scrub_interval),
      .ecc_valid_i       (dict_ecc_valid),
      .ecc_i             (dict_ecc),
      .ls_ecc_valid_i    (ls_ecc_valid),
      .ls_ecc_i          (ls_ecc),
      .dma_ecc_valid_i   (dma_ecc_valid),
      .dma_ecc_i         (dma_ecc),
      .qstore_ecc_valid_i(qstore_ecc_valid),
      .qstore_ecc_i      (qstore_ecc),
      .pilot_ecc_valid_i (pilot_ecc_valid),
      .pilot_ecc_i       (pilot_ecc),
      .scrub_event_valid_i(scrub_event_valid),
      .scrub_event_i     (scrub_event)
  );

  // DMA
  omp_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i),
      .desc_req_valid_i  (desc_req_valid),
      .desc_req_ready_o  (desc_req_ready),
      .desc_req_i        (desc_req),
      .desc_beat_valid_o (desc_beat_valid),
      .desc_beat_data_o  (desc_beat_data),
      .desc_beat_last_o  (desc_beat_last),
      .desc_done_valid_o (desc_done_valid),
      .desc_done_resp_o  (desc_done_resp),
      .pilot_req_valid_i (pilot_req_valid),
      .pilot_req_ready_o (pilot_req_ready),
      .pilot_req_i       (pilot_req),
      .pilot_beat_valid_o(pilot_beat_valid),
      .pilot_beat_data_o (pilot_beat_data),
      .pilot_beat_last_o (pilot_beat_last),
      .pilot_done_valid_o(pilot_done_valid),
      .pilot_done_resp_o (pilot_done_resp),
      .load_req_valid_i  (load_req_valid),
      .load_req_ready_o  (load_req_ready),
      .load_req_i        (load_req),
      .load_beat_valid_o (load_beat_valid),
      .load_beat_ready_i (load_beat_ready),
      .load_beat_data_o  (load_beat_data),
      .load_beat_last_o  (load_beat_last),
      .load_done_valid_o (load_done_valid),
      .load_done_resp_o  (load_done_resp),
      .wr_req_valid_i    (wr_req_valid),
      .wr_req_ready_o    (wr_req_ready),
      .wr_req_i          (wr_req),
      .wr_data_valid_i   (wr_data_valid),
      .wr_data_ready_o   (wr_data_ready),
      .wr_data_i         (wr_data),
      .wr_strb_i         (wr_strb),
      .wr_last_i         (wr_last),
      .wr_done_valid_o   (wr_done_valid),
      .wr_done_resp_o    (wr_done_resp),
      .ecc_valid_o       (dma_ecc_valid),
      .ecc_o             (dma_ecc)
  );

  // DICTIONARY STORE
  omp_dict_store #(
      .Cfg(Cfg)
  ) u_dict_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rd_valid_i       (dict_rd_valid),
      .rd_i             (dict_rd),
      .rd_valid_o       (dict_data_valid),
      .rd_data_o        (dict_data),
      .ecc_valid_o      (dict_ecc_valid),
      .ecc_o            (dict_ecc),
      .load_start_i     (load_start),
      .load_abort_i     (load_abort),
      .load_desc_i      (load_desc),
      .load_status_o    (load_status),
      .load_done_o      (load_done),
      .load_read_error_o(load_read_error),
      .slot_info_o      (slot_info),
      .slot_in_use_i    (slot_in_use),
      .scrub_interval_i (scrub_interval),
      .scrub_event_valid_o(scrub_event_valid),
      .scrub_event_o    (scrub_event),
      .dma_req_valid_o  (load_req_valid),
      .dma_req_ready_i  (load_req_ready),
      .dma_req_o        (load_req),
      .dma_beat_valid_i (load_beat_valid),
      .dma_beat_ready_o (load_beat_ready),
      .dma_beat_data_i  (load_beat_data),
      .dma_beat_last_i  (load_beat_last),
      .dma_done_valid_i (load_done_valid),
      .dma_done_resp_i  (load_done_resp)
  );

  // CORRELATION ARRAY
  omp_corr_array #(
      .Cfg(Cfg)
  ) u_corr_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .op_valid_i  (lane_op_valid),
      .op_i        (lane_op),
      .a_i         (lane_a),
      .b_i         (lane_b),
      .lane_mask_i (lane_mask),
      .prod_valid_o(prod_valid),
      .prod_o      (prod),
      .acc_o       (acc),
      .sum_valid_o (sum_valid),
      .sum_o       (sum),
      .sum_tag_o   (sum_tag),
      .best_valid_o(best_valid),
      .best_found_o(best_found),
      .best_atom_o (best_atom),
      .best_mag_o  (best_mag)
  );

  // SEQUENCER
  omp_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .pilot_ready_i     (pilot_ready),
      .pilot_free_o      (pilot_free),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .done_o            (done),
      .kill_valid_i      (kill_valid),
      .kill_ring_idx_i   (kill_ring_idx),
      .kill_ack_o        (kill_ack),
      .tune_i            (tune),
      .dict_rd_valid_o   (dict_rd_valid),
      .dict_rd_o         (dict_rd),
      .dict_ecc_valid_i  (dict_ecc_valid),
      .dict_ecc_i        (dict_ecc),
      .lane_op_valid_o   (lane_op_valid),
      .lane_op_o         (lane_op),
      .lane_mask_o       (lane_mask),
      .sum_valid_i       (sum_valid),
      .sum_i             (sum),
      .sum_tag_i         (sum_tag),
      .best_valid_i      (best_valid),
      .best_found_i      (best_found),
      .best_atom_i       (best_atom),
      .ls_op_valid_o     (ls_op_valid),
      .ls_op_ready_i     (ls_op_ready),
      .ls_op_o           (ls_op),
      .pivot_valid_i     (pivot_valid),
      .pivot_i           (pivot),
      .bs_busy_i         (bs_busy),
      .bs_done_valid_i   (bs_done_valid),
      .bs_done_ring_idx_i(bs_done_ring_idx),
      .ls_wait_o         (ls_wait),
      .ls_wait_ring_idx_o(ls_wait_ring_idx),
      .orth_cmd_o        (orth_cmd),
      .orth_stat_i       (orth_stat),
      .qstore_ecc_valid_o(qstore_ecc_valid),
      .qstore_ecc_o      (qstore_ecc),
      .pilot_ecc_valid_o (pilot_ecc_valid),
      .pilot_ecc_o       (pilot_ecc)
  );

  // ORTHOGONALIZER AND RESIDUAL
  omp_orth #(
      .Cfg(Cfg)
  ) u_orth (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cmd_i             (orth_cmd),
      .stat_o            (orth_stat),
      .tune_i            (tune),
      .pilot_beat_valid_i(pilot_beat_valid),
      .pilot_beat_data_i (pilot_beat_data),
      .pilot_beat_last_i (pilot_beat_last),
      .dict_valid_i      (dict_data_valid),
      .dict_data_i       (dict_data),
      .lane_a_o          (lane_a),
      .lane_b_o          (lane_b),
      .prod_valid_i      (prod_valid),
      .prod_i            (prod),
      .acc_i             (acc),
      .sum_valid_i       (sum_valid),
      .sum_i             (sum),
      .sum_tag_i         (sum_tag),
      .pivot_valid_i     (pivot_valid),
      .pivot_i           (pivot)
  );

  // LS UNIT
  omp_ls #(
      .Cfg(Cfg)
  ) u_ls (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .op_valid_i        (ls_op_valid),
      .op_ready_o        (ls_op_ready),
      .op_i              (ls_op),
      .tune_i            (tune),
      .pivot_valid_o     (pivot_valid),
      .pivot_o           (pivot),
      .bs_busy_o         (bs_busy),
      .bs_done_valid_o   (bs_done_valid),
      .bs_done_ring_idx_o(bs_done_ring_idx),
      .kill_valid_i      (kill_valid),
      .kill_ring_idx_i   (kill_ring_idx),
      .rd_set_i          (res_rd_set),
      .rd_index_i        (res_rd_index),
      .rd_atom_o         (res_rd_atom),
      .rd_coef_o         (res_rd_coef),
      .rd_energy_o       (res_rd_energy),
      .ecc_valid_o       (ls_ecc_valid),
      .ecc_o             (ls_ecc)
  );

endmodule
