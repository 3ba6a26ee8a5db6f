// RAM LAYOUT
localparam int unsigned CodeW = 39;
localparam int unsigned QFolds = (Cfg.m_max + Cfg.lanes - 1) / Cfg.lanes;
localparam int unsigned QRowW = CodeW * Cfg.lanes;
localparam int unsigned PilotRowWords = 4;
localparam int unsigned LoadRowWords = 4;
localparam int unsigned CaptureLimit = 64;

typedef enum int unsigned {
  RamDict,
  RamQStore,
  RamPilot,
  RamRStore,
  RamLoadBuf,
  RamCount
} ram_e;

typedef enum int unsigned {
  TrigNow,
  TrigWrite,
  TrigRead,
  TrigRStoreRead
} trigger_e;

// An armed flip waits for its trigger, is applied at the next falling edge and stays until
// the word is written again or repaired.
typedef struct {
  bit               armed;
  trigger_e         trigger;
  ram_e             trig_ram;
  int               trig_addr;   // -1 matches any address
  int unsigned      trig_count;  // fire on this many matching accesses
  bit               follow;      // target the address of the triggering access
  int unsigned      bank;        // dictionary bank of the target, and of a dictionary trigger
  int unsigned      addr;
  int unsigned      word;        // codeword within the row
  logic [CodeW-1:0] mask;
  bit               pending;
  bit               repair;
  bit               faulty;
  int unsigned      reads;       // reads of the target while faulty
  int unsigned      flips;
} fault_t;

fault_t faults[RamCount];

function automatic string ram_name(ram_e ram);
  case (ram)
    RamDict: return "dictionary bank";
    RamQStore: return "Q store";
    RamPilot: return "pilot buffer";
    RamRStore: return "R store";
    default: return "load buffer";
  endcase
endfunction

function automatic logic [CodeW-1:0] random_mask(int unsigned bits);
  logic [CodeW-1:0] mask = '0;
  while ($countones(mask) < bits) mask[$urandom%CodeW] = 1'b1;
  return mask;
endfunction

function automatic void arm_fault(ram_e ram, int unsigned bank, int unsigned addr,
                                  int unsigned word, logic [CodeW-1:0] mask,
                                  trigger_e trigger = TrigNow, ram_e trig_ram = RamDict,
                                  int trig_addr = -1, int unsigned trig_count = 1,
                                  bit follow = 1'b0);
  faults[ram].armed = 1'b1;
  faults[ram].trigger = trigger;
  faults[ram].trig_ram = trig_ram;
  faults[ram].trig_addr = trig_addr;
  faults[ram].trig_count = trig_count == 0 ? 1 : trig_count;
  faults[ram].follow = follow;
  faults[ram].bank = bank;
  faults[ram].addr = addr;
  faults[ram].word = word;
  faults[ram].mask = mask;
  faults[ram].pending = 1'b0;
  faults[ram].repair = 1'b0;
  faults[ram].faulty = 1'b0;
  faults[ram].reads = 0;
  faults[ram].flips = 0;
endfunction

// Flips the word back at the next falling edge if it is still faulty.
function automatic void repair_fault(ram_e ram);
  faults[ram].armed  = 1'b0;
  faults[ram].repair = 1'b1;
endfunction

// Dictionary entry (m, n) of a full atom group.
function automatic void dict_location(int unsigned slot, int unsigned rows, int unsigned row,
                                      int unsigned atom, output int unsigned bank,
                                      output int unsigned addr);
  bank = (row + atom) % Cfg.lanes;
  addr = slot * Cfg.slot_words + (atom / Cfg.lanes) * rows + row;
endfunction

// PORT OBSERVATION
// Accesses are sampled at the falling edge and take effect at the next rising edge.
logic dict_en[Cfg.lanes];
logic dict_we[Cfg.lanes];
int unsigned dict_addr[Cfg.lanes];
logic dict_flip = 1'b0;
int unsigned dict_flip_bank;
int unsigned dict_flip_addr;
logic [CodeW-1:0] dict_flip_mask;

for (genvar b = 0; b < Cfg.lanes; b++) begin : g_dict_backdoor
  assign dict_en[b]   = u_dut.u_dict_store.g_bank[b].u_ram.en_i;
  assign dict_we[b]   = u_dut.u_dict_store.g_bank[b].u_ram.we_i;
  assign dict_addr[b] = int'(u_dut.u_dict_store.g_bank[b].u_ram.addr_i);

  always @(negedge clk) begin
    if (dict_flip && dict_flip_bank == b)
      u_dut.u_dict_store.g_bank[b].u_ram.mem[dict_flip_addr] ^= dict_flip_mask;
  end
end

logic ram_rd[RamCount];
logic ram_wr[RamCount];
int unsigned ram_rd_addr[RamCount];
int unsigned ram_wr_addr[RamCount];

always_comb begin
  ram_rd[RamDict] = dict_en[faults[RamDict].bank] && !dict_we[faults[RamDict].bank];
  ram_wr[RamDict] = dict_en[faults[RamDict].bank] && dict_we[faults[RamDict].bank];
  ram_rd_addr[RamDict] = dict_addr[faults[RamDict].bank];
  ram_wr_addr[RamDict] = dict_addr[faults[RamDict].bank];

  ram_rd[RamQStore] = u_dut.u_orth.u_qstore.u_ram.en_i && !u_dut.u_orth.u_qstore.u_ram.we_i;
  ram_wr[RamQStore] = u_dut.u_orth.u_qstore.u_ram.en_i && u_dut.u_orth.u_qstore.u_ram.we_i;
  ram_rd_addr[RamQStore] = int'(u_dut.u_orth.u_qstore.u_ram.addr_i);
  ram_wr_addr[RamQStore] = int'(u_dut.u_orth.u_qstore.u_ram.addr_i);

  ram_rd[RamPilot] = u_dut.u_orth.u_pilot_buf.u_ram.en_i &&
      !u_dut.u_orth.u_pilot_buf.u_ram.we_i;
  ram_wr[RamPilot] = u_dut.u_orth.u_pilot_buf.u_ram.en_i &&
      u_dut.u_orth.u_pilot_buf.u_ram.we_i;
  ram_rd_addr[RamPilot] = int'(u_dut.u_orth.u_pilot_buf.u_ram.addr_i);
  ram_wr_addr[RamPilot] = int'(u_dut.u_orth.u_pilot_buf.u_ram.addr_i);

  ram_rd[RamRStore] = u_dut.u_ls.u_r_store.en_i && !u_dut.u_ls.u_r_store.we_i;
  ram_wr[RamRStore] = u_dut.u_ls.u_r_store.en_i && u_dut.u_ls.u_r_store.we_i;
  ram_rd_addr[RamRStore] = int'(u_dut.u_ls.u_r_store.addr_i);
  ram_wr_addr[RamRStore] = int'(u_dut.u_ls.u_r_store.addr_i);

  ram_rd[RamLoadBuf] = u_dut.u_dma.u_rd.u_load_ram.re_i;
  ram_wr[RamLoadBuf] = u_dut.u_dma.u_rd.u_load_ram.we_i;
  ram_rd_addr[RamLoadBuf] = int'(u_dut.u_dma.u_rd.u_load_ram.raddr_i);
  ram_wr_addr[RamLoadBuf] = int'(u_dut.u_dma.u_rd.u_load_ram.waddr_i);
end

// FLIP APPLICATION
function automatic void apply_flip(ram_e ram);
  int unsigned base;
  base = CodeW * faults[ram].word;
  case (ram)
    RamQStore: u_dut.u_orth.u_qstore.u_ram.mem[faults[ram].addr][base+:CodeW] ^= faults[ram].mask;
    RamPilot:
    u_dut.u_orth.u_pilot_buf.u_ram.mem[faults[ram].addr][base+:CodeW] ^= faults[ram].mask;
    RamRStore: u_dut.u_ls.u_r_store.mem[faults[ram].addr][base+:CodeW] ^= faults[ram].mask;
    RamLoadBuf: u_dut.u_dma.u_rd.u_load_ram.mem[faults[ram].addr][base+:CodeW] ^= faults[ram].mask;
    default: begin
      dict_flip <= 1'b1;
      dict_flip_bank <= faults[ram].bank;
      dict_flip_addr <= faults[ram].addr;
      dict_flip_mask <= faults[ram].mask;
    end
  endcase
endfunction

// R store writes of the running job, newest last
int unsigned rstore_written[$];

function automatic bit trigger_hit(int unsigned r);
  ram_e source;
  source = faults[r].trig_ram;
  case (faults[r].trigger)
    TrigNow: return 1'b1;
    TrigWrite:
    if (ram_wr[source] && (faults[r].trig_addr < 0 || ram_wr_addr[source] == faults[r].trig_addr))
    begin
      if (faults[r].follow) faults[r].addr = ram_wr_addr[source];
      faults[r].trig_count--;
      return faults[r].trig_count == 0;
    end
    TrigRead:
    if (ram_rd[source] && (faults[r].trig_addr < 0 || ram_rd_addr[source] == faults[r].trig_addr))
    begin
      if (faults[r].follow) faults[r].addr = ram_rd_addr[source];
      faults[r].trig_count--;
      return faults[r].trig_count == 0;
    end
    TrigRStoreRead:
    if (ram_rd[RamRStore]) begin
      for (int i = rstore_written.size() - 1; i >= 0; i--) begin
        if (rstore_written[i] != ram_rd_addr[RamRStore]) begin
          faults[r].addr = rstore_written[i];
          return 1'b1;
        end
      end
    end
    default: return 1'b0;
  endcase
  return 1'b0;
endfunction

always @(negedge clk) begin
  if (dict_flip) dict_flip <= 1'b0;
  for (int unsigned r = 0; r < RamCount; r++) begin
    if (faults[r].repair) begin
      if (faults[r].faulty) apply_flip(ram_e'(r));
      faults[r].faulty = 1'b0;
      faults[r].pending = 1'b0;
      faults[r].repair = 1'b0;
    end
    if (faults[r].pending) begin
      if (r != RamDict) apply_flip(ram_e'(r));
      faults[r].pending = 1'b0;
      faults[r].faulty = 1'b1;
      faults[r].flips++;
    end
    if (faults[r].faulty) begin
      if (ram_rd[r] && ram_rd_addr[r] == faults[r].addr) faults[r].reads++;
      if (ram_wr[r] && ram_wr_addr[r] == faults[r].addr) faults[r].faulty = 1'b0;
    end
    if (faults[r].armed && trigger_hit(r)) begin
      faults[r].armed = 1'b0;
      faults[r].pending = 1'b1;
      if (r == RamDict) apply_flip(RamDict);
    end
  end
  if (ram_wr[RamRStore]) begin
    foreach (rstore_written[i]) if (rstore_written[i] == ram_wr_addr[RamRStore]) rstore_written.delete(i);
    rstore_written.push_back(ram_wr_addr[RamRStore]);
    if (rstore_written.size() > 8) void'(rstore_written.pop_front());
  end
end

// Q CAPTURE
// Every job start reads the pilot buffer, which opens a capture; the Q store writes that
// follow belong to that job. The pilots read identify the job at its completion.
class q_capture;
  logic [31:0] pilots[int];
  logic [QRowW-1:0] rows[int];
  int unsigned writes;
endclass

q_capture captures[$];
logic pilot_data_due = 1'b0;
int unsigned pilot_data_row;

always @(negedge clk) begin
  if (!tb_rst_n) begin
    captures.delete();
    pilot_data_due = 1'b0;
  end else begin
    if (pilot_data_due) begin
      for (int w = 0; w < PilotRowWords; w++)
      captures[$].pilots[PilotRowWords*pilot_data_row+w] =
          u_dut.u_orth.u_pilot_buf.u_ram.rdata_o[CodeW*w+:32];
      pilot_data_due = 1'b0;
    end
    if (ram_rd[RamPilot]) begin
      if (captures.size() == 0 || captures[$].writes != 0 ||
          captures[$].pilots.exists(PilotRowWords * ram_rd_addr[RamPilot])) begin
        q_capture fresh;
        fresh = new;
        captures.push_back(fresh);
        if (captures.size() > CaptureLimit) void'(captures.pop_front());
      end
      pilot_data_due = 1'b1;
      pilot_data_row = ram_rd_addr[RamPilot];
    end
    if (ram_wr[RamQStore] && captures.size() != 0) begin
      captures[$].rows[ram_wr_addr[RamQStore]] = u_dut.u_orth.u_qstore.u_ram.wdata_i;
      captures[$].writes++;
    end
  end
end
