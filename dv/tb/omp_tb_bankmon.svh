// DICTIONARY BANK MONITOR
localparam int unsigned BankDepth = 2 * Cfg.slot_words;

typedef struct {
  int unsigned addr;
  logic [38:0] mask;
} bank_flip_t;

bit              bank_written    [Cfg.lanes][BankDepth];  // written since the last reset
bit              bank_read_mark  [Cfg.lanes][BankDepth];  // read since the last clear_read_marks
longint unsigned bank_reads      [Cfg.lanes];
longint unsigned bank_writes     [Cfg.lanes];
longint unsigned bank_last_write [Cfg.lanes];
int unsigned     unwritten_reads = 0;

// The design runs from random state until the testbench first asserts reset.
bit              monitor_armed = 1'b0;

always @(negedge rst_n) monitor_armed = 1'b1;

// backdoor requests, served at the falling edge
bank_flip_t      bank_flips      [Cfg.lanes][$];
bit              bank_copy_pending[Cfg.lanes];
int unsigned     bank_copy_first;
int unsigned     bank_copy_count;
logic     [38:0] bank_copy       [Cfg.lanes][];

for (genvar b = 0; b < Cfg.lanes; b++) begin : g_bank_mon
  always @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      for (int a = 0; a < BankDepth; a++) bank_written[b][a] = 1'b0;
    end else if (monitor_armed && u_dut.u_dict_store.g_bank[b].u_ram.en_i) begin
      int unsigned addr;
      addr = int'(u_dut.u_dict_store.g_bank[b].u_ram.addr_i);
      if (addr >= BankDepth) begin
        fail($sformatf("bank %0d accessed at address %0d, past its %0d words", b, addr, BankDepth));
      end else if (u_dut.u_dict_store.g_bank[b].u_ram.we_i) begin
        bank_written[b][addr] = 1'b1;
        bank_writes[b]++;
        bank_last_write[b] = cycle;
      end else begin
        bank_reads[b]++;
        bank_read_mark[b][addr] = 1'b1;
        if (!bank_written[b][addr]) begin
          unwritten_reads++;
          fail($sformatf("bank %0d read at address %0d (slot %0d, slot address %0d), never written since reset",
                         b, addr, addr / Cfg.slot_words, addr % Cfg.slot_words));
        end
      end
    end
  end

  always @(negedge clk) begin
    while (bank_flips[b].size() != 0) begin
      bank_flip_t flip;
      flip = bank_flips[b].pop_front();
      u_dut.u_dict_store.g_bank[b].u_ram.mem[flip.addr] ^= flip.mask;
    end
    if (bank_copy_pending[b]) begin
      bank_copy[b] = new[bank_copy_count];
      for (int unsigned i = 0; i < bank_copy_count; i++)
        bank_copy[b][i] = u_dut.u_dict_store.g_bank[b].u_ram.mem[bank_copy_first + i];
      bank_copy_pending[b] = 1'b0;
    end
  end
end

// AXI EVENTS
typedef struct {
  longint unsigned cycle;
  logic [3:0]      id;
  longint unsigned addr;
  int unsigned     loads_in_flight;  // load bursts issued and not yet returned
} ar_event_t;

ar_event_t       ar_events[$];
bit              ar_logging = 1'b0;
longint unsigned last_job_response = 0;  // last R beat of a job read or B response
longint unsigned load_reads_seen = 0;
int unsigned     loads_in_flight = 0;

always @(posedge clk) begin
  if (!tb_rst_n) begin
    loads_in_flight = 0;
  end else if (monitor_armed) begin
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      if (ar_logging)
        ar_events.push_back('{cycle, axi_req.ar.id, longint'(axi_req.ar.addr), loads_in_flight});
      if (axi_req.ar.id == AxiIdLoad) begin
        load_reads_seen++;
        loads_in_flight++;
      end
    end
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id == AxiIdLoad && axi_rsp.r.last)
      loads_in_flight--;
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id != AxiIdLoad) last_job_response = cycle;
    if (axi_rsp.b_valid && axi_req.b_ready) last_job_response = cycle;
  end
end

final begin
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  for (int b = 0; b < Cfg.lanes; b++) begin
    reads += bank_reads[b];
    writes += bank_writes[b];
  end
  $display("bank monitor: %0d reads, %0d writes, %0d reads of never-written words", reads, writes,
           unwritten_reads);
end
