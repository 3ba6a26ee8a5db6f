rtl/omp_pkg.sv
rtl/omp_jm_pkg.sv
rtl/omp_adder_tree.sv
rtl/omp_argmax_tree.sv
rtl/omp_completer.sv
rtl/omp_corr_array.sv
rtl/omp_crc32.sv
rtl/omp_dict_addr.sv
rtl/omp_dict_loader.sv
rtl/omp_dict_rotator.sv
rtl/omp_dict_scrub.sv
rtl/omp_dict_store.sv
rtl/omp_dma.sv
rtl/omp_dma_rd.sv
rtl/omp_dma_split.sv
rtl/omp_dma_wr.sv
rtl/omp_errlog.sv
rtl/omp_fifo.sv
rtl/omp_fp32_fma.sv
rtl/omp_fp32_from_int.sv
rtl/omp_fp32_rsqrt.sv
rtl/omp_job_fetch.sv
rtl/omp_job_handoff.sv
rtl/omp_job_mgr.sv
rtl/omp_lane.sv
rtl/omp_ls.sv
rtl/omp_ls_backsub.sv
rtl/omp_lzc.sv
rtl/omp_orth.sv
rtl/omp_orth_lanes.sv
rtl/omp_orth_slice.sv
rtl/omp_orth_stop.sv
rtl/omp_pilot_buf.sv
rtl/omp_qstore.sv
rtl/omp_ram_2p.sv
rtl/omp_ram_macro.sv
rtl/omp_ram_sp.sv
rtl/omp_regs.sv
rtl/omp_ring_fetch.sv
rtl/omp_rsqrt_table.sv
rtl/omp_rst_sync.sv
rtl/omp_secded_dec.sv
rtl/omp_secded_enc.sv
rtl/omp_seq.sv
rtl/omp_seq_done.sv
rtl/omp_seq_fsm.sv
rtl/omp_seq_ls.sv
rtl/omp_seq_ops.sv
rtl/omp_seq_pipe.sv
rtl/omp_seq_shape.sv
rtl/omp_seq_support.sv
rtl/omp_top.sv
