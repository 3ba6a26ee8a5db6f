module omp_axi_mem
  import omp_pkg::*;
  import omp_tb_pkg::*;
#(
    parameter int unsigned MaxReads = 8,
    parameter int unsigned MaxLoadReads = 2,
    parameter int unsigned MaxBurstBeats = 64
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // CONFIGURATION
  int unsigned latency_min = 2;
  int unsigned latency_max = 8;
  int unsigned withhold_percent = 0;  // AR, AW and W ready low on this share of cycles
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 6;
  bit          interleave = 1'b1;  // mix beats of different IDs
  bit          hold_ready = 1'b0;  // every ready low
  bit          aw_hold = 1'b0;  // AW ready low while set
  bit          w_hold = 1'b0;  // W ready low while set

  // plusargs win over what a test sets
  bit          force_latency = 1'b0;
  bit          force_withhold = 1'b0;
  int unsigned plus_latency_min;
  int unsigned plus_latency_max;
  int unsigned plus_withhold;

  typedef struct {
    longint unsigned low;
    longint unsigned high;      // inclusive
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
    int unsigned     shots;     // bursts left to hit, 0 for every burst
    bit              spent;
  } error_range_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;      // inclusive
    longint unsigned extra;     // cycles added to the R data or the B response
    bit              on_read;
    bit              on_write;
    bit              spent;
  } delay_range_t;

  error_range_t error_ranges[$];
  delay_range_t delay_ranges[$];

  // EVENT RECORD
  typedef struct {
    longint unsigned cycle;
    int unsigned     kind;      // AxiEvent* in omp_tb_pkg
    logic [3:0]      id;
    longint unsigned addr;      // first byte of the burst
    logic [1:0]      resp;
  } axi_event_t;

  axi_event_t      events[$];
  bit              keep_events = 1'b0;
  longint unsigned cycle;  // cycles out of reset

  // STATISTICS
  int unsigned reads_issued;
  int unsigned writes_issued;
  int unsigned most_reads_outstanding;
  int unsigned protocol_errors;
  int unsigned write_stall_cycles;  // AW or W valid and held off

  // SPARSE BYTE MEMORY
  byte unsigned mem[longint unsigned];

  initial begin
    if ($value$plusargs("AXI_LAT_MIN=%d", plus_latency_min)) force_latency = 1'b1;
    if (!$value$plusargs("AXI_LAT_MAX=%d", plus_latency_max)) plus_latency_max = plus_latency_min;
    if ($value$plusargs("AXI_WITHHOLD=%d", plus_withhold)) force_withhold = 1'b1;
    if ($test$plusargs("AXI_HOLD_READY")) hold_ready = 1'b1;
    if ($test$plusargs("AXI_NO_INTERLEAVE")) interleave = 1'b0;
    if (force_latency) begin
      latency_min = plus_latency_min;
      latency_max = plus_latency_max;
    end
    if (force_withhold) withhold_percent = plus_withhold;
  end

  function automatic void configure(int unsigned lat_min, int unsigned lat_max,
                                    int unsigned withhold);
    if (!force_latency) begin
      latency_min = lat_min;
      latency_max = lat_max;
    end
    if (!force_withhold) withhold_percent = withhold;
  endfunction

  function automatic void add_error_range(longint unsigned low, longint unsigned high,
                                          logic [1:0] resp, bit on_read, bit on_write,
                                          int unsigned shots = 0);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    range.shots = shots;
    range.spent = 1'b0;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    error_ranges.delete();
  endfunction

  function automatic void add_delay_range(longint unsigned low, longint unsigned high,
                                          longint unsigned extra, bit on_read, bit on_write);
    delay_range_t range;
    range.low = low;
    range.high = high;
    range.extra = extra;
    range.on_read = on_read;
    range.on_write = on_write;
    range.spent = 1'b0;
    delay_ranges.push_back(range);
  endfunction

  function automatic void clear_delay_ranges();
    delay_ranges.delete();
  endfunction

  function automatic logic [1:0] error_of(longint unsigned addr, bit is_write);
    foreach (error_ranges[i]) begin
      if (addr >= error_ranges[i].low && addr <= error_ranges[i].high &&
          (is_write ? error_ranges[i].on_write : error_ranges[i].on_read))
        return error_ranges[i].resp;
    end
    return RespOkay;
  endfunction

  // A limited range is used up by the first bursts that touch it, at AR or AW time. Its
  // beats keep their error until the burst ends, so spending marks the burst instead.
  function automatic bit burst_hits(longint unsigned addr, int unsigned len, bit is_write);
    bit hit = 1'b0;
    longint unsigned last;
    last = addr + (longint'(len) + 1) * 16 - 1;
    foreach (error_ranges[i]) begin
      if (!error_ranges[i].spent && addr <= error_ranges[i].high && last >= error_ranges[i].low &&
          (is_write ? error_ranges[i].on_write : error_ranges[i].on_read)) begin
        hit = 1'b1;
        if (error_ranges[i].shots == 1) error_ranges[i].spent = 1'b1;
        else if (error_ranges[i].shots > 1) error_ranges[i].shots--;
      end
    end
    return hit;
  endfunction

  // Each delay range delays the first burst that touches it, once.
  function automatic longint unsigned delay_of(longint unsigned addr, int unsigned len,
                                               bit is_write);
    longint unsigned extra = 0;
    longint unsigned last;
    last = addr + (longint'(len) + 1) * 16 - 1;
    foreach (delay_ranges[i]) begin
      if (!delay_ranges[i].spent && addr <= delay_ranges[i].high && last >= delay_ranges[i].low &&
          (is_write ? delay_ranges[i].on_write : delay_ranges[i].on_read)) begin
        extra += delay_ranges[i].extra;
        delay_ranges[i].spent = 1'b1;
      end
    end
    return extra;
  endfunction

  function automatic void note(int unsigned kind, logic [3:0] id, longint unsigned addr,
                               logic [1:0] resp);
    axi_event_t record;
    if (!keep_events) return;
    record.cycle = cycle;
    record.kind = kind;
    record.id = id;
    record.addr = addr;
    record.resp = resp;
    events.push_back(record);
  endfunction

  function automatic void clear_events();
    events.delete();
  endfunction

  // BACKDOOR
  function automatic byte unsigned read8(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'hCD;
  endfunction

  function automatic void write8(longint unsigned addr, byte unsigned data);
    mem[addr] = data;
  endfunction

  function automatic logic [31:0] read32(longint unsigned addr);
    logic [31:0] data;
    for (int b = 0; b < 4; b++) data[8*b+:8] = read8(addr + longint'(b));
    return data;
  endfunction

  function automatic void write32(longint unsigned addr, logic [31:0] data);
    for (int b = 0; b < 4; b++) mem[addr+longint'(b)] = data[8*b+:8];
  endfunction

  function automatic logic [127:0] read128(longint unsigned addr);
    logic [127:0] data;
    for (int b = 0; b < 16; b++) data[8*b+:8] = read8(addr + longint'(b));
    return data;
  endfunction

  function automatic void fill(longint unsigned addr, longint unsigned bytes, byte unsigned value);
    for (longint unsigned a = addr; a < addr + bytes; a++) mem[a] = value;
  endfunction

  function automatic void clear();
    mem.delete();
  endfunction

  // PROTOCOL CHECKS OF ONE ADDRESS
  function automatic void check_ax(axi_ax_t ax, bit is_write);
    string channel;
    longint unsigned first;
    longint unsigned bytes;
    channel = is_write ? "AW" : "AR";
    first   = longint'(ax.addr);
    bytes   = (longint'(ax.len) + 1) * 16;
    if (ax.size != Size16)
      axi_error($sformatf("%s addr 0x%0h: AxSIZE %0d, expected 4", channel, ax.addr, ax.size));
    if (ax.burst != BurstIncr)
      axi_error($sformatf("%s addr 0x%0h: AxBURST %0d, expected INCR", channel, ax.addr, ax.burst));
    if (int'(ax.len) + 1 > MaxBurstBeats)
      axi_error($sformatf("%s addr 0x%0h: AxLEN %0d above 63", channel, ax.addr, ax.len));
    if (ax.addr[3:0] != 0)
      axi_error($sformatf("%s addr 0x%0h: not 16-byte aligned", channel, ax.addr));
    if ((first & 64'hFFF) + bytes > 4096)
      axi_error($sformatf("%s addr 0x%0h len %0d crosses a 4 KiB boundary", channel, ax.addr, ax.len
                ));
    if (ax.cache != CacheModifiable || ax.prot != 0 || ax.lock != 0 || ax.qos != 0)
      axi_error($sformatf(
                "%s addr 0x%0h: cache %b prot %b lock %b qos %b",
                channel,
                ax.addr,
                ax.cache,
                ax.prot,
                ax.lock,
                ax.qos
                ));
    if (is_write && ax.id != AxiIdWrite)
      axi_error($sformatf("AW addr 0x%0h: id %0d, writes use %0d", ax.addr, ax.id, AxiIdWrite));
    if (!is_write && !(ax.id inside {AxiIdDesc, AxiIdPilot, AxiIdLoad}))
      axi_error($sformatf("AR addr 0x%0h: unknown id %0d", ax.addr, ax.id));
  endfunction

  function automatic void axi_error(string what);
    protocol_errors++;
    fail({"AXI ", what});
  endfunction

  // BEAT ERRORS
  // An error aimed at one beat of a read burst, whatever its address. The burst is chosen by
  // its place among the bursts of one ID accepted after the call (0 for the next one), and
  // a negative beat counts from the end of the burst (-1 for the last beat).
  typedef struct {
    logic [3:0]      id;
    int unsigned     burst;     // place among the bursts of the ID since reset
    int              beat;
    logic [1:0]      resp;
    bit              placed;
    longint unsigned order;     // read order of the burst it landed on
  } beat_error_t;

  beat_error_t beat_errors[$];
  int unsigned id_reads[16] = '{default: 0};  // read bursts accepted per ID
  int unsigned id_beats[16] = '{default: 0};  // read beats taken per ID
  int unsigned error_beats_sent = 0;  // beats taken with SLVERR or DECERR, from any cause

  function automatic void add_beat_error(logic [3:0] id, int unsigned burst, int beat,
                                         logic [1:0] resp);
    beat_error_t error;
    error.id = id;
    error.burst = id_reads[id] + burst;
    error.beat = beat;
    error.resp = resp;
    error.placed = 1'b0;
    error.order = 0;
    beat_errors.push_back(error);
  endfunction

  function automatic void clear_beat_errors();
    beat_errors.delete();
  endfunction

  // Count of beat errors that found their burst.
  function automatic int unsigned beat_errors_placed();
    int unsigned count = 0;
    foreach (beat_errors[i]) if (beat_errors[i].placed) count++;
    return count;
  endfunction

  function automatic void place_beat_errors(logic [3:0] id, int unsigned len,
                                            longint unsigned order);
    foreach (beat_errors[i]) begin
      if (!beat_errors[i].placed && beat_errors[i].id == id && beat_errors[i].burst == id_reads[id])
      begin
        beat_errors[i].placed = 1'b1;
        beat_errors[i].order = order;
        if (beat_errors[i].beat < 0) beat_errors[i].beat += int'(len) + 1;
      end
    end
    id_reads[id]++;
  endfunction

  function automatic logic [1:0] beat_error_of(longint unsigned order, int unsigned beat);
    foreach (beat_errors[i])
    if (beat_errors[i].placed && beat_errors[i].order == order && beat_errors[i].beat == int'(beat))
      return beat_errors[i].resp;
    return RespOkay;
  endfunction

  function automatic void count_read_beat(logic [3:0] id, logic [1:0] resp);
    id_beats[id]++;
    if (resp inside {RespSlverr, RespDecerr}) error_beats_sent++;
  endfunction

  // READ CHANNELS
  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    longint unsigned order;
    bit              armed;     // touches an error range
  } read_burst_t;

  read_burst_t     reads                                       [$];
  longint unsigned read_order;
  longint unsigned active_order;  // burst whose beats are on R
  bit              active_valid;
  bit              rready_seen;

  function automatic int find_read(longint unsigned order);
    foreach (reads[i]) if (reads[i].order == order) return i;
    return -1;
  endfunction

  // Only the oldest burst of each ID may return, so one ID stays in order.
  function automatic bit read_eligible(int index);
    if (reads[index].due > cycle) return 1'b0;
    for (int j = 0; j < index; j++) if (reads[j].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  // HELD BEATS
  // The beat of an ID numbered `held_beat[id]` (over the ID's beats since reset) waits until
  // it is released, and the beats of other IDs go on. A released beat goes out at the next
  // selection, ahead of every other ID, so a test can place it on a chosen cycle.
  int held_beat[16] = '{default: -1};
  bit rushed[16] = '{default: 1'b0};

  function automatic void hold_beat(logic [3:0] id, int unsigned beat);
    held_beat[id] = beat;
    rushed[id] = 1'b0;
  endfunction

  function automatic void release_beat(logic [3:0] id);
    held_beat[id] = -1;
    rushed[id] = 1'b1;
  endfunction

  function automatic bit beat_held(int index);
    logic [3:0] id;
    if (index < 0) return 1'b0;
    id = reads[index].id;
    return held_beat[id] >= 0 && id_beats[id] == held_beat[id];
  endfunction

  function automatic int load_reads();
    int count = 0;
    foreach (reads[i]) if (reads[i].id == AxiIdLoad) count++;
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      active_valid = 1'b0;
      rready_seen  = 1'b0;
      rsp_o.ar_ready <= 1'b0;
      rsp_o.r_valid <= 1'b0;
      rsp_o.r <= '0;
    end else begin
      int index;
      int active_index;
      bit active_free;
      int candidates[$];
      cycle++;

      if (req_i.r_ready) rready_seen = 1'b1;
      else if (rready_seen) axi_error("RREADY low out of reset");

      // R beat taken
      if (rsp_o.r_valid && req_i.r_ready) begin
        count_read_beat(rsp_o.r.id, rsp_o.r.resp);
        index = find_read(active_order);
        reads[index].beat++;
        if (reads[index].beat > reads[index].len) begin
          note(AxiEventRLast, reads[index].id, reads[index].addr, rsp_o.r.resp);
          reads.delete(index);
          active_valid = 1'b0;
        end
      end

      // AR accepted
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_burst_t burst;
        check_ax(req_i.ar, 1'b0);
        burst.id = req_i.ar.id;
        burst.addr = longint'(req_i.ar.addr);
        burst.len = int'(req_i.ar.len);
        burst.beat = 0;
        burst.due = cycle + longint'(rand_range(latency_min, latency_max)) +
            delay_of(burst.addr, burst.len, 1'b0);
        burst.order = read_order++;
        burst.armed = burst_hits(burst.addr, burst.len, 1'b0);
        place_beat_errors(burst.id, burst.len, burst.order);
        note(AxiEventAr, burst.id, burst.addr, RespOkay);
        reads.push_back(burst);
        reads_issued++;
        if (reads.size() > most_reads_outstanding) most_reads_outstanding = reads.size();
        if (reads.size() > MaxReads)
          axi_error($sformatf("%0d reads outstanding, at most %0d allowed", reads.size(), MaxReads
                    ));
        if (load_reads() > MaxLoadReads)
          axi_error($sformatf(
                    "%0d load reads outstanding, at most %0d allowed", load_reads(), MaxLoadReads));
      end

      // next R beat
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        index = -1;
        foreach (reads[i]) if (index < 0 && rushed[reads[i].id] && read_eligible(i)) index = i;
        active_index = active_valid ? find_read(active_order) : -1;
        active_free  = active_index >= 0 && !beat_held(active_index);
        if (index >= 0) begin
          rushed[reads[index].id] = 1'b0;
        end else if (active_free && (!interleave || chance(50))) begin
          index = active_index;
        end else begin
          candidates.delete();
          foreach (reads[i]) if (read_eligible(i) && !beat_held(i)) candidates.push_back(i);
          if (candidates.size() == 0) index = active_free ? active_index : -1;
          else index = candidates[$urandom%candidates.size()];
        end
        if (index >= 0) begin
          longint unsigned beat_addr;
          logic [1:0] resp;
          beat_addr = reads[index].addr + longint'(reads[index].beat) * 16;
          resp = RespOkay;
          for (int b = 0; b < 16; b += 4) begin
            if (resp == RespOkay && reads[index].armed)
              resp = error_of(beat_addr + longint'(b), 1'b0);
          end
          if (resp == RespOkay) resp = beat_error_of(reads[index].order, reads[index].beat);
          active_order = reads[index].order;
          active_valid = 1'b1;
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= reads[index].id;
          rsp_o.r.data <= read128(beat_addr);
          rsp_o.r.resp <= resp;
          rsp_o.r.last <= reads[index].beat == reads[index].len;
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end

      rsp_o.ar_ready <= !hold_ready && !chance(withhold_percent);
    end
  end

  // WRITE CHANNELS
  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    bit              armed;
    longint unsigned extra;
  } write_burst_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned addr;
  } write_resp_t;

  write_burst_t writes[$];
  write_resp_t responses[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      responses.delete();
      rsp_o.aw_ready <= 1'b0;
      rsp_o.w_ready <= 1'b0;
      rsp_o.b_valid <= 1'b0;
      rsp_o.b <= '0;
    end else begin
      bit b_busy;

      if ((req_i.aw_valid && !rsp_o.aw_ready) || (req_i.w_valid && !rsp_o.w_ready))
        write_stall_cycles++;

      // W before its AW
      if (req_i.w_valid && writes.size() == 0 && !req_i.aw_valid)
        axi_error("W valid before its AW");

      // B taken
      b_busy = rsp_o.b_valid;
      if (rsp_o.b_valid && req_i.b_ready) begin
        note(AxiEventB, responses[0].id, responses[0].addr, responses[0].resp);
        void'(responses.pop_front());
        b_busy = 1'b0;
      end

      // W beat accepted
      if (req_i.w_valid && rsp_o.w_ready) begin
        longint unsigned beat_addr;
        beat_addr = writes[0].addr + longint'(writes[0].beat) * 16;
        if (req_i.w.strb != 16'hFFFF)
          axi_error($sformatf(
                    "W addr 0x%0h: strobes 0x%04h, expected all ones", beat_addr, req_i.w.strb));
        if (req_i.w.last != (writes[0].beat == writes[0].len))
          axi_error($sformatf(
                    "W addr 0x%0h: WLAST %0b on beat %0d of %0d",
                    beat_addr,
                    req_i.w.last,
                    writes[0].beat,
                    writes[0].len + 1
                    ));
        // A subordinate that answers with an error does not store the bytes it refused.
        for (int b = 0; b < 16; b++) begin
          logic [1:0] byte_resp;
          byte_resp = writes[0].armed ? error_of(beat_addr + longint'(b), 1'b1) : RespOkay;
          if (req_i.w.strb[b] && byte_resp == RespOkay)
            mem[beat_addr+longint'(b)] = req_i.w.data[8*b+:8];
          if (writes[0].resp == RespOkay) writes[0].resp = byte_resp;
        end
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          write_resp_t response;
          response.id   = writes[0].id;
          response.resp = writes[0].resp;
          response.due  = cycle + longint'(rand_range(b_latency_min, b_latency_max)) + writes[0].extra;
          response.addr = writes[0].addr;
          responses.push_back(response);
          void'(writes.pop_front());
        end
      end

      // AW accepted
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        write_burst_t burst;
        check_ax(req_i.aw, 1'b1);
        burst.id   = req_i.aw.id;
        burst.addr = longint'(req_i.aw.addr);
        burst.len  = int'(req_i.aw.len);
        burst.beat = 0;
        burst.resp = RespOkay;
        burst.armed = burst_hits(burst.addr, burst.len, 1'b1);
        burst.extra = delay_of(burst.addr, burst.len, 1'b1);
        note(AxiEventAw, burst.id, burst.addr, RespOkay);
        writes.push_back(burst);
        writes_issued++;
      end

      // B out
      if (!b_busy) begin
        if (responses.size() > 0 && responses[0].due <= cycle) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id <= responses[0].id;
          rsp_o.b.resp <= responses[0].resp;
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end

      rsp_o.aw_ready <= !hold_ready && !aw_hold && !chance(withhold_percent);
      rsp_o.w_ready  <= !hold_ready && !w_hold && !chance(withhold_percent) && writes.size() > 0;
    end
  end

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("AXI_TRACE");

  always @(posedge clk_i) begin
    if (trace && rst_ni) begin
      if (req_i.ar_valid && rsp_o.ar_ready)
        $display(
            "AXI %0t: AR id %0d addr 0x%0h len %0d", $time, req_i.ar.id, req_i.ar.addr, req_i.ar.len
        );
      if (rsp_o.r_valid && req_i.r_ready)
        $display(
            "AXI %0t: R  id %0d resp %0d last %0b data 0x%032h",
            $time,
            rsp_o.r.id,
            rsp_o.r.resp,
            rsp_o.r.last,
            rsp_o.r.data
        );
      if (req_i.aw_valid && rsp_o.aw_ready)
        $display(
            "AXI %0t: AW id %0d addr 0x%0h len %0d", $time, req_i.aw.id, req_i.aw.addr, req_i.aw.len
        );
      if (req_i.w_valid && rsp_o.w_ready)
        $display("AXI %0t: W  last %0b data 0x%032h", $time, req_i.w.last, req_i.w.data);
      if (rsp_o.b_valid && req_i.b_ready)
        $display("AXI %0t: B  id %0d resp %0d", $time, rsp_o.b.id, rsp_o.b.resp);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_armed && !rst_ni |->
      !req_i.ar_valid && !req_i.aw_valid && !req_i.w_valid && !req_i.r_ready && !req_i.b_ready)
  else axi_error("valid or ready high while rst_ni is low");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else axi_error("AR dropped or changed before AR ready");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else axi_error("AW dropped or changed before AW ready");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else axi_error("W dropped or changed before W ready");

  a_r_ready_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.r_valid |-> req_i.r_ready)
  else axi_error("RREADY low with read data waiting");

  a_no_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready, req_i.b_ready}
  ))
  else axi_error("X on a valid or ready");
`endif

endmodule
