// Descriptor and pilot reads for the job places, with the descriptor checks.
module omp_job_fetch
  import omp_pkg::*;
  import omp_jm_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // registers and ring state
    input  logic             enable_i,
    input  addr_t            sq_base_i,
    input  ring_ptr_t        sq_tail_i,
    input  ring_ptr_t        cq_head_i,
    input  ring_ptr_t        cq_tail_i,
    input  logic             pointer_write_i,  // SQ_TAIL or CQ_HEAD write in its access cycle
    output ring_ptr_t        sq_head_o,
    output ring_ptr_t        sq_commit_o,      // SQ_HEAD plus a descriptor read in flight
    output logic             fetching_o,

    // descriptor reads
    output logic                              desc_req_valid_o,
    input  logic                              desc_req_ready_i,
    output omp_dma_req_t                      desc_req_o,
    input  logic                              desc_beat_valid_i,
    input  logic                              desc_done_valid_i,
    input  logic         [               1:0] desc_done_resp_i,

    // pilot reads
    output logic               pilot_req_valid_o,
    input  logic               pilot_req_ready_i,
    output omp_dma_req_t       pilot_req_o,
    input  logic               pilot_done_valid_i,
    input  logic         [1:0] pilot_done_resp_i,

    // dictionary slots
    input omp_slot_info_t [1:0] slot_info_i,
    input logic                 load_accept_i,
    input logic                 load_slot_i,

    // descriptor fetch for the places
    input  logic          free_valid_i,
    input  logic          free_place_i,
    input  logic          fetch_retire_i,   // the fetched place retires this cycle
    // the tag travels with the descriptor and is never checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  omp_desc_t     check_desc_i,     // descriptor held by the fetched place
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          start_fetch_o,
    output logic          fetch_place_o,
    output logic          beat_write_o,
    output logic    [1:0] beat_index_o,
    output logic          desc_done_o,
    output logic          desc_err_o,
    output logic          checking_o,
    output logic          deciding_o,
    output logic          check_fail_o,
    output omp_status_e   check_status_o,

    // pilot reads for the places
    input  logic              pilot_start_i,
    input  logic              pilot_pick_i,
    input  logic [AddrW-1:0]  pick_addr_i,
    input  logic [     15:0]  pick_m_i,
    input  logic              buffer_release_i,
    output logic              pilot_idle_o,
    output logic              pilot_place_o,
    output logic              pilot_done_o,
    output logic              pilot_err_o,
    output logic              buffer_busy_o,
    output logic              buffer_full_o,
    output logic              buffer_place_o
);

  localparam int unsigned PilotsPerBeat = 4;

  typedef enum logic [2:0] {
    FetchIdle   = 3'd0,
    FetchReq    = 3'd1,
    FetchData   = 3'd2,
    FetchCheck  = 3'd3,
    FetchDecide = 3'd4
  } fetch_state_e;

  typedef enum logic [1:0] {
    PilotIdle = 2'd0,
    PilotReq  = 2'd1,
    PilotWait = 2'd2
  } pilot_state_e;

  ring_ptr_t           sq_head_q;
  fetch_state_e        fetch_state_q;
  logic                fetch_place_q;
  logic         [ 1:0] beat_q;
  logic                desc_req_valid_q;
  omp_dma_req_t        desc_req_q;
  logic                invalid_q;
  pilot_state_e        pilot_state_q;
  logic                pilot_place_q;
  logic                pilot_req_valid_q;
  omp_dma_req_t        pilot_req_q;
  logic                buffer_busy_q;  // pilot buffer owned by a job
  logic                buffer_full_q;  // and its pilots have all arrived
  logic                buffer_place_q;

  // FETCH ADMISSION
  // A descriptor is consumed only with a completion entry reserved for it and a place in the
  // reorder table, so every consumed entry can complete without stalling half way.
  // The registers check SQ_TAIL and CQ_HEAD writes in their setup cycle against sq_commit, so
  // no read may start in the access cycle, when the new pointer is about to land.
  ring_ptr_t reserved;
  ring_ptr_t in_flight;
  ring_ptr_t submitted;
  logic      start_fetch;
  logic      read_started;

  assign reserved = sq_head_q - cq_head_i;
  assign in_flight = sq_head_q - cq_tail_i;
  assign submitted = sq_tail_i - sq_head_q;
  assign start_fetch = enable_i && (fetch_state_q == FetchIdle) && !pointer_write_i
      && (submitted != '0) && (submitted <= ring_ptr_t'(RingSpan))
      && free_valid_i && (reserved < ring_ptr_t'(RingSpan))
      && (in_flight < ring_ptr_t'(ReorderDepth));
  assign read_started = start_fetch || (fetch_state_q == FetchReq) || (fetch_state_q == FetchData);

  // DESCRIPTOR CHECKS
  // The tag is never checked, and of each address only its alignment and range bits.
  /* verilator lint_off UNUSEDSIGNAL */
  omp_desc_t                  check_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       field_invalid;
  logic           [MW+NW-1:0] entries;
  logic                       slot_not_ready;
  logic                       slot_mismatch;
  omp_slot_info_t             slot_info;
  logic                       desc_err;
  logic                       check_fail;
  omp_status_e                check_status;

  assign check_desc = check_desc_i;
  assign entries = check_desc.m[MW-1:0] * check_desc.n[NW-1:0];

  always_comb begin
    field_invalid = 1'b0;
    if ((check_desc.m == '0) || (check_desc.m > 16'(Cfg.m_max))) field_invalid = 1'b1;
    if ((check_desc.n == '0) || (check_desc.n > 16'(Cfg.n_max))) field_invalid = 1'b1;
    if (entries > (MW + NW)'(SlotEntries)) field_invalid = 1'b1;
    if ((check_desc.k == '0) || (16'(check_desc.k) > 16'(Cfg.k_max))) field_invalid = 1'b1;
    if ((16'(check_desc.k) > check_desc.m) || (16'(check_desc.k) > check_desc.n)) begin
      field_invalid = 1'b1;
    end
    if (check_desc.flags != '0) field_invalid = 1'b1;
    if ((check_desc.pilot_addr[3:0] != '0) || (check_desc.pilot_addr[63:AddrW] != '0)) begin
      field_invalid = 1'b1;
    end
    if ((check_desc.result_addr[3:0] != '0) || (check_desc.result_addr[63:AddrW] != '0)) begin
      field_invalid = 1'b1;
    end
    // NaN, infinity, or below zero (minus zero is allowed)
    if ((check_desc.threshold[30:23] == 8'hFF)
        || (check_desc.threshold[31] && (check_desc.threshold[30:0] != '0))) begin
      field_invalid = 1'b1;
    end
  end

  // A load start accepted in the check cycle is ordered first, so its slot counts as LOADING.
  // A refused start changes no slot and is not seen here.
  assign slot_info = slot_info_i[check_desc.slot];
  assign slot_not_ready = (slot_info.state != SlotValid)
      || (load_accept_i && (load_slot_i == check_desc.slot));
  assign slot_mismatch = (slot_info.m != check_desc.m[MW-1:0])
      || (slot_info.n != check_desc.n[NW-1:0]) || (slot_info.dict_id != check_desc.dict_id);
  assign desc_err = desc_done_resp_i != RespOkay && desc_done_resp_i != RespExokay;

  always_comb begin
    check_fail   = 1'b1;
    check_status = StatusOk;
    if (invalid_q) begin
      check_status = StatusDescInvalid;
    end else if (slot_not_ready) begin
      check_status = StatusDictNotReady;
    end else if (slot_mismatch) begin
      check_status = StatusDictMismatch;
    end else begin
      check_fail = 1'b0;
    end
  end

  // PILOT READ COMPLETION
  logic pilot_done;
  logic pilot_err;

  assign pilot_done = (pilot_state_q == PilotWait) && pilot_done_valid_i;
  assign pilot_err  = pilot_done_resp_i != RespOkay && pilot_done_resp_i != RespExokay;

  // FETCHER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q        <= '0;
      fetch_state_q    <= FetchIdle;
      fetch_place_q    <= 1'b0;
      beat_q           <= '0;
      desc_req_valid_q <= 1'b0;
      desc_req_q       <= '0;
      invalid_q        <= 1'b0;
    end else begin
      case (fetch_state_q)
        FetchIdle:
        if (start_fetch) begin
          fetch_state_q    <= FetchReq;
          fetch_place_q    <= free_place_i;
          beat_q           <= '0;
          desc_req_valid_q <= 1'b1;
          desc_req_q.addr  <= sq_base_i + addr_t'({sq_head_q[RingIdxW-1:0], 6'd0});
          desc_req_q.beats <= BeatCountW'(DescBeats);
        end
        FetchReq:
        if (desc_req_ready_i) begin
          desc_req_valid_q <= 1'b0;
          fetch_state_q    <= FetchData;
        end
        FetchData: begin
          if (desc_beat_valid_i) begin
            beat_q <= beat_q + 1'b1;
          end
          if (desc_done_valid_i) begin
            sq_head_q     <= sq_head_q + 1'b1;
            fetch_state_q <= fetch_retire_i ? FetchIdle : FetchCheck;
          end
        end
        FetchCheck: begin
          invalid_q     <= field_invalid;
          fetch_state_q <= fetch_retire_i ? FetchIdle : FetchDecide;
        end
        FetchDecide: fetch_state_q <= FetchIdle;
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // PILOT READER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_state_q     <= PilotIdle;
      pilot_place_q     <= 1'b0;
      pilot_req_valid_q <= 1'b0;
      pilot_req_q       <= '0;
      buffer_busy_q     <= 1'b0;
      buffer_full_q     <= 1'b0;
      buffer_place_q    <= 1'b0;
    end else begin
      case (pilot_state_q)
        PilotIdle:
        if (pilot_start_i) begin
          pilot_state_q     <= PilotReq;
          pilot_place_q     <= pilot_pick_i;
          pilot_req_valid_q <= 1'b1;
          pilot_req_q.addr  <= pick_addr_i;
          pilot_req_q.beats <= (pick_m_i + 16'(PilotsPerBeat - 1)) >> 2;
        end
        PilotReq:
        if (pilot_req_ready_i) begin
          pilot_req_valid_q <= 1'b0;
          pilot_state_q     <= PilotWait;
        end
        PilotWait: if (pilot_done_valid_i) pilot_state_q <= PilotIdle;
        default:   pilot_state_q <= PilotIdle;
      endcase

      if (pilot_start_i) begin
        buffer_busy_q  <= 1'b1;
        buffer_full_q  <= 1'b0;
        buffer_place_q <= pilot_pick_i;
      end else if (buffer_release_i) begin
        buffer_busy_q <= 1'b0;
        buffer_full_q <= 1'b0;
      end else if (pilot_done && !pilot_err) begin
        buffer_full_q <= 1'b1;
      end
    end
  end


  // OUTPUTS
  assign sq_head_o         = sq_head_q;
  assign sq_commit_o       = sq_head_q + ring_ptr_t'(read_started);
  assign fetching_o        = fetch_state_q != FetchIdle;
  assign desc_req_valid_o  = desc_req_valid_q;
  assign desc_req_o        = desc_req_q;
  assign start_fetch_o     = start_fetch;
  assign fetch_place_o     = fetch_place_q;
  assign beat_write_o      = (fetch_state_q == FetchData) && desc_beat_valid_i;
  assign beat_index_o      = beat_q;
  assign desc_done_o       = (fetch_state_q == FetchData) && desc_done_valid_i;
  assign desc_err_o        = desc_err;
  assign checking_o        = fetch_state_q == FetchCheck;
  assign deciding_o        = fetch_state_q == FetchDecide;
  assign check_fail_o      = check_fail;
  assign check_status_o    = check_status;
  assign pilot_req_valid_o = pilot_req_valid_q;
  assign pilot_req_o       = pilot_req_q;
  assign pilot_idle_o      = pilot_state_q == PilotIdle;
  assign pilot_place_o     = pilot_place_q;
  assign pilot_done_o      = pilot_done;
  assign pilot_err_o       = pilot_err;
  assign buffer_busy_o     = buffer_busy_q;
  assign buffer_full_o     = buffer_full_q;
  assign buffer_place_o    = buffer_place_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ));

  a_pilot_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_req_valid_o && !pilot_req_ready_i |=> pilot_req_valid_o && $stable(
      pilot_req_o
  ));

  a_tail_not_behind_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_tail_i - sq_commit_o <= ring_ptr_t'(RingSpan));

  a_no_start_on_pointer_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_write_i |-> !start_fetch);

  a_desc_beats_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i || desc_done_valid_i |-> fetch_state_q == FetchData);

  a_pilot_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_done_valid_i |-> pilot_state_q == PilotWait);

  a_pilot_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_start_i |-> (pilot_state_q == PilotIdle) && !buffer_busy_q);
`endif

endmodule
