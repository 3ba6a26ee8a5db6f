// LANE SQUARE WATCH
// Each pass's accumulators are taken when written and rounded here, then compared with what
// every lane squares. Only lane_square and kill_at_finish turn the watch on, so other runs
// keep their speed.
localparam int unsigned WatchGap = LaneAccLatency + 1;
localparam longint WatchCorrMax = (64'sd1 <<< (OpW - 1)) - 1;
localparam longint WatchCorrMin = -(64'sd1 <<< (OpW - 1));

typedef struct {
  longint unsigned cycle;
  int unsigned     shift;
  bit              taken;
  longint          re[Cfg.lanes];
  longint          im[Cfg.lanes];
} watch_pass_t;

bit square_watch_on = 1'b0;
watch_pass_t watch_passes[$];
int watch_group = -1;

// counts the probe reads
int unsigned watch_squares = 0;
int unsigned watch_overlapped = 0;  // SQUAREs issued after a later pass had ended
int unsigned watch_corners[4];  // squared lanes at (min, min), (min, max), (max, min), (max, max)
int unsigned watch_rejects_in_lanes = 0;
int unsigned watch_picks[$];  // atom taken by each search, for the probe to compare
int unsigned watch_kill_meets[3];  // kills that met a SQUARE owed, in the slot pipe, in the array
int unsigned watch_stop_meets[3];  // energy stops that did the same
int unsigned watch_finish_kills = 0;  // kills in the cycle a job leaves for its back substitution
longint unsigned watch_finish_cycle = 0;

function automatic longint watch_round(longint x, int unsigned shift);
  longint rounded;
  rounded = (shift == 0) ? x : (x + (64'sd1 <<< (shift - 1))) >>> shift;
  if (rounded > WatchCorrMax) return WatchCorrMax;
  if (rounded < WatchCorrMin) return WatchCorrMin;
  return rounded;
endfunction

function automatic int watch_corner(longint re, longint im);
  bit re_end;
  bit im_end;
  re_end = re == WatchCorrMin || re == WatchCorrMax;
  im_end = im == WatchCorrMin || im == WatchCorrMax;
  if (!re_end || !im_end) return -1;
  return (re == WatchCorrMax ? 2 : 0) + (im == WatchCorrMax ? 1 : 0);
endfunction

function automatic void watch_clear();
  watch_passes.delete();
  watch_group = -1;
  watch_squares = 0;
  watch_overlapped = 0;
  watch_rejects_in_lanes = 0;
  watch_picks.delete();
  watch_finish_kills = 0;
  for (int i = 0; i < 4; i++) watch_corners[i] = 0;
  for (int i = 0; i < 3; i++) begin
    watch_kill_meets[i] = 0;
    watch_stop_meets[i] = 0;
  end
endfunction

// the array job's search, for the kill sweep
logic      watch_searching;
ring_idx_t watch_ring_idx;

assign watch_searching = u_dut.u_seq.u_fsm.live_q && u_dut.u_seq.u_fsm.state_q == SeqSearch;
assign watch_ring_idx  = u_dut.u_seq.u_fsm.job_q.ring_idx;

// lane views, one cycle at a time
cplx_op_t  watch_corr   [Cfg.lanes];
cplx_acc_t watch_acc    [Cfg.lanes];
logic      watch_in_lane[Cfg.lanes];

for (genvar l = 0; l < Cfg.lanes; l++) begin : g_square_watch
  assign watch_corr[l] = u_dut.u_corr_array.g_lane[l].u_lane.corr;
  assign watch_acc[l] = u_dut.u_corr_array.acc_o[l];
  assign watch_in_lane[l] = u_dut.u_corr_array.g_lane[l].u_lane.square_q ||
      u_dut.u_corr_array.g_lane[l].u_lane.cand_q;
end

// where a SQUARE stands when the pipe is squashed
function automatic logic [2:0] watch_meets();
  logic [2:0] meets;
  meets = '0;
  meets[0] = u_dut.u_seq.u_fsm.pass_end_q != '0;
  for (int s = 0; s < 6; s++)
  if (u_dut.u_seq.u_pipe.slot_valid_q[s] && u_dut.u_seq.u_pipe.slot_q[s].op_valid &&
        u_dut.u_seq.u_pipe.slot_q[s].op.kind == LaneSquare)
    meets[1] = 1'b1;
  if (u_dut.u_seq.u_pipe.lane_op_valid_o && u_dut.u_seq.u_pipe.lane_op_o.kind == LaneSquare)
    meets[1] = 1'b1;
  for (int i = 1; i <= SearchLatency - 1; i++)
  if (u_dut.u_corr_array.search_q[i].square) meets[2] = 1'b1;
  foreach (watch_in_lane[l]) if (watch_in_lane[l]) meets[2] = 1'b1;
  return meets;
endfunction

always @(posedge clk) begin
  if (!tb_rst_n || !square_watch_on) begin
    watch_passes.delete();
    watch_group = -1;
  end else begin
    logic         op_valid;
    omp_lane_op_t op;
    op_valid = u_dut.u_corr_array.op_valid_i;
    op       = u_dut.u_corr_array.op_i;

    // ACCUMULATORS OF ENDED PASSES
    foreach (watch_passes[p]) begin
      if (!watch_passes[p].taken && cycle == watch_passes[p].cycle + LaneAccLatency) begin
        for (int l = 0; l < Cfg.lanes; l++) begin
          watch_passes[p].re[l] = longint'(watch_acc[l].re);
          watch_passes[p].im[l] = longint'(watch_acc[l].im);
        end
        watch_passes[p].taken = 1'b1;
      end
    end

    // PASS ENDS
    if (op_valid && op.kind == LaneMac && op.last) begin
      watch_pass_t pass;
      pass.cycle = cycle;
      pass.shift = int'(op.shift);
      pass.taken = 1'b0;
      watch_passes.push_back(pass);
    end

    // SQUARES
    if (op_valid && op.kind == LaneSquare) begin
      watch_pass_t pass;
      logic [Cfg.lanes-1:0] mask;
      mask = u_dut.u_corr_array.lane_mask_i;
      watch_group = op.new_search ? 0 : watch_group + 1;
      if (watch_passes.size() == 0) begin
        fail($sformatf("SQUARE of atom %0d with no lane pass owed", op.atom));
      end else begin
        pass = watch_passes.pop_front();
        watch_squares++;
        if (watch_passes.size() != 0) watch_overlapped++;
        check(cycle == pass.cycle + WatchGap, $sformatf(
              "SQUARE of atom %0d %0d cycles after its pass ended, not %0d",
              op.atom,
              cycle - pass.cycle,
              WatchGap
              ));
        check(int'(op.atom) == watch_group * int'(Cfg.lanes), $sformatf(
              "SQUARE of atom %0d for lane pass %0d of its search", op.atom, watch_group));
        for (int l = 0; l < Cfg.lanes; l++) begin
          longint re;
          longint im;
          longint seen_re;
          longint seen_im;
          int     corner;
          re = watch_round(pass.re[l], pass.shift);
          im = watch_round(pass.im[l], pass.shift);
          seen_re = longint'(watch_corr[l].re);
          seen_im = longint'(watch_corr[l].im);
          if (seen_re != re || seen_im != im)
            fail($sformatf(
                 "lane %0d squares (%0d, %0d) for atom %0d, its pass rounds to (%0d, %0d)",
                 l,
                 seen_re,
                 seen_im,
                 int'(op.atom) + l,
                 re,
                 im
                 ));
          corner = watch_corner(re, im);
          if (corner >= 0 && mask[l]) watch_corners[corner]++;
        end
        if (op.end_search)
          check(watch_passes.size() == 0,
                "lane pass left without its SQUARE at the end of a search");
      end
    end
    if (op_valid && op.kind == LaneDotSearch && watch_passes.size() != 0)
      fail("packed group searched while a lane pass still waits for its SQUARE");

    // SEARCH RESULTS
    if (u_dut.u_seq.u_fsm.candidate_o) watch_picks.push_back(int'(u_dut.u_seq.u_fsm.result_atom_i));

    // HAND-OFF TO THE BACK SUBSTITUTION
    if (u_dut.u_seq.u_fsm.state_q == SeqFinish && u_dut.u_seq.u_fsm.ls_job_idle_i &&
        !u_dut.u_seq.u_fsm.ls_bs_pending_i && !u_dut.u_seq.u_fsm.records_full_i) begin
      watch_finish_cycle = cycle;
      if (u_dut.u_seq.u_fsm.kill_array_o) watch_finish_kills++;
    end

    // PIVOT REJECTIONS
    if (u_dut.u_seq.u_fsm.pivot_valid_i && u_dut.u_seq.u_fsm.pivot_wait_q &&
        !u_dut.u_seq.u_fsm.pivot_i.accept &&
        32'(u_dut.u_seq.u_fsm.atom_q) < 32'(u_dut.u_seq.u_fsm.groups_q) * Cfg.lanes)
      watch_rejects_in_lanes++;

    // SQUASHES
    // The op at the array's input in the squash cycle still runs, so it is taken above first.
    if (u_dut.u_seq.u_fsm.squash_o) begin
      logic [2:0] meets;
      meets = watch_meets();
      for (int i = 0; i < 3; i++) begin
        if (meets[i] && u_dut.u_seq.u_fsm.kill_array_o) watch_kill_meets[i]++;
        else if (meets[i]) watch_stop_meets[i]++;
      end
      watch_passes.delete();
      watch_group = -1;
    end
  end
end
