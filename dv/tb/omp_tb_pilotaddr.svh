// PILOT ADDRESS RANGE
// Aligned pilot addresses with one bit at or above 2^48 set must each complete DESC_INVALID,
// and the good jobs around them must run as usual.
task test_pilot_address_checks();
  logic [8:0][31:0] desc;
  logic [31:0] pilots[];
  longint unsigned address;
  int unsigned m0;
  int unsigned n0;
  int unsigned high_bits[3] = '{48, 53, 63};

  m0 = 12;
  n0 = 40;
  u_mem.configure(2, 20, 10);
  host_init();
  load_random_dictionary(0, m0, n0);

  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  intend_status("good job before the refused ones", StatusOk);
  foreach (high_bits[i]) begin
    address = pilot_buffer(sq_tail) | (64'd1 << high_bits[i]);
    desc = make_desc($urandom, m0, n0, 3, 0, slot_id[0], address, result_buffer(sq_tail),
                     32'h0);
    submit_case(desc, StatusDescInvalid, $sformatf("pilot address bit %0d", high_bits[i]));
  end
  make_pilots(0, 2, 0.5, 0.0, pilots);
  submit_job(0, 3, 32'h0, pilots);
  intend_status("good job after the refused ones", StatusOk);
  run_batch();
  drain_check();
endtask
