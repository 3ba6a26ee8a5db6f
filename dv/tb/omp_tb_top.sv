`timescale 1ps / 1ps

module omp_tb_top
  import omp_pkg::*;
  import omp_tb_pkg::*;
  import omp_model_dpi_pkg::*;
#(
    parameter int unsigned BUILD = 0
);

  localparam omp_cfg_t Cfg = build_cfg(BUILD);
  localparam int unsigned ClockPeriod = 2500;  // ps, 400 MHz

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tb_rst_n;
  longint unsigned cycle = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  // Reset starts high and is first asserted by reset_dut with the clock running. A reset
  // that is already low at time zero gives the synchronized reset no falling edge, so
  // flops behind it would keep their random start values. The bus models and monitors
  // use tb_rst_n, which is low from time zero until that first assertion and follows
  // rst_n after it, so they never judge the power-up state.
  assign tb_rst_n = rst_n && reset_armed;

  // Assertions stay off until that first assertion, since the design's own checks would
  // judge its random power-up state.
  initial $assertoff;

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic     irq;

  omp_top #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  // BUS MODELS
  omp_apb_bfm u_apb (
      .clk_i (clk),
      .rst_ni(tb_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  omp_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(tb_rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // CYCLE WATCHDOG
  longint unsigned cycle_limit = 50_000_000;

  initial begin
    void'($value$plusargs("TIMEOUT=%d", cycle_limit));
    wait (cycle >= cycle_limit);
    fail($sformatf("testbench watchdog: test still running after %0d cycles", cycle_limit));
    summary();
    $fatal(1, "hung test");
  end

`ifndef SYNTHESIS
  a_irq_known :
  assert property (@(posedge clk) disable iff (!tb_rst_n) !$isunknown(irq))
  else fail("irq_o is X out of reset");

  a_irq_low_in_reset :
  assert property (@(posedge clk) reset_armed && !rst_n |-> !irq)
  else fail("irq_o high while rst_ni is low");
`endif

  // A netlist keeps none of the hierarchical names that the bank monitor, the fault
  // injection and the Q capture reach, so the netlist build leaves them out.
`ifndef OMP_NETLIST
`include "omp_tb_bankmon.svh"
  // FAULT INJECTION AND MONITORS
`include "omp_tb_backdoor.svh"
`include "omp_tb_squarewatch.svh"
`endif

  // HOST, SCOREBOARD AND TESTS
  // These tasks sit in a class because the simulator inlines module tasks at every call
  // site, which made one test process too large to compile. Class methods compile once.
  class omp_tb_env;
    `include "omp_tb_host.svh"
    `include "omp_tb_scoreboard.svh"
    `include "omp_tb_tests.svh"
`ifndef OMP_NETLIST
    `include "omp_tb_corner.svh"
    `include "omp_tb_slots.svh"
    `include "omp_tb_ecc.svh"
    `include "omp_tb_targets.svh"
    `include "omp_tb_dict.svh"
    `include "omp_tb_errors.svh"
    `include "omp_tb_pilotaddr.svh"
    `include "omp_tb_covtests.svh"
    `include "omp_tb_fuzz.svh"
    `include "omp_tb_bursts.svh"
    `include "omp_tb_sweep.svh"
    `include "omp_tb_midsweep.svh"
    `include "omp_tb_scrubtests.svh"
    `include "omp_tb_loadabort.svh"
    `include "omp_tb_scrubwatch.svh"
    `include "omp_tb_loadregs.svh"
    `include "omp_tb_streams.svh"
    `include "omp_tb_scrubcount.svh"
    `include "omp_tb_fullscale.svh"
    `include "omp_tb_lanesquare.svh"
    `include "omp_tb_renorm.svh"
    `include "omp_tb_qshift.svh"
    `include "omp_tb_rowcast.svh"
    `include "omp_tb_hostrules.svh"
    `include "omp_tb_jobrules.svh"
    `include "omp_tb_tailread.svh"
    `include "omp_tb_bcastreview.svh"
    `include "omp_tb_pivotkill.svh"
`endif
  endclass

  omp_tb_env env;

  // TEST SELECTION
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("FAIL_LIMIT=%d", fail_print_limit));
    stop_on_fail = $test$plusargs("STOP_ON_FAIL");
    void'($urandom(seed));
    $display("test %s, seed %0d, build %0d: LANES %0d K_MAX %0d M_MAX %0d N_MAX %0d", test, seed,
             BUILD, Cfg.lanes, Cfg.k_max, Cfg.m_max, Cfg.n_max);
    omp_model_reset();
    env = new;
    env.reset_dut(8);
`ifndef OMP_NETLIST
    env.port_monitor();
`endif

    // Only the reset test starts an access in the first cycle after the release.
    env.wait_cycles(4);
`ifdef OMP_NETLIST
    if (test == "smoke") env.test_smoke();
    else fail($sformatf("test %s is not built for the netlist", test));
`else
    case (test)
      "smoke": env.test_smoke();
      "random": env.test_random();
      "back_to_back": env.test_back_to_back();
      "ring_wrap": env.test_ring_wrap();
      "backpressure": env.test_backpressure();
      "desc_checks": env.test_desc_checks();
      "registers": env.test_registers();
      "load_crc": env.test_load_crc();
      "reset": env.test_reset();
      "cycle_target": env.test_cycle_target();
      "axi_errors": env.test_axi_errors();
      "zero_pilots": env.test_zero_pilots();
      "tied_atoms": env.test_tied_atoms();
      "duplicate_column": env.test_duplicate_column();
      "shapes": env.test_shapes();
      "pivot_limit": env.test_pivot_limit();
      "load_beside_jobs": env.test_load_beside_jobs();
      "fill_beside_jobs": env.test_fill_beside_jobs();
      "load_slot_in_use": env.test_load_slot_in_use();
      "load_check_race": env.test_load_check_race();
      "load_failures": env.test_load_failures();
      "abort_during_load": env.test_abort_during_load();
      "load_bad_shape": env.test_load_bad_shape();
      "scrub": env.test_scrub();
      "capacity": env.test_capacity();
      "random_init": env.test_random_init();
      "ecc_dict": env.test_ecc_dict();
      "ecc_qstore": env.test_ecc_qstore();
      "ecc_pilot": env.test_ecc_pilot();
      "ecc_rstore": env.test_ecc_rstore();
      "ecc_loadbuf": env.test_ecc_loadbuf();
      "ecc_last": env.test_ecc_last();
      "registers_b2b": begin
        u_apb.set_gaps(0, 0);
        env.test_registers();
      end
      "reset_b2b": begin
        u_apb.set_gaps(0, 0);
        env.test_reset();
      end
      "doorbell": env.test_doorbell();
      "support": env.test_support();
      "crossing": env.test_crossing();
      "corner_stops": env.test_corner_stops();
      "k_limits": env.test_k_limits();
      "doorbell_b2b": begin
        u_apb.set_gaps(0, 0);
        env.test_doorbell();
      end
      "load_refused": env.test_load_refused();
      "scrub_extent": env.test_scrub_extent();
      "scrub_rows": env.test_scrub_rows();
      "axi_error_matrix": env.test_axi_error_matrix();
      "pilot_error_prefetched": env.test_pilot_error_prefetched();
      "abort_running": env.test_abort_running();
      "abort_prefetched": env.test_abort_prefetched();
      "abort_prefetched_pilots": env.test_abort_prefetched_pilots();
      "abort_backsub": env.test_abort_backsub();
      "abort_sweep": env.test_abort_sweep();
      "reset_in_sweep": env.test_reset_in_sweep();
      "abort_in_sweep": env.test_abort_in_sweep();
      "watchdog_expiry": env.test_watchdog_expiry();
      "watchdog_b2b": env.test_watchdog_b2b();
      "watchdog_slow_predecessor": env.test_watchdog_slow_predecessor();
      "completion_write_error": env.test_completion_write_error();
      "result_backpressure": env.test_result_backpressure();
      "reset_traffic": env.test_reset_traffic();
      "pilot_address_checks": env.test_pilot_address_checks();
      "full_ring": env.test_full_ring();
      "lone_write_errors": env.test_lone_write_errors();
      "watchdog_prefetched": env.test_watchdog_prefetched();
      "slot_events": env.test_slot_events();
      "fuzz": env.test_fuzz();
      "refused_load_race": env.test_refused_load_race();
      "burst_pilot_errors": env.test_burst_pilot_errors();
      "burst_load_errors": env.test_burst_load_errors();
      "burst_write_errors": env.test_burst_write_errors();
      "later_faults": env.test_later_faults();
      "counter_saturation": env.test_counter_saturation();
      "load_while_scrubbing": env.test_load_while_scrubbing();
      "load_abort_drain": env.test_load_abort_drain();
      "load_status_after_start": env.test_load_status_after_start();
      "scrub_multi_fatal": env.test_scrub_multi_fatal();
      "watchdog_b2b_target": env.test_watchdog_b2b_target();
      "load_refusal_timing": env.test_load_refusal_timing();
      "slot_registers_not_valid": env.test_slot_registers_not_valid();
      "result_write_splits": env.test_result_write_splits();
      "load_stream_trickle": env.test_load_stream_trickle();
      "slow_completion_watchdog": env.test_slow_completion_watchdog();
      "scrub_count_beside_jobs": env.test_scrub_count_beside_jobs();
      "full_scale_search": env.test_full_scale_search();
      "lane_square": env.test_lane_square();
      "wide_column": env.test_wide_column();
      "kill_at_finish": env.test_kill_at_finish();
      "renorm_edges": env.test_renorm_edges();
      "qshift_reach": env.test_qshift_reach();
      "broadcast_row": env.test_broadcast_row();
      "kill_across_handoff": env.test_kill_across_handoff();
      "reset_across_handoff": env.test_reset_across_handoff();
      "kill_in_pivot": env.test_kill_in_pivot();
      // host rules: registers, loads, error log, interrupt, scrubber
      "reg_decode": env.test_reg_decode();
      "reg_pointers": env.test_reg_pointers();
      "errlog_full": env.test_errlog_full();
      "errlog_lost_saturation": env.test_errlog_lost_saturation();
      "irq_timing": env.test_irq_timing();
      "irq_w1c_race": env.test_irq_w1c_race();
      "load_end_races": env.test_load_end_races();
      "load_shadow": env.test_load_shadow();
      "scrub_rate": env.test_scrub_rate();
      "ecc_count_coincide": env.test_ecc_count_coincide();
      "errlog_mixed": env.test_errlog_mixed();
      "load_high_source": env.test_load_high_source();
      "load_busy_slot_fail": env.test_load_busy_slot_fail();
      "reset_registers": env.test_reset_registers();
      "errlog_pop_race": env.test_errlog_pop_race();
      "irq_w1c_sources": env.test_irq_w1c_sources();
      "axi_error_count": env.test_axi_error_count();
      // job rules: jobs, rings, DMA and AXI
      "dead_entries": env.test_dead_entries();
      "watchdog_result_write": env.test_watchdog_result_write();
      "completion_b_held": env.test_completion_b_held();
      "write_pileup": env.test_write_pileup();
      "consumed_limit": env.test_consumed_limit();
      "desc_widths": env.test_desc_widths();
      "abort_early": env.test_abort_early();
      "enable_toggle": env.test_enable_toggle();
      "doorbell_repeat": env.test_doorbell_repeat();
      "irq_host": env.test_irq_host();
      "kill_races": env.test_kill_races();
      "completion_irq_timing": env.test_completion_irq_timing();
      "abort_dead": env.test_abort_dead();
      "watchdog_limit_change": env.test_watchdog_limit_change();
      "ring_limits": env.test_ring_limits();
      "head_timing": env.test_head_timing();
      "write_fault_pairs": env.test_write_fault_pairs();
      "end_races": env.test_end_races();
      "monitored": env.test_monitored();
      "high_addresses": env.test_high_addresses();
      "reset_states": env.test_reset_states();
      "descriptor_kills": env.test_descriptor_kills();
      "transfer_sizes": env.test_transfer_sizes();
      "doorbell_sweep": env.test_doorbell_sweep();
      "tail_behind_read": env.test_tail_behind_read();
      default: fail($sformatf("unknown test %s", test));
    endcase
`endif
    env.finish_test();
  end

endmodule
