// APB4 register file, load control and the interrupt.
module omp_regs
  import omp_pkg::*;
  import omp_jm_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg,
    parameter type apb_req_t = omp_pkg::apb_req_t,
    parameter type apb_rsp_t = omp_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // PPROT is not used, because every register is open to every access type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // control
    output logic             enable_o,
    output addr_t            sq_base_o,
    output ring_ptr_t        sq_tail_o,
    output logic             pointer_write_o,   // SQ_TAIL or CQ_HEAD write in its access cycle
    output addr_t            cq_base_o,
    output ring_ptr_t        cq_head_o,
    output logic      [31:0] watchdog_limit_o,
    output logic             abort_valid_o,
    output ring_idx_t        abort_idx_o,
    output omp_tune_t        tune_o,
    output logic      [31:0] scrub_interval_o,

    // dictionary loads
    output logic                   load_start_o,
    output logic                   load_accept_o,
    output logic                   load_abort_o,
    output omp_load_desc_t         load_desc_o,
    input  omp_load_status_e       load_status_i,
    input  logic                   load_done_i,
    input  logic                   load_read_error_i,
    input  omp_slot_info_t   [1:0] slot_info_i,

    // engine state
    input ring_ptr_t        sq_head_i,
    input ring_ptr_t        sq_commit_i,    // SQ_HEAD plus a descriptor read in flight
    input ring_ptr_t        cq_tail_i,
    input logic      [31:0] cq_sequence_i,
    input logic             busy_i,

    // events
    input logic                    ecc_valid_i,
    input omp_ecc_flag_t           ecc_i,
    input logic                    ls_ecc_valid_i,
    input omp_ecc_flag_t           ls_ecc_i,
    input logic             [31:0] ls_ecc_tag_i,
    input logic                    dma_ecc_valid_i,
    input omp_ecc_flag_t           dma_ecc_i,
    input logic                    qstore_ecc_valid_i,
    input omp_ecc_flag_t           qstore_ecc_i,
    input logic                    pilot_ecc_valid_i,
    input omp_ecc_flag_t           pilot_ecc_i,
    input logic                    scrub_event_valid_i,
    input omp_scrub_event_t        scrub_event_i,
    input omp_jm_events_t          events_i,
    input logic                    log_valid_i,
    input omp_log_entry_t          log_i
);

  // REGISTER MAP
  typedef logic [11:0] offset_t;

  localparam offset_t RegId = 12'h000;
  localparam offset_t RegBuildLanesK = 12'h004;
  localparam offset_t RegBuildMN = 12'h008;
  localparam offset_t RegCtrl = 12'h00C;
  localparam offset_t RegStatus = 12'h010;
  localparam offset_t RegSqBaseLo = 12'h020;
  localparam offset_t RegSqBaseHi = 12'h024;
  localparam offset_t RegSqTail = 12'h028;
  localparam offset_t RegSqHead = 12'h02C;
  localparam offset_t RegCqBaseLo = 12'h030;
  localparam offset_t RegCqBaseHi = 12'h034;
  localparam offset_t RegCqTail = 12'h038;
  localparam offset_t RegCqHead = 12'h03C;
  localparam offset_t RegIrqStatus = 12'h040;
  localparam offset_t RegIrqEnable = 12'h044;
  localparam offset_t RegWatchdogLimit = 12'h048;
  localparam offset_t RegAbort = 12'h04C;
  localparam offset_t RegPivotThreshold = 12'h050;
  localparam offset_t RegRejectLimit = 12'h054;
  localparam offset_t RegStallRatio = 12'h058;
  localparam offset_t RegCqSequence = 12'h05C;
  localparam offset_t RegLoadSrcLo = 12'h060;
  localparam offset_t RegLoadSrcHi = 12'h064;
  localparam offset_t RegLoadShape = 12'h068;
  localparam offset_t RegLoadDictId = 12'h06C;
  localparam offset_t RegLoadCrc = 12'h070;
  localparam offset_t RegLoadCtrl = 12'h074;
  localparam offset_t RegLoadStatus = 12'h078;
  localparam offset_t RegSlot0State = 12'h080;
  localparam offset_t RegSlot0Shape = 12'h084;
  localparam offset_t RegSlot0DictId = 12'h088;
  localparam offset_t RegSlot1State = 12'h090;
  localparam offset_t RegSlot1Shape = 12'h094;
  localparam offset_t RegSlot1DictId = 12'h098;
  localparam offset_t RegErrlogStatus = 12'h0A0;
  localparam offset_t RegErrlogEntry0 = 12'h0A4;
  localparam offset_t RegErrlogEntry1 = 12'h0A8;
  localparam offset_t RegErrlogEntry2 = 12'h0AC;
  localparam offset_t RegErrlogPop = 12'h0B0;
  localparam offset_t RegCntJobs = 12'h0C0;
  localparam offset_t RegCntJobErrors = 12'h0C4;
  localparam offset_t RegCntEccCorrected = 12'h0C8;
  localparam offset_t RegCntEccFatal = 12'h0CC;
  localparam offset_t RegCntAxiErrors = 12'h0D0;
  localparam offset_t RegCntWatchdog = 12'h0D4;
  localparam offset_t RegCntAborts = 12'h0D8;
  localparam offset_t RegCntAbortsIgnored = 12'h0DC;
  localparam offset_t RegCntPivotRejects = 12'h0E0;
  localparam offset_t RegCntLoadFails = 12'h0E4;
  localparam offset_t RegCntCompletionErr = 12'h0E8;
  localparam offset_t RegScrubInterval = 12'h100;

  localparam logic [31:0] EngineId = 32'h4F4D_5031;
  localparam logic [31:0] WatchdogReset = 32'h000F_4240;
  localparam logic [31:0] PivotThresholdReset = 32'h3A80_0000;
  localparam logic [CountW-1:0] RejectLimitReset = CountW'(4);
  localparam logic [31:0] Fp32One = 32'h3F80_0000;
  localparam logic [31:0] Fp32MinusZero = 32'h8000_0000;

  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqLoadDone = 2;
  localparam int unsigned IrqW = 3;

  // APB PHASES
  // Read data and the error answer are formed in the first cycle of a transfer (its setup
  // phase) and registered, so the access phase needs no wait state and the port outputs come
  // from flops. A transfer whose setup phase fell into reset is answered one cycle later.
  logic    armed_q;  // the answer of the current transfer is registered
  logic    capture;
  logic    access;
  offset_t offset;
  logic    aligned;

  assign capture = apb_req_i.psel && !armed_q;
  assign access  = apb_req_i.psel && apb_req_i.penable && armed_q;
  assign offset  = apb_req_i.paddr[11:0];
  assign aligned = apb_req_i.paddr[1:0] == 2'b00;

  // STATE
  logic                           enable_q;
  addr_t                          sq_base_q;
  ring_ptr_t                      sq_tail_q;
  addr_t                          cq_base_q;
  ring_ptr_t                      cq_head_q;
  logic           [     IrqW-1:0] irq_status_q;
  logic           [     IrqW-1:0] irq_enable_q;
  logic                           irq_q;
  logic           [         31:0] watchdog_limit_q;
  logic                           abort_valid_q;
  ring_idx_t                      abort_idx_q;
  logic           [         31:0] pivot_threshold_q;
  logic           [   CountW-1:0] reject_limit_q;
  logic           [         31:0] stall_ratio_q;
  logic           [         31:0] load_src_lo_q;
  logic           [         15:0] load_src_hi_q;
  logic           [         31:0] load_shape_q;
  logic           [         31:0] load_dict_id_q;
  logic           [         31:0] load_crc_q;
  logic                           load_start_q;
  logic                           load_shape_ok_q;
  logic                           load_abort_q;
  omp_load_desc_t                 load_desc_q;
  logic                           load_running_q;
  logic                           load_refused_q;
  logic           [         31:0] scrub_interval_q;
  logic           [         31:0] rdata_q;
  logic                           slverr_q;
  logic                           write_ok_q;
  logic                           pointer_write_q;

  // ERROR LOG AND COUNTERS
  logic                           log_error;
  logic                           log_out_valid;
  logic                           log_pop;
  omp_log_entry_t                 log_head;
  logic           [LogCountW-1:0] log_count;
  logic           [         15:0] log_lost;
  logic           [         31:0] counter           [NumCounters];

  omp_errlog u_errlog (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .log_valid_i        (log_valid_i),
      .log_i              (log_i),
      .log_pop_i          (log_pop),
      .load_start_i       (load_start_q),
      .load_done_i        (load_done_i),
      .load_status_i      (load_status_i),
      .load_read_error_i  (load_read_error_i),
      .load_dict_id_i     (load_desc_q.dict_id),
      .load_slot_i        (load_desc_q.slot),
      .slot_info_i        (slot_info_i),
      .ecc_valid_i        (ecc_valid_i),
      .ecc_i              (ecc_i),
      .ls_ecc_valid_i     (ls_ecc_valid_i),
      .ls_ecc_i           (ls_ecc_i),
      .ls_ecc_tag_i       (ls_ecc_tag_i),
      .dma_ecc_valid_i    (dma_ecc_valid_i),
      .dma_ecc_i          (dma_ecc_i),
      .qstore_ecc_valid_i (qstore_ecc_valid_i),
      .qstore_ecc_i       (qstore_ecc_i),
      .pilot_ecc_valid_i  (pilot_ecc_valid_i),
      .pilot_ecc_i        (pilot_ecc_i),
      .scrub_event_valid_i(scrub_event_valid_i),
      .scrub_event_i      (scrub_event_i),
      .events_i           (events_i),
      .error_o            (log_error),
      .log_out_valid_o    (log_out_valid),
      .log_head_o         (log_head),
      .log_count_o        (log_count),
      .log_lost_o         (log_lost),
      .counter_o          (counter)
  );

  // WRITE LEGALITY
  logic             mapped;
  logic             read_only;
  logic             write_only;
  logic             value_ok;
  logic             load_busy;
  logic      [31:0] wdata;
  ring_ptr_t        new_pointer;
  logic             start_bit;
  logic             abort_bit;

  assign wdata       = apb_req_i.pwdata;
  assign new_pointer = wdata[RingPtrW-1:0];
  assign start_bit   = wdata[0];
  assign abort_bit   = wdata[1];
  assign load_busy   = (load_running_q && !load_done_i) || (load_status_i == LoadBusy);

  always_comb begin
    mapped     = aligned;
    read_only  = 1'b0;
    write_only = 1'b0;
    value_ok   = 1'b1;
    case (offset)
      RegId, RegBuildLanesK, RegBuildMN, RegStatus, RegSqHead, RegCqTail, RegCqSequence,
      RegLoadStatus, RegSlot0State, RegSlot0Shape, RegSlot0DictId, RegSlot1State,
      RegSlot1Shape, RegSlot1DictId, RegErrlogStatus, RegErrlogEntry0, RegErrlogEntry1,
      RegErrlogEntry2, RegCntJobs, RegCntJobErrors, RegCntEccCorrected, RegCntEccFatal,
      RegCntAxiErrors, RegCntWatchdog, RegCntAborts, RegCntAbortsIgnored,
      RegCntPivotRejects, RegCntLoadFails, RegCntCompletionErr:
      read_only = 1'b1;
      RegAbort, RegLoadCtrl, RegErrlogPop: write_only = 1'b1;
      RegSqBaseLo: value_ok = (wdata[5:0] == '0) && !enable_q;
      RegCqBaseLo: value_ok = (wdata[3:0] == '0) && !enable_q;
      RegSqBaseHi, RegCqBaseHi: value_ok = !enable_q;
      RegSqTail:
      value_ok = (new_pointer - sq_head_i <= ring_ptr_t'(RingSpan))
          && (new_pointer - sq_commit_i <= ring_ptr_t'(RingSpan));
      RegCqHead:
      value_ok = (cq_tail_i - new_pointer <= ring_ptr_t'(RingSpan))
          && (sq_commit_i - new_pointer <= ring_ptr_t'(RingSpan));
      RegPivotThreshold:
      value_ok = !wdata[31] && (wdata[30:23] != 8'h00) && (wdata[30:23] != 8'hFF);
      RegStallRatio: value_ok = (wdata <= Fp32One) || (wdata == Fp32MinusZero);
      RegLoadSrcLo: value_ok = wdata[3:0] == '0;
      RegCtrl, RegIrqStatus, RegIrqEnable, RegWatchdogLimit, RegRejectLimit, RegLoadSrcHi,
      RegLoadShape, RegLoadDictId, RegLoadCrc, RegScrubInterval:
      ;
      default: mapped = 1'b0;
    endcase
    if (offset == RegLoadCtrl) begin
      value_ok = !(start_bit && abort_bit) && !(start_bit && load_busy);
    end
  end

  // STATUS OF A LOAD BEING STARTED
  // The dictionary store takes a START in the cycle after the write, and LOAD_STATUS follows
  // one cycle later. A read whose setup phase falls in that cycle gets the status the start
  // is about to give. The shape is checked at the write with the dictionary store's rule.
  logic             [31:0] shape_entries;
  logic                    shape_ok;
  omp_load_status_e        load_status;

  assign shape_entries = 32'(load_shape_q[15:0]) * 32'(load_shape_q[31:16]);
  assign shape_ok = (load_shape_q[15:0] != '0) && (32'(load_shape_q[15:0]) <= Cfg.m_max)
      && (load_shape_q[31:16] != '0) && (32'(load_shape_q[31:16]) <= Cfg.n_max)
      && (shape_entries <= SlotEntries);
  assign load_status = !load_start_q ? load_status_i : load_shape_ok_q ? LoadBusy : LoadBadShape;

  // READ MUX
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    case (offset)
      RegId: rdata = EngineId;
      RegBuildLanesK: rdata = {16'(Cfg.k_max), 16'(Cfg.lanes)};
      RegBuildMN: rdata = {16'(Cfg.n_max), 16'(Cfg.m_max)};
      RegCtrl: rdata = {31'd0, enable_q};
      RegStatus: rdata = {30'd0, load_busy, busy_i};
      RegSqBaseLo: rdata = sq_base_q[31:0];
      RegSqBaseHi: rdata = {16'd0, sq_base_q[47:32]};
      RegSqTail: rdata = 32'(sq_tail_q);
      RegSqHead: rdata = 32'(sq_head_i);
      RegCqBaseLo: rdata = cq_base_q[31:0];
      RegCqBaseHi: rdata = {16'd0, cq_base_q[47:32]};
      RegCqTail: rdata = 32'(cq_tail_i);
      RegCqHead: rdata = 32'(cq_head_q);
      RegIrqStatus: rdata = 32'(irq_status_q);
      RegIrqEnable: rdata = 32'(irq_enable_q);
      RegWatchdogLimit: rdata = watchdog_limit_q;
      RegPivotThreshold: rdata = pivot_threshold_q;
      RegRejectLimit: rdata = 32'(reject_limit_q);
      RegStallRatio: rdata = stall_ratio_q;
      RegCqSequence: rdata = cq_sequence_i;
      RegLoadSrcLo: rdata = load_src_lo_q;
      RegLoadSrcHi: rdata = {16'd0, load_src_hi_q};
      RegLoadShape: rdata = load_shape_q;
      RegLoadDictId: rdata = load_dict_id_q;
      RegLoadCrc: rdata = load_crc_q;
      RegLoadStatus: rdata = {23'd0, load_desc_q.slot, 4'd0, load_status};
      RegSlot0State: rdata = 32'(slot_info_i[0].state);
      RegSlot0Shape: rdata = {16'(slot_info_i[0].n), 16'(slot_info_i[0].m)};
      RegSlot0DictId: rdata = slot_info_i[0].dict_id;
      RegSlot1State: rdata = 32'(slot_info_i[1].state);
      RegSlot1Shape: rdata = {16'(slot_info_i[1].n), 16'(slot_info_i[1].m)};
      RegSlot1DictId: rdata = slot_info_i[1].dict_id;
      RegErrlogStatus: rdata = {log_lost, 16'(log_count)};
      RegErrlogEntry0:
      if (log_out_valid) begin
        rdata = {3'd0, log_head.source, 7'd0, log_head.kind, log_head.ring_idx, log_head.code};
      end
      RegErrlogEntry1: if (log_out_valid) rdata = log_head.info;
      RegErrlogEntry2: if (log_out_valid) rdata = log_head.detail;
      RegCntJobs: rdata = counter[CntJobs];
      RegCntJobErrors: rdata = counter[CntJobErrors];
      RegCntEccCorrected: rdata = counter[CntEccCorrected];
      RegCntEccFatal: rdata = counter[CntEccFatal];
      RegCntAxiErrors: rdata = counter[CntAxiErrors];
      RegCntWatchdog: rdata = counter[CntWatchdog];
      RegCntAborts: rdata = counter[CntAborts];
      RegCntAbortsIgnored: rdata = counter[CntAbortsIgnored];
      RegCntPivotRejects: rdata = counter[CntPivotRejects];
      RegCntLoadFails: rdata = counter[CntLoadFails];
      RegCntCompletionErr: rdata = counter[CntCompletionErr];
      RegScrubInterval: rdata = scrub_interval_q;
      default: rdata = '0;
    endcase
    if (!aligned || write_only) begin
      rdata = '0;
    end
  end

  // APB RESPONSE
  logic setup_error;

  assign setup_error = !mapped || (apb_req_i.pwrite
      && (read_only || (apb_req_i.pstrb != 4'hF) || !value_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= 1'b0;
      rdata_q         <= '0;
      slverr_q        <= 1'b0;
      write_ok_q      <= 1'b0;
      pointer_write_q <= 1'b0;
    end else begin
      if (capture) begin
        armed_q         <= 1'b1;
        rdata_q         <= apb_req_i.pwrite ? '0 : rdata;
        slverr_q        <= setup_error;
        write_ok_q      <= apb_req_i.pwrite && !setup_error;
        pointer_write_q <= apb_req_i.pwrite && ((offset == RegSqTail) || (offset == RegCqHead));
      end else if (access) begin
        armed_q <= 1'b0;
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = armed_q;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pslverr = slverr_q && apb_req_i.psel && apb_req_i.penable;
  end

  // WRITE STROBES
  logic write;

  assign write   = access && write_ok_q;
  assign log_pop = write && (offset == RegErrlogPop) && log_out_valid;

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q          <= 1'b0;
      sq_base_q         <= '0;
      sq_tail_q         <= '0;
      cq_base_q         <= '0;
      cq_head_q         <= '0;
      irq_enable_q      <= '0;
      watchdog_limit_q  <= WatchdogReset;
      abort_valid_q     <= 1'b0;
      abort_idx_q       <= '0;
      pivot_threshold_q <= PivotThresholdReset;
      reject_limit_q    <= RejectLimitReset;
      stall_ratio_q     <= '0;
      load_src_lo_q     <= '0;
      load_src_hi_q     <= '0;
      load_shape_q      <= '0;
      load_dict_id_q    <= '0;
      load_crc_q        <= '0;
      scrub_interval_q  <= '0;
    end else begin
      abort_valid_q <= 1'b0;
      if (write) begin
        case (offset)
          RegCtrl: enable_q <= wdata[0];
          RegSqBaseLo: sq_base_q[31:0] <= wdata;
          RegSqBaseHi: sq_base_q[47:32] <= wdata[15:0];
          RegSqTail: sq_tail_q <= new_pointer;
          RegCqBaseLo: cq_base_q[31:0] <= wdata;
          RegCqBaseHi: cq_base_q[47:32] <= wdata[15:0];
          RegCqHead: cq_head_q <= new_pointer;
          RegIrqEnable: irq_enable_q <= wdata[IrqW-1:0];
          RegWatchdogLimit: watchdog_limit_q <= wdata;
          RegAbort: begin
            abort_valid_q <= 1'b1;
            abort_idx_q   <= wdata[RingIdxW-1:0];
          end
          RegPivotThreshold: pivot_threshold_q <= wdata;
          RegRejectLimit: reject_limit_q <= wdata[CountW-1:0];
          RegStallRatio: stall_ratio_q <= wdata;
          RegLoadSrcLo: load_src_lo_q <= wdata;
          RegLoadSrcHi: load_src_hi_q <= wdata[15:0];
          RegLoadShape: load_shape_q <= wdata;
          RegLoadDictId: load_dict_id_q <= wdata;
          RegLoadCrc: load_crc_q <= wdata;
          RegScrubInterval: scrub_interval_q <= wdata;
          default: ;
        endcase
      end
    end
  end

  // LOAD CONTROL
  // The load descriptor is captured at START, so it stays stable for the whole load.
  logic load_start_write;
  logic load_abort_write;

  assign load_start_write = write && (offset == RegLoadCtrl) && start_bit;
  assign load_abort_write = write && (offset == RegLoadCtrl) && abort_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_start_q    <= 1'b0;
      load_shape_ok_q <= 1'b0;
      load_abort_q    <= 1'b0;
      load_desc_q    <= '0;
      load_running_q <= 1'b0;
      load_refused_q <= 1'b0;
    end else begin
      load_start_q <= load_start_write;
      load_abort_q <= load_abort_write;
      if (load_start_write) begin
        load_shape_ok_q     <= shape_ok;
        load_desc_q.src     <= {load_src_hi_q, load_src_lo_q};
        load_desc_q.slot    <= wdata[8];
        load_desc_q.m       <= load_shape_q[15:0];
        load_desc_q.n       <= load_shape_q[31:16];
        load_desc_q.dict_id <= load_dict_id_q;
        load_desc_q.crc     <= load_crc_q;
      end
      // A START refused for its shape is done at the write, so it never reads as busy and
      // its LOAD_DONE is set then, not at the store's done a cycle later.
      if (load_start_write) begin
        load_running_q <= shape_ok;
        load_refused_q <= !shape_ok;
      end else if (load_done_i) begin
        load_running_q <= 1'b0;
        load_refused_q <= 1'b0;
      end
    end
  end

  // INTERRUPT
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set                = '0;
    irq_set[IrqCompletion] = events_i.completion;
    irq_set[IrqError]      = log_error;
    irq_set[IrqLoadDone]   = (load_done_i && !load_refused_q) || (load_start_write && !shape_ok);
    irq_clear              = (write && (offset == RegIrqStatus)) ? wdata[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // OUTPUTS
  assign irq_o                  = irq_q;
  assign enable_o               = enable_q;
  assign sq_base_o              = sq_base_q;
  assign sq_tail_o              = sq_tail_q;
  assign pointer_write_o        = armed_q && pointer_write_q;
  assign cq_base_o              = cq_base_q;
  assign cq_head_o              = cq_head_q;
  assign watchdog_limit_o       = watchdog_limit_q;
  assign abort_valid_o          = abort_valid_q;
  assign abort_idx_o            = abort_idx_q;
  assign tune_o.pivot_threshold = pivot_threshold_q;
  assign tune_o.reject_limit    = reject_limit_q;
  assign tune_o.stall_ratio     = stall_ratio_q;
  assign scrub_interval_o       = scrub_interval_q;
  assign load_start_o           = load_start_q;
  assign load_accept_o          = load_start_q && load_shape_ok_q;
  assign load_abort_o           = load_abort_q;
  assign load_desc_o            = load_desc_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);

  a_apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));

  a_apb_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_rsp_o.pready);

  a_sq_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_tail_q - sq_head_i <= ring_ptr_t'(RingSpan));

  a_cq_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_tail_i - cq_head_q <= ring_ptr_t'(RingSpan));

  a_reserved_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_commit_i - cq_head_q <= ring_ptr_t'(RingSpan));

  a_error_sets_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_error |=> irq_status_q[IrqError]);

  a_refusal_done_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_start_q && !load_shape_ok_q |=> load_refused_q && load_done_i);

  a_start_not_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_start_q |-> !$past(load_busy));
`endif

endmodule
