// Pilot buffer: the next job's pilots, four SECDED words a row.
module omp_pilot_buf
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // DMA pilot beats
    input  logic                             beat_valid_i,
    input  logic          [           127:0] beat_data_i,
    input  logic                             beat_last_i,
    // row read for the move into the residual
    input  logic                             rd_i,
    input  logic          [   PilotRowW-1:0] rd_row_i,
    input  logic                             rd_first_i,
    input  ring_idx_t                        rd_ring_idx_i,
    output logic                             valid_o,
    output logic          [   PilotRowW-1:0] row_o,
    output logic                             first_o,
    output cplx16_t       [PilotsPerRow-1:0] data_o,
    output logic                             ecc_valid_o,    // with data_o, one a row read
    output omp_ecc_flag_t                    ecc_o
);

  localparam int unsigned Depth = (Cfg.m_max + PilotsPerRow - 1) / PilotsPerRow;
  localparam int unsigned RamAddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned WordW = 39;
  localparam int unsigned Width = PilotsPerRow * WordW;

  typedef logic [RamAddrW-1:0] addr_t;

  // WRITE POINTER
  // The job manager starts a pilot read only after the previous pilots have been moved, so
  // every read starts at row zero.
  addr_t wr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
    end else if (beat_valid_i) begin
      wr_addr_q <= beat_last_i ? '0 : wr_addr_q + 1'b1;
    end
  end

  // ENCODE
  logic [Width-1:0] wdata;

  for (genvar w = 0; w < PilotsPerRow; w++) begin : g_enc
    omp_secded_enc u_enc (
        .data_i(beat_data_i[32*w+:32]),
        .code_o(wdata[WordW*w+:WordW])
    );
  end

  // RAM
  logic              ram_en;
  addr_t             ram_addr;
  logic  [Width-1:0] rdata;

  assign ram_en   = beat_valid_i || rd_i;
  assign ram_addr = beat_valid_i ? wr_addr_q : addr_t'(rd_row_i);

  omp_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (beat_valid_i),
      .addr_i (ram_addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // READ TRACKING
  logic                      rd_1q;
  logic      [PilotRowW-1:0] row_1q;
  logic                      first_1q;
  ring_idx_t                 ring_idx_1q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_1q       <= 1'b0;
      row_1q      <= '0;
      first_1q    <= 1'b0;
      ring_idx_1q <= '0;
    end else begin
      rd_1q       <= rd_i && !beat_valid_i;
      row_1q      <= rd_row_i;
      first_1q    <= rd_first_i;
      ring_idx_1q <= rd_ring_idx_i;
    end
  end

  // DECODE
  logic [PilotsPerRow-1:0][31:0] dec_data;
  logic [PilotsPerRow-1:0]       dec_corrected;
  logic [PilotsPerRow-1:0]       dec_fatal;

  for (genvar w = 0; w < PilotsPerRow; w++) begin : g_dec
    omp_secded_dec u_dec (
        .code_i         (rdata[WordW*w+:WordW]),
        .data_o         (dec_data[w]),
        .corrected_o    (dec_corrected[w]),
        .uncorrectable_o(dec_fatal[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o     <= 1'b0;
      row_o       <= '0;
      first_o     <= 1'b0;
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      valid_o             <= rd_1q;
      row_o               <= row_1q;
      first_o             <= first_1q;
      ecc_valid_o         <= rd_1q && (|dec_corrected || |dec_fatal);
      ecc_o.corrected     <= |dec_corrected;
      ecc_o.uncorrectable <= |dec_fatal;
      ecc_o.ring_idx      <= ring_idx_1q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_1q) begin
      data_o <= dec_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_during_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_i && beat_valid_i))
  else $error("pilot move read while the DMA fills the buffer");

  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_i |-> 32'(rd_row_i) < Depth);

  a_fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !beat_last_i |-> 32'(wr_addr_q) < Depth - 1);

  a_ecc_flag_names_a_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_o |-> ecc_o.corrected || ecc_o.uncorrectable);
`endif

endmodule
