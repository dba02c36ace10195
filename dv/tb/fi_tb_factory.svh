`define FI_TEST_CASE(cls, label) \
  if (name == label) begin \
    cls t = new(vif, name); \
    return t; \
  end

class fi_test_factory;
  static function fi_test create(string name, vif_t vif);
    `FI_TEST_CASE(fi_test_port_idle, "port_idle")
    `FI_TEST_CASE(fi_test_rx_pace, "rx_pace")
    `FI_TEST_CASE(fi_test_reset_traffic, "reset_traffic")
    `FI_TEST_CASE(fi_test_reg_reset, "reg_reset")
    `FI_TEST_CASE(fi_test_reg_rw, "reg_rw")
    `FI_TEST_CASE(fi_test_reg_status, "reg_status")
    `FI_TEST_CASE(fi_test_reg_first_access, "reg_first_access")
    `FI_TEST_CASE(fi_test_reg_arm, "reg_arm")
    `FI_TEST_CASE(fi_test_reg_commit, "reg_commit")
    `FI_TEST_CASE(fi_test_commit_fuzz, "commit_fuzz")
    `FI_TEST_CASE(fi_test_reg_hold, "reg_hold")
    `FI_TEST_CASE(fi_test_ingress_nco, "ingress_nco")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_r1")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_r2_irc")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_r3_zf")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_r4_pair")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_r4_perre")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_double")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_time")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_carrier")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_15k")
    `FI_TEST_CASE(fi_test_pdsch, "pdcch")
    `FI_TEST_CASE(fi_test_pdsch, "ssb_lmax4")
    `FI_TEST_CASE(fi_test_pdsch, "ssb_lmax8_hf1")
    `FI_TEST_CASE(fi_test_pdsch, "ssb_known")
    `FI_TEST_CASE(fi_test_pdsch, "loops_cfo")
    `FI_TEST_CASE(fi_test_pdsch, "loops_timing")
    `FI_TEST_CASE(fi_test_pdsch, "cfo_half")
    `FI_TEST_CASE(fi_test_pdsch, "loops_carrier")
    `FI_TEST_CASE(fi_test_fusion, "loops_fusion")
    `FI_TEST_CASE(fi_test_fusion, "loops_fading")
    `FI_TEST_CASE(fi_test_fusion, "loops_step_trs")
    `FI_TEST_CASE(fi_test_fusion, "loops_replace")
    `FI_TEST_CASE(fi_test_acq, "acq_ssb")
    `FI_TEST_CASE(fi_test_acq_pdsch, "acq_pdsch")
    `FI_TEST_CASE(fi_test_gate_smoke, "gate_smoke")
    `FI_TEST_CASE(fi_test_hold_late, "hold_late")
    `FI_TEST_CASE(fi_test_commit_race, "commit_race")
    `FI_TEST_CASE(fi_test_flush_holdoff, "flush_holdoff")
    `FI_TEST_CASE(fi_test_page_overflow, "page_overflow")
    `FI_TEST_CASE(fi_test_numerology, "numerology_change")
    `FI_TEST_CASE(fi_test_arm_boundary, "arm_boundary")
    `FI_TEST_CASE(fi_test_reset_jobs, "reset_jobs")
    `FI_TEST_CASE(fi_test_pdsch, "rank_deficient_mmse")
    `FI_TEST_CASE(fi_test_pdsch, "rank_deficient_zf")
    `FI_TEST_CASE(fi_test_pdsch, "deadlock_wiener")
    `FI_TEST_CASE(fi_test_pdsch, "deadlock_two")
    `FI_TEST_CASE(fi_test_pdsch, "clip_burst")
    `FI_TEST_CASE(fi_test_pdsch, "clip_late")
    `FI_TEST_CASE(fi_test_clip_backoff, "clip_stall_a")
    `FI_TEST_CASE(fi_test_clip_backoff, "clip_stall_b")
    `FI_TEST_CASE(fi_test_clip_backoff, "clip_stall_c")
    `FI_TEST_CASE(fi_test_clip_backoff, "clip_ready_a")
    `FI_TEST_CASE(fi_test_clip_backoff, "clip_ready_b")
    `FI_TEST_CASE(fi_test_pdsch, "sib1_coreset0")
    `FI_TEST_CASE(fi_test_pdsch, "pdcch_noise")
    `FI_TEST_CASE(fi_test_pdsch, "throughput_4096")
    `FI_TEST_CASE(fi_test_pdsch, "latency_dmrs3")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_2048")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_4096")
    `FI_TEST_CASE(fi_test_slip_dmrs, "slip_dmrs")
    `FI_TEST_CASE(fi_test_commit_dataroom, "commit_dataroom")
    `FI_TEST_CASE(fi_test_pdsch, "front_cfo")
    `FI_TEST_CASE(fi_test_pdsch, "front_timing")
    `FI_TEST_CASE(fi_test_pdsch, "front_carrier")
    `FI_TEST_CASE(fi_test_flush_front, "flush_front")
    `FI_TEST_CASE(fi_test_flush_at, "flush_page")
    `FI_TEST_CASE(fi_test_flush_at, "flush_boundary")
    `FI_TEST_CASE(fi_test_flush_at, "flush_slip")
    `FI_TEST_CASE(fi_test_flush_clip, "flush_clip")
    `FI_TEST_CASE(fi_test_replace_jobs, "replace_jobs")
    `FI_TEST_CASE(fi_test_epoch, "epoch_wrap")
    `FI_TEST_CASE(fi_test_epoch, "epoch_pending_flush")
    `FI_TEST_CASE(fi_test_place, "place_cp_cr9")
    `FI_TEST_CASE(fi_test_place, "place_random")
    `FI_TEST_CASE(fi_test_place, "place_past")
    `FI_TEST_CASE(fi_test_place, "place_correct")
    `FI_TEST_CASE(fi_test_lane_skew, "lane_skew")
    `FI_TEST_CASE(fi_test_lane_error, "lane_error")
    `FI_TEST_CASE(fi_test_meas_drop, "meas_drop")
    `FI_TEST_CASE(fi_test_meas_hold, "meas_hold")
    `FI_TEST_CASE(fi_test_meas_hold, "meas_trickle")
    `FI_TEST_CASE(fi_test_pdsch, "trs_meas")
    `FI_TEST_CASE(fi_test_pdsch, "pdsch_custom")
    `FI_TEST_CASE(fi_test_commit_random, "commit_random")
    `FI_TEST_CASE(fi_test_status_cover, "status_cover")
    `FI_TEST_CASE(fi_test_flush_streaming, "flush_streaming")
    `FI_TEST_CASE(fi_test_reset_queued, "reset_queued")
    `FI_TEST_CASE(fi_test_pbch_holdoff, "pbch_holdoff")
    `FI_TEST_CASE(fi_test_kernel_one_prb, "kernel_one_prb")
    `FI_TEST_CASE(fi_test_bundle_carrier, "bundle_carrier")
    `FI_TEST_CASE(fi_test_reset_edge, "reset_edge_ports")
    `FI_TEST_CASE(fi_test_reset_edge, "reset_edge_one")
    `FI_TEST_CASE(fi_test_spread, "spread_flat_a")
    `FI_TEST_CASE(fi_test_spread, "spread_flat_b")
    `FI_TEST_CASE(fi_test_spread, "spread_flat_c")
    `FI_TEST_CASE(fi_test_spread, "spread_flat_d")
    `FI_TEST_CASE(fi_test_doppler_exp, "doppler_exp_a")
    `FI_TEST_CASE(fi_test_doppler_exp, "doppler_exp_b")
    `FI_TEST_CASE(fi_test_doppler_exp, "doppler_exp_c")
    `FI_TEST_CASE(fi_test_doppler_exp, "doppler_exp_d")
    `FI_TEST_CASE(fi_test_record_order, "record_order_r1")
    `FI_TEST_CASE(fi_test_record_order, "record_order_r2")
    `FI_TEST_CASE(fi_test_record_order, "record_order_r3")
    `FI_TEST_CASE(fi_test_record_order, "record_order_r4")
    if (name.len() > 5 && name.substr(0, 4) == "loss_") begin
      fi_test_loss t = new(vif, name);
      return t;
    end
    if (name.len() > 10 && name.substr(0, 9) == "place_seq_") begin
      fi_test_place_seq t = new(vif, name);
      return t;
    end
    if (name.len() > 16 && name.substr(0, 15) == "eq_holdoff_drop_") begin
      fi_test_eq_holdoff_drop t = new(vif, name);
      return t;
    end
    if (name.len() > 7 && name.substr(0, 6) == "random_") begin
      fi_test_random t = new(vif, name);
      return t;
    end
    return null;
  endfunction
endclass
