// CRC-32 as in zlib over a 16-byte beat with 1 to 16 valid bytes a cycle.
module omp_crc32 (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,  // restart from the initial value
    input  logic         valid_i,
    input  logic [127:0] data_i,   // byte 0 in bits 7:0, first in the stream
    input  logic [  4:0] bytes_i,  // valid bytes from byte 0, 1 to 16
    output logic [ 31:0] crc_o
);

  localparam int unsigned BeatBytes = 16;
  localparam logic [31:0] Poly = 32'hEDB88320;
  localparam logic [31:0] Init = 32'hFFFFFFFF;

  typedef logic [31:0][127:0] data_mask_t;
  typedef logic [BeatBytes-1:0][31:0][31:0] state_mask_t;

  // MATRIX TABLES
  // The register update is linear in the state and the data, so every next-state bit is
  // the parity of a constant mask over them. Partial beats are shifted so that their
  // bytes come last behind zero bytes, which leave a zero state at zero, and the state
  // is advanced by the matrix for the byte count.
  function automatic logic [31:0] byte_step(logic [31:0] state, logic [7:0] value);
    logic [31:0] next;
    next = state ^ {24'd0, value};
    for (int b = 0; b < 8; b++) begin
      next = next[0] ? (next >> 1) ^ Poly : next >> 1;
    end
    return next;
  endfunction

  function automatic data_mask_t data_masks();
    data_mask_t masks;
    logic [31:0] column;
    logic [127:0] unit;
    masks = '0;
    for (int i = 0; i < 128; i++) begin
      unit   = 128'd1 << i;
      column = '0;
      for (int p = 0; p < int'(BeatBytes); p++) begin
        column = byte_step(column, unit[8*p+:8]);
      end
      for (int j = 0; j < 32; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  function automatic state_mask_t state_masks();
    state_mask_t masks;
    logic [31:0] column;
    for (int s = 0; s < 32; s++) begin
      column = 32'd1 << s;
      for (int k = 0; k < int'(BeatBytes); k++) begin
        column = byte_step(column, 8'd0);
        for (int j = 0; j < 32; j++) begin
          masks[k][j][s] = column[j];
        end
      end
    end
    return masks;
  endfunction

  localparam data_mask_t DataMask = data_masks();
  localparam state_mask_t StateMask = state_masks();

  // NEXT STATE
  logic [31:0] state_q;
  logic [127:0] aligned;
  logic [3:0] count_index;
  logic [31:0] data_term;
  logic [BeatBytes-1:0][31:0] state_term;
  logic [31:0] state_d;

  assign count_index = 4'(bytes_i - 5'd1);
  assign aligned = data_i << {~count_index, 3'd0};

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      data_term[j] = ^(DataMask[j] & aligned);
      for (int k = 0; k < int'(BeatBytes); k++) begin
        state_term[k][j] = ^(StateMask[k][j] & state_q);
      end
    end
  end

  assign state_d = state_term[count_index] ^ data_term;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Init;
    end else if (clear_i) begin
      state_q <= Init;
    end else if (valid_i) begin
      state_q <= state_d;
    end
  end

  assign crc_o = ~state_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_byte_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> bytes_i >= 5'd1 && bytes_i <= 5'd16);
`endif

endmodule
