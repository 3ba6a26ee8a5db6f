package omp_tb_pkg;

  // CHECK COUNTERS
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned fail_print_limit = 50;
  bit stop_on_fail = 1'b0;  // +STOP_ON_FAIL, used by the mutant runs

  // Set when the testbench first asserts reset. Before that the design runs from its
  // random power-up state, so the bus models stay in reset and no reset check is judged.
  bit reset_armed = 1'b0;

  function automatic void fail(string what);
    checks_failed++;
    if (checks_failed <= fail_print_limit) $display("FAIL %0t: %s", $time, what);
    else if (checks_failed == fail_print_limit + 1) $display("FAIL further failures not printed");
    if (stop_on_fail) begin
      summary();
      $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) checks_passed++;
    else fail(what);
  endfunction

  function automatic void check_eq(longint unsigned seen, longint unsigned expected, string what);
    if (seen == expected) checks_passed++;
    else fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  function automatic void summary();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  // APB RESPONSE CHECKS
  function automatic void judge_apb(bit write, logic [31:0] addr, logic [31:0] data,
                                    logic [3:0] strb, bit expect_error, logic slverr, bit timed_out,
                                    bit count);
    string what;
    what = write ? $sformatf("APB write 0x%03h = 0x%08h strb %b", addr, data, strb) :
        $sformatf("APB read 0x%03h", addr);
    if (timed_out) fail({what, ": PREADY never rose"});
    else if (slverr !== expect_error)
      fail($sformatf("%s: PSLVERR expected %0d, seen %0b", what, expect_error, slverr));
    else if (count) checks_passed++;
  endfunction

  function automatic void judge_read(logic [31:0] addr, logic [31:0] data, logic [31:0] expected,
                                     logic [31:0] mask, string what);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "APB read 0x%03h %s: expected 0x%08h (mask 0x%08h), seen 0x%08h",
           addr,
           what,
           expected & mask,
           mask,
           data
           ));
    else checks_passed++;
  endfunction

  // RANDOM NUMBERS
  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic real rand_unit();
    return (real'($urandom % 1000000) + 0.5) / 1000000.0;
  endfunction

  function automatic real rand_gauss();
    real u1;
    real u2;
    u1 = rand_unit();
    u2 = rand_unit();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Q1.15 quantization with saturation
  function automatic logic [15:0] q15(real value);
    longint scaled;
    scaled = longint'(value * 32768.0);
    if (scaled > 32767) scaled = 32767;
    if (scaled < -32768) scaled = -32768;
    return scaled[15:0];
  endfunction

  function automatic real from_q15(logic [15:0] value);
    return real'($signed(value)) / 32768.0;
  endfunction

  // BINARY32
  // Round a double to the nearest binary32 pattern, ties to even, normal range only.
  function automatic logic [31:0] f32_bits(real value);
    logic [63:0] d;
    logic        sign;
    int          exponent;
    logic [52:0] mant;
    logic [23:0] kept;
    logic [28:0] dropped;
    d = $realtobits(value);
    sign = d[63];
    if (d[62:0] == 0) return {sign, 31'd0};
    exponent = int'(d[62:52]) - 1023 + 127;
    if (exponent <= 0) return {sign, 31'd0};
    if (exponent >= 255) return {sign, 8'hFF, 23'd0};
    mant = {1'b1, d[51:0]};
    kept = mant[52:29];
    dropped = mant[28:0];
    if (dropped > 29'h1000_0000 || (dropped == 29'h1000_0000 && kept[0])) kept = kept + 1;
    if (kept == 0) begin
      exponent++;
      kept = 24'h80_0000;
    end
    if (exponent >= 255) return {sign, 8'hFF, 23'd0};
    return {sign, exponent[7:0], kept[22:0]};
  endfunction

  function automatic real f32_value(logic [31:0] bits);
    logic [63:0] d;
    int          exponent;
    if (bits[30:23] == 0) return 0.0;
    exponent = int'(bits[30:23]) - 127 + 1023;
    d = {bits[31], exponent[10:0], bits[22:0], 29'd0};
    return $bitstoreal(d);
  endfunction

  // CRC-32
  // Bitwise zlib CRC, kept beside the model's so the two can be compared.
  function automatic logic [31:0] crc32_update(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  // REGISTER MAP
  localparam logic [31:0] RegId = 32'h000;
  localparam logic [31:0] RegBuildLanesK = 32'h004;
  localparam logic [31:0] RegBuildMN = 32'h008;
  localparam logic [31:0] RegCtrl = 32'h00C;
  localparam logic [31:0] RegStatus = 32'h010;
  localparam logic [31:0] RegSqBaseLo = 32'h020;
  localparam logic [31:0] RegSqBaseHi = 32'h024;
  localparam logic [31:0] RegSqTail = 32'h028;
  localparam logic [31:0] RegSqHead = 32'h02C;
  localparam logic [31:0] RegCqBaseLo = 32'h030;
  localparam logic [31:0] RegCqBaseHi = 32'h034;
  localparam logic [31:0] RegCqTail = 32'h038;
  localparam logic [31:0] RegCqHead = 32'h03C;
  localparam logic [31:0] RegIrqStatus = 32'h040;
  localparam logic [31:0] RegIrqEnable = 32'h044;
  localparam logic [31:0] RegWatchdogLimit = 32'h048;
  localparam logic [31:0] RegAbort = 32'h04C;
  localparam logic [31:0] RegPivotThreshold = 32'h050;
  localparam logic [31:0] RegRejectLimit = 32'h054;
  localparam logic [31:0] RegStallRatio = 32'h058;
  localparam logic [31:0] RegCqSequence = 32'h05C;
  localparam logic [31:0] RegLoadSrcLo = 32'h060;
  localparam logic [31:0] RegLoadSrcHi = 32'h064;
  localparam logic [31:0] RegLoadShape = 32'h068;
  localparam logic [31:0] RegLoadDictId = 32'h06C;
  localparam logic [31:0] RegLoadCrc = 32'h070;
  localparam logic [31:0] RegLoadCtrl = 32'h074;
  localparam logic [31:0] RegLoadStatus = 32'h078;
  localparam logic [31:0] RegSlot0State = 32'h080;
  localparam logic [31:0] RegSlot0Shape = 32'h084;
  localparam logic [31:0] RegSlot0DictId = 32'h088;
  localparam logic [31:0] RegSlot1State = 32'h090;
  localparam logic [31:0] RegSlot1Shape = 32'h094;
  localparam logic [31:0] RegSlot1DictId = 32'h098;
  localparam logic [31:0] RegErrlogStatus = 32'h0A0;
  localparam logic [31:0] RegErrlogEntry0 = 32'h0A4;
  localparam logic [31:0] RegErrlogEntry1 = 32'h0A8;
  localparam logic [31:0] RegErrlogEntry2 = 32'h0AC;
  localparam logic [31:0] RegErrlogPop = 32'h0B0;
  localparam logic [31:0] RegCntJobs = 32'h0C0;
  localparam logic [31:0] RegCntJobErrors = 32'h0C4;
  localparam logic [31:0] RegCntEccCorrected = 32'h0C8;
  localparam logic [31:0] RegCntEccFatal = 32'h0CC;
  localparam logic [31:0] RegCntAxiErrors = 32'h0D0;
  localparam logic [31:0] RegCntWatchdog = 32'h0D4;
  localparam logic [31:0] RegCntAborts = 32'h0D8;
  localparam logic [31:0] RegCntAbortsIgnored = 32'h0DC;
  localparam logic [31:0] RegCntPivotRejects = 32'h0E0;
  localparam logic [31:0] RegCntLoadFails = 32'h0E4;
  localparam logic [31:0] RegCntCompletionErr = 32'h0E8;
  localparam logic [31:0] RegScrubInterval = 32'h100;

  localparam logic [31:0] IdValue = 32'h4F4D_5031;

  localparam logic [31:0] IrqCompletion = 32'h1;
  localparam logic [31:0] IrqError = 32'h2;
  localparam logic [31:0] IrqLoadDone = 32'h4;

  localparam logic [31:0] LoadCtrlStart = 32'h001;
  localparam logic [31:0] LoadCtrlAbort = 32'h002;

  // AXI EVENTS RECORDED BY THE MEMORY
  localparam int unsigned AxiEventAr = 0;
  localparam int unsigned AxiEventRLast = 1;  // last beat of a read burst
  localparam int unsigned AxiEventAw = 2;
  localparam int unsigned AxiEventB = 3;

  // STATUS NAMES
  function automatic string status_name(int unsigned code);
    case (code)
      8'h00:   return "OK";
      8'h01:   return "DESC_INVALID";
      8'h02:   return "DICT_NOT_READY";
      8'h03:   return "DICT_MISMATCH";
      8'h04:   return "DESC_READ_ERR";
      8'h05:   return "PILOT_READ_ERR";
      8'h06:   return "RESULT_WRITE_ERR";
      8'h07:   return "ECC_UNCORRECTABLE";
      8'h08:   return "WATCHDOG";
      8'h09:   return "ABORTED";
      default: return $sformatf("0x%02h", code);
    endcase
  endfunction

  function automatic string stop_name(int unsigned code);
    case (code)
      0: return "NONE";
      1: return "K_REACHED";
      2: return "ENERGY";
      3: return "STALLED";
      4: return "PIVOT_LIMIT";
      default: return $sformatf("%0d", code);
    endcase
  endfunction

endpackage
