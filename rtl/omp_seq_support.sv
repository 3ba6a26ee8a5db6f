// Support bookkeeping of the sequencer: search reports, the running best atom and the atom mask.
module omp_seq_support
  import omp_pkg::*;
#(
    parameter omp_cfg_t Cfg = DefaultCfg
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 live_i,        // the array holds a job
    input  logic                 clear_i,       // job accepted
    // searches on the array
    input  logic                 end_search_i,  // end_search op leaves for the array
    input  logic                 squash_i,
    input  logic                 best_valid_i,
    input  logic                 best_found_i,
    input  logic [    AtomW-1:0] best_atom_i,
    input  logic                 best_clear_i,  // search result used or dropped
    output logic                 best_have_o,
    output logic                 best_found_o,
    output logic [    AtomW-1:0] best_atom_o,
    // atoms of the job
    input  logic                 candidate_i,   // best atom becomes the atom in progress
    input  logic                 mark_i,        // pivot result of the atom in progress
    input  logic                 select_i,      // the atom enters the support
    input  logic [    AtomW-1:0] atom_i,        // atom in progress
    input  logic [       KW-1:0] support_i,
    output logic [Cfg.n_max-1:0] mask_o
);

  localparam int unsigned DropW = 3;

  // SEARCH REPORTS
  logic [DropW-1:0] search_out_q, search_out_d;  // end_search ops awaiting best
  logic [DropW-1:0] search_drop_q, search_drop_d;  // of which abandoned
  logic best_drop;
  logic best_take;

  assign best_drop = best_valid_i && search_drop_q != '0;
  assign best_take = best_valid_i && !best_drop;

  always_comb begin
    search_out_d  = search_out_q;
    search_drop_d = search_drop_q;
    if (end_search_i) begin
      search_out_d = search_out_d + 1'b1;
    end
    if (best_valid_i) begin
      search_out_d = search_out_d - 1'b1;
    end
    if (best_drop) begin
      search_drop_d = search_drop_d - 1'b1;
    end
    // reports of searches already on the array when a stop or kill squashes the pipe
    if (squash_i) begin
      search_drop_d = search_out_d;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_out_q  <= '0;
      search_drop_q <= '0;
      best_have_o   <= 1'b0;
      best_found_o  <= 1'b0;
      best_atom_o   <= '0;
      mask_o        <= '0;
    end else begin
      search_out_q  <= search_out_d;
      search_drop_q <= search_drop_d;
      best_have_o   <= !best_clear_i && (best_have_o || best_take);
      if (best_take) begin
        best_found_o <= best_found_i;
        best_atom_o  <= best_atom_i;
      end
      if (clear_i) begin
        mask_o <= '0;
      end else if (mark_i) begin
        mask_o[atom_i] <= 1'b1;
      end
    end
  end

  // support list, for the invariants below
  logic [Cfg.k_max-1:0][AtomW-1:0] support_list_q;

  always_ff @(posedge clk_i) begin
    if (select_i) begin
      support_list_q[support_i] <= atom_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Atoms that reached a pivot in this job, kept apart from the mask so that a fault in the
  // mask update is seen.
  logic [Cfg.n_max-1:0] tried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tried_q <= '0;
    end else if (clear_i) begin
      tried_q <= '0;
    end else if (mark_i) begin
      tried_q[atom_i] <= 1'b1;
    end
  end

  a_selected_unmasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) candidate_i |-> !mask_o[best_atom_o])
  else $error("masked atom selected");

  a_selected_untried :
  assert property (@(posedge clk_i) disable iff (!rst_ni) candidate_i |-> !tried_q[best_atom_o])
  else $error("atom of the support or a rejected atom selected again");

  for (genvar j = 0; j < Cfg.k_max; j++) begin : g_distinct
    a_support_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_i && KW'(j) < support_i |-> support_list_q[j] != atom_i)
    else $error("atom selected twice");
  end

  a_selected_stays_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_i && $past(
      select_i
  ) |-> mask_o[$past(
      atom_i
  )]);

  a_search_reports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) best_valid_i |-> search_out_q != '0)
  else $error("search report without an end_search op");
`endif

endmodule
