// Shared types, build configurations and layouts of the OMP engine.
package omp_pkg;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned lanes;       // complex MAC lanes, power of two
    int unsigned k_max;       // largest support per job
    int unsigned m_max;       // largest measurement count
    int unsigned n_max;       // largest atom count
    int unsigned slot_words;  // bank words per dictionary slot
    int unsigned axi_id_w;
    int unsigned axi_addr_w;
    int unsigned axi_data_w;
  } omp_cfg_t;

  localparam int unsigned SlotEntries = 131072;

  localparam omp_cfg_t DefaultCfg = '{
      lanes: 128,
      k_max: 32,
      m_max: 256,
      n_max: 1024,
      slot_words: SlotEntries / 128,
      axi_id_w: 4,
      axi_addr_w: 48,
      axi_data_w: 128
  };

  // test builds, selected by number
  localparam int unsigned NumBuilds = 6;

  typedef enum int unsigned {
    BuildDefault = 0,
    BuildLanes32 = 1,
    BuildLanes64 = 2,
    BuildK8      = 3,
    BuildK64     = 4,
    BuildM64     = 5
  } omp_build_e;

  function automatic omp_cfg_t build_cfg(int unsigned build);
    omp_cfg_t cfg;
    cfg = DefaultCfg;
    case (build)
      BuildLanes32: begin
        cfg.lanes = 32;
        cfg.slot_words = SlotEntries / 32;
      end
      BuildLanes64: begin
        cfg.lanes = 64;
        cfg.slot_words = SlotEntries / 64;
      end
      BuildK8: cfg.k_max = 8;
      BuildK64: cfg.k_max = 64;
      BuildM64: cfg.m_max = 64;
      default: cfg = DefaultCfg;
    endcase
    return cfg;
  endfunction

  // FIXED FIELD WIDTHS
  // Fields below are sized for the largest legal build, so every build shares one layout.
  localparam int unsigned MaxLanes = 128;
  localparam int unsigned MaxM = 256;
  localparam int unsigned MaxN = 1024;
  localparam int unsigned MaxK = 64;
  localparam int unsigned MaxFolds = 8;  // MaxM over the smallest lane count

  localparam int unsigned RingIdxW = 8;
  localparam int unsigned MW = 9;  // 1 .. 256
  localparam int unsigned NW = 11;  // 1 .. 1024
  localparam int unsigned KW = 7;  // 0 .. 64
  localparam int unsigned AtomW = 10;  // atom index 0 .. 1023
  localparam int unsigned RowW = 8;  // row index 0 .. 255
  localparam int unsigned FoldW = 3;
  localparam int unsigned CountW = 8;
  localparam int unsigned AddrW = 48;

  typedef logic [RingIdxW-1:0] ring_idx_t;
  typedef logic [AddrW-1:0] addr_t;

  // LANE NUMBER FORMATS
  localparam int unsigned OpW = 18;  // lane multiplier operand
  localparam int unsigned ProdW = 37;  // one complex product component
  localparam int unsigned AccW = 40;  // lane accumulator component
  localparam int unsigned SumW = 48;  // adder-tree sum component
  localparam int unsigned MagW = 36;  // squared correlation magnitude
  localparam int unsigned ShiftW = 5;  // correlation shift before the square

  typedef struct packed {
    logic signed [OpW-1:0] im;
    logic signed [OpW-1:0] re;
  } cplx_op_t;

  typedef struct packed {
    logic signed [ProdW-1:0] im;
    logic signed [ProdW-1:0] re;
  } cplx_prod_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } cplx_acc_t;

  typedef struct packed {
    logic signed [SumW-1:0] im;
    logic signed [SumW-1:0] re;
  } cplx_sum_t;

  // dictionary, pilot and Q entries: I in bits 15:0, Q in bits 31:16
  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } cplx16_t;

  // FIXED PIPELINE LATENCIES
  // Counted from the cycle an input is presented to the cycle the output is valid.
  localparam int unsigned DictReadLatency = 5;  // dict read request to lane data
  localparam int unsigned LaneMulLatency = 2;  // lane op to per-lane product
  localparam int unsigned LaneAccLatency = 3;  // lane op to updated accumulator
  localparam int unsigned TreeLatency = 6;  // last-fold DOT op to tree sum
  localparam int unsigned SearchLatency = 10;  // final SQUARE or DOT_SEARCH to winner
  localparam int unsigned FmaLatency = 5;  // omp_fp32_fma
  localparam int unsigned CvtLatency = 2;  // omp_fp32_from_int

  // STATUS AND STOP REASONS
  typedef enum logic [7:0] {
    StatusOk               = 8'h00,
    StatusDescInvalid      = 8'h01,
    StatusDictNotReady     = 8'h02,
    StatusDictMismatch     = 8'h03,
    StatusDescReadErr      = 8'h04,
    StatusPilotReadErr     = 8'h05,
    StatusResultWriteErr   = 8'h06,
    StatusEccUncorrectable = 8'h07,
    StatusWatchdog         = 8'h08,
    StatusAborted          = 8'h09
  } omp_status_e;

  typedef enum logic [3:0] {
    StopNone       = 4'h0,
    StopKReached   = 4'h1,
    StopEnergy     = 4'h2,
    StopStalled    = 4'h3,
    StopPivotLimit = 4'h4
  } omp_stop_e;

  // ERROR-LOG SOURCES
  typedef enum logic [4:0] {
    ErrSrcNone            = 5'h00,
    ErrSrcDescCheck       = 5'h01,
    ErrSrcDescRead        = 5'h02,
    ErrSrcPilotRead       = 5'h03,
    ErrSrcResultWrite     = 5'h04,
    ErrSrcCompletionWrite = 5'h05,
    ErrSrcDictEcc         = 5'h06,
    ErrSrcQStoreEcc       = 5'h07,
    ErrSrcPilotEcc        = 5'h08,
    ErrSrcRStoreEcc       = 5'h09,
    ErrSrcLoadBufEcc      = 5'h0A,
    ErrSrcLoadCrc         = 5'h0B,
    ErrSrcLoadRead        = 5'h0C,
    ErrSrcLoadAbort       = 5'h0D,
    ErrSrcLoadShape       = 5'h0E,
    ErrSrcScrubber        = 5'h0F,
    ErrSrcWatchdog        = 5'h10,
    ErrSrcAbort           = 5'h11
  } omp_err_src_e;

  typedef enum logic [1:0] {
    SlotEmpty   = 2'd0,
    SlotLoading = 2'd1,
    SlotValid   = 2'd2,
    SlotFailed  = 2'd3
  } omp_slot_state_e;

  typedef enum logic [3:0] {
    LoadIdle       = 4'h0,
    LoadBusy       = 4'h1,
    LoadOk         = 4'h2,
    LoadCrcError   = 4'h3,
    LoadReadError  = 4'h4,
    LoadAborted    = 4'h5,
    LoadBadShape   = 4'h6
  } omp_load_status_e;

  // AXI4 RESPONSE CODES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // DEFAULT BUS STRUCTS
  // The top takes its bus structs as type parameters; these are the defaults and any
  // struct with the same field names can be used.
  typedef struct packed {
    logic [31:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
  } axi_ax_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi_w_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [3:0]   id;
    logic [127:0] data;
    logic [1:0]   resp;
    logic         last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // AXI IDS PER CLIENT
  localparam logic [3:0] AxiIdDesc = 4'd0;
  localparam logic [3:0] AxiIdPilot = 4'd1;
  localparam logic [3:0] AxiIdLoad = 4'd2;
  localparam logic [3:0] AxiIdWrite = 4'd0;

  // MEMORY LAYOUTS
  localparam int unsigned DescBytes = 64;
  localparam int unsigned DescBeats = 4;
  localparam int unsigned CompletionBytes = 16;
  localparam int unsigned ResultHeaderBytes = 16;
  localparam int unsigned ResultAtomBytes = 16;
  localparam int unsigned RingEntries = 256;
  localparam int unsigned BeatBytes = 16;

  // submission descriptor, decoded
  typedef struct packed {
    logic [31:0] tag;
    logic [15:0] m;
    logic [15:0] n;
    logic [7:0]  k;
    logic        slot;
    logic [22:0] flags;  // reserved, must be zero
    logic [31:0] dict_id;
    logic [63:0] pilot_addr;
    logic [63:0] result_addr;
    logic [31:0] threshold;  // binary32 energy threshold
  } omp_desc_t;

  // completion entry, one 16-byte beat
  typedef struct packed {
    logic [7:0]  rejects;     // bits 127:120
    logic [7:0]  iterations;  // bits 119:112
    logic [7:0]  support;     // bits 111:104
    logic [7:0]  ring_index;  // bits 103:96
    logic        phase;       // bit 95
    logic [10:0] reserved;    // bits 94:84
    logic [3:0]  stop;        // bits 83:80
    logic [7:0]  status;      // bits 79:72
    logic [7:0]  zero;        // bits 71:64
    logic [31:0] seq_num;     // bits 63:32
    logic [31:0] tag;         // bits 31:0
  } omp_completion_t;

  // JOB INTERFACES
  // tuning registers seen by the datapath
  typedef struct packed {
    logic [31:0]       pivot_threshold;  // binary32, positive normal
    logic [CountW-1:0] reject_limit;
    logic [31:0]       stall_ratio;      // binary32 rho in [0, 1]
  } omp_tune_t;

  // admitted job, job manager to sequencer
  typedef struct packed {
    ring_idx_t   ring_idx;
    logic [MW-1:0] m;
    logic [NW-1:0] n;
    logic [KW-1:0] k;
    logic        slot;
    logic        rset;       // result state set owned by the job
    logic [31:0] threshold;  // binary32
  } omp_job_t;

  // finished job, sequencer to job manager, after back substitution
  typedef struct packed {
    ring_idx_t         ring_idx;
    logic              rset;
    omp_status_e       status;
    omp_err_src_e      err_src;  // fault behind a status other than OK
    omp_stop_e         stop;
    logic [KW-1:0]     support;
    logic [CountW-1:0] iterations;
    logic [CountW-1:0] rejects;
  } omp_done_t;

  // DICTIONARY READ REQUEST
  typedef enum logic [1:0] {
    DictRdRow = 2'd0,  // row m of atom group p, one atom per lane
    DictRdCol = 2'd1   // fold f of column n, one element per lane
  } omp_dict_rd_kind_e;

  typedef struct packed {
    omp_dict_rd_kind_e kind;
    logic              slot;
    logic [RowW-1:0]   row;    // DictRdRow: m
    logic [AtomW-1:0]  atom;   // DictRdRow: p times LANES; DictRdCol: n
    logic [FoldW-1:0]  fold;   // DictRdCol: f
    logic [MW-1:0]     m;      // job shape
    logic [NW-1:0]     n;
    ring_idx_t         ring_idx;
  } omp_dict_rd_t;

  typedef struct packed {
    logic      corrected;      // at least one single-bit error corrected
    logic      uncorrectable;  // at least one double-bit error
    ring_idx_t ring_idx;
  } omp_ecc_flag_t;

  // LANE MICRO-OP
  typedef enum logic [2:0] {
    LaneNop        = 3'd0,
    LaneMul        = 3'd1,  // per-lane product only
    LaneMac        = 3'd2,  // accumulate product, first clears
    LaneDot        = 3'd3,  // products summed over lanes and folds
    LaneSquare     = 3'd4,  // held correlation squared on the lane multipliers
    LaneDotSearch  = 3'd5   // DOT whose sum is squared and compared as atom
  } omp_lane_kind_e;

  typedef struct packed {
    omp_lane_kind_e   kind;
    logic             conj_a;  // multiply by the conjugate of operand a
    logic             first;   // first row or fold of an accumulation
    logic             last;    // last fold of a DOT or DOT_SEARCH, last MAC of a pass
    logic             new_search;  // first op of an atom search, clears the best
    logic             end_search;  // last op of an atom search, reports the best
    logic [AtomW-1:0] atom;    // index of lane 0 (SQUARE) or of the atom (DOT_SEARCH)
    logic             atom_masked;  // DOT_SEARCH: atom excluded
    logic [ShiftW-1:0] shift;  // correlation shift before the square
    logic [15:0]      tag;     // returned with the tree sum
  } omp_lane_op_t;

  // LS UNIT OPERATIONS
  typedef enum logic [2:0] {
    LsNop      = 3'd0,
    LsPivot    = 3'd1,  // s from the norm, pivot test, reciprocal square root
    LsStoreR   = 3'd2,  // R(j, n) from the summed lane coefficients
    LsStoreZ   = 3'd3,  // z(n) and the support entry
    LsBacksub  = 3'd4   // solve and fill the result set
  } omp_ls_kind_e;

  typedef struct packed {
    omp_ls_kind_e      kind;
    ring_idx_t         ring_idx;
    logic              rset;
    logic [KW-1:0]     row;      // j, zero based
    logic [KW-1:0]     col;      // n, zero based
    cplx_sum_t         value;    // integer operand
    logic signed [9:0] exponent; // value times two to this power
    logic [AtomW-1:0]  atom;     // LsStoreZ: selected atom
    logic [KW-1:0]     support;  // LsBacksub: support size
    logic [31:0]       energy;   // LsBacksub: final residual energy, binary32
  } omp_ls_op_t;

  typedef struct packed {
    logic              accept;
    logic [31:0]       s;        // binary32 norm
    logic [31:0]       rsqrt;    // binary32 reciprocal square root
    logic [OpW-1:0]    rs_mant;  // lane mantissa of rsqrt, 2^16 to 2^17 - 1
    logic [ShiftW-1:0] rs_shift; // right shift applied after the scale product
  } omp_pivot_t;

  // DMA CLIENT INTERFACES
  localparam int unsigned BeatCountW = 16;

  typedef struct packed {
    addr_t                 addr;   // 16-byte aligned
    logic [BeatCountW-1:0] beats;  // 16-byte beats, at least one
  } omp_dma_req_t;

  // LOAD DESCRIPTOR, from registers
  typedef struct packed {
    addr_t       src;
    logic        slot;
    logic [15:0] m;
    logic [15:0] n;
    logic [31:0] dict_id;
    logic [31:0] crc;
  } omp_load_desc_t;

  typedef struct packed {
    omp_slot_state_e state;
    logic [MW-1:0]   m;
    logic [NW-1:0]   n;
    logic [31:0]     dict_id;
  } omp_slot_info_t;

  // scrubber finding, for the error log and the counters
  typedef struct packed {
    logic        corrected;      // a single-bit error was written back
    logic        uncorrectable;  // a double-bit error was found
    logic        slot;
    logic [7:0]  bank;
    logic [15:0] address;        // bank address
  } omp_scrub_event_t;

  // SEQUENCER TO ORTHOGONALIZER
  // Private to the sequencer and the orthogonalizer; both sides change together.
  localparam int unsigned PilotsPerRow = 4;  // pilot buffer row, one DMA beat
  localparam int unsigned PilotRowW = 6;  // MaxM / PilotsPerRow rows
  localparam int unsigned ErW = 8;  // residual exponent, -60 .. -12
  localparam int unsigned KShiftW = 6;  // renormalization shift, -3 .. 17
  // Slices per group: each group of slices takes every control and value it shares with the
  // other slices, and the broadcast row, from flops of its own, one row of the orthogonalizer's
  // floorplan.
  localparam int unsigned OrthGroupLanes = 8;

  function automatic int unsigned orth_groups(int unsigned lanes);
    return (lanes + OrthGroupLanes - 1) / OrthGroupLanes;
  endfunction

  // lane operand a
  typedef enum logic [2:0] {
    OrthANone = 3'd0,
    OrthADict = 3'd1,  // dictionary read data
    OrthAQ    = 3'd2,  // Q store read data
    OrthAQNew = 3'd3,  // Q column just scaled, bypassing the store
    OrthARm   = 3'd4,  // residual fold
    OrthAXi   = 3'd5   // working column fold
  } omp_orth_a_e;

  // lane operand b
  typedef enum logic [2:0] {
    OrthBNone   = 3'd0,
    OrthBRbRow  = 3'd1,  // broadcast residual row
    OrthBRbFold = 3'd2,  // broadcast residual, one element a lane
    OrthBRm     = 3'd3,
    OrthBXi     = 3'd4,
    OrthBCoef   = 3'd5,  // last MGS or projection coefficient
    OrthBC2     = 3'd6,  // reorthogonalization coefficient of column coef_idx
    OrthBScale  = 3'd7   // reciprocal norm mantissa
  } omp_orth_b_e;

  // write-back of a lane result into the register files
  typedef enum logic [2:0] {
    OrthWbNone  = 3'd0,
    OrthWbXiCol = 3'd1,  // xi = 2 * dictionary column, in the operand cycle
    OrthWbXiMul = 3'd2,  // xi -= rhu(prod, 15)
    OrthWbXiAcc = 3'd3,  // xi -= rhu(acc, 15), last MAC of a fold
    OrthWbRmMul = 3'd4,  // rm -= rhu(prod, 15)
    OrthWbScale = 3'd5   // q = sat(rhu(prod, t), 16) into the Q store
  } omp_orth_wb_e;

  // tree sum tags, kind in bits 15:12 and column in bits 6:0
  typedef enum logic [3:0] {
    SumTagNone   = 4'd0,
    SumTagC1     = 4'd1,  // MGS coefficient
    SumTagC2     = 4'd2,  // reorthogonalization coefficient
    SumTagNorm   = 4'd3,  // xi^H xi
    SumTagZ      = 4'd4,  // projection on the residual
    SumTagEnergy = 4'd5,  // r^H r after an update
    SumTagE0     = 4'd6   // r^H r at job start
  } omp_sum_tag_e;

  typedef struct packed {
    // four cycles ahead of the lane op
    logic                  row_sel;
    logic [RowW-1:0]       row;
    // three cycles ahead
    logic                  q_rd;
    logic [KW-1:0]         q_col;
    logic [FoldW-1:0]      q_fold;
    logic                  pilot_rd;
    logic                  pilot_first;  // clears the residual and restarts the exponent
    logic [PilotRowW-1:0]  pilot_row;
    // two cycles ahead, registered per group of slices
    omp_orth_a_e           a_sel;
    omp_orth_b_e           b_sel;
    logic [FoldW-1:0]      fold;
    logic [KW-1:0]         coef_idx;
    omp_orth_wb_e          wb;
    logic [KW-1:0]         wb_col;
    // drops the slot entering the operand stage and the result write-back of the op in it
    logic                  squash;
    // job constants
    logic [MW-1:0]         m;
    logic [31:0]           threshold;
    ring_idx_t             ring_idx;
  } omp_orth_cmd_t;

  typedef struct packed {
    logic                     verdict_valid;  // stop tests of one energy
    logic                     rise;           // E(n) > E(n-1)
    logic                     below;          // E(n) <= threshold
    logic                     stall;          // E(n) >= (1 - rho) E(n-1)
    logic [31:0]              energy;         // energy of the last atom kept
    logic signed [ErW-1:0]    er;             // residual exponent
    logic [ShiftW-1:0]        shift;          // search shift
    logic                     ecc_fatal;      // double-bit error in the Q store or pilots
    logic                     qstore_ecc_valid;
    omp_ecc_flag_t            qstore_ecc;
    logic                     pilot_ecc_valid;
    omp_ecc_flag_t            pilot_ecc;
  } omp_orth_stat_t;

  // SEQUENCER SLOT PIPE
  // A slot is injected seven cycles before its lane op reaches the array, so that its
  // dictionary read lands in the operand cycle. Each field leaves the pipe at the stage where
  // its consumer needs it.
  typedef struct packed {
    logic                 valid;
    // stage 0: dictionary read
    logic                 dict_rd;
    omp_dict_rd_kind_e    dict_kind;
    logic [RowW-1:0]      dict_row;
    logic [AtomW-1:0]     dict_atom;
    logic [FoldW-1:0]     dict_fold;
    logic                 spec;         // read while the energy verdict is open
    // stage 2: broadcast row
    logic                 row_sel;
    logic [RowW-1:0]      row;
    // stage 3: Q store and pilot reads
    logic                 q_rd;
    logic [KW-1:0]        q_col;
    logic [FoldW-1:0]     q_fold;
    logic                 pilot_rd;
    logic                 pilot_first;
    logic                 pilot_last;
    logic [PilotRowW-1:0] pilot_row;
    // stage 4: operands and write-back, used in stage 5
    omp_orth_a_e          a_sel;
    omp_orth_b_e          b_sel;
    logic [FoldW-1:0]     fold;
    logic [KW-1:0]        coef_idx;
    omp_orth_wb_e         wb;
    logic [KW-1:0]        wb_col;
    // lane op
    logic                 op_valid;
    omp_lane_op_t         op;
  } omp_seq_slot_t;

  // SEQUENCER STATE
  localparam int unsigned SeqTimeW = 7;  // offsets inside a step or program
  localparam int unsigned SeqFoldCountW = 4;  // fold count, 1 .. 8

  typedef logic [SeqTimeW-1:0] omp_seq_time_t;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqPilotWait,
    SeqPilot,
    SeqE0,
    SeqSearch,
    SeqSearchWait,
    SeqColumn,
    SeqMgs,
    SeqReorthDot,
    SeqReorthMac,
    SeqNorm,
    SeqPivotWait,
    SeqUpdate,
    SeqFinish,
    SeqDrain
  } omp_seq_state_e;

  // finished job waiting for its back substitution and for done_ready
  typedef struct packed {
    logic      valid;
    logic      need_bs;
    logic      kill_wait;  // killed during its back substitution
    omp_done_t done;
  } omp_seq_record_t;

endpackage
