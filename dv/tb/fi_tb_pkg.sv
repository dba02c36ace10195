package fi_tb_pkg;
  typedef virtual fi_tb_if vif_t;

  import "DPI-C" function void fi_wave_clear();
  import "DPI-C" function void fi_wave_num(
    int fft_log2,
    int scs,
    int n_prb,
    int nslots,
    int slot0
  );
  import "DPI-C" function void fi_wave_chan(
    int  fading,
    int  rx,
    int  tx,
    real delay_spread_ns,
    real doppler_hz,
    real snr_db,
    real cfo_hz,
    real sco_ppm,
    real delay,
    real level_db,
    int  carrier_step,
    int  lead,
    int  seed
  );
  import "DPI-C" function void fi_wave_clip(
    int  start,
    int  len,
    real gain_db
  );
  import "DPI-C" function void fi_wave_full_scale(
    int start,
    int len
  );
  import "DPI-C" function void fi_wave_null_col(int col);
  import "DPI-C" function void fi_wave_step(
    int  at,
    real cfo_hz,
    real delay
  );
  import "DPI-C" function void fi_wave_ssb(
    int slot,
    int first_sym,
    int sc0,
    int n_id1,
    int n_id2,
    int i_ssb,
    int n_hf,
    int l_max,
    int seed
  );
  import "DPI-C" function int fi_wave_occ(
    int  type_code,
    int  slot,
    int  rs_mask,
    int  data_mask,
    int  pair,
    int  spacing,
    int  offset,
    int  gstep,
    int  ngroup,
    int  dbl,
    int  fcc,
    int  nodata,
    int  rank,
    int  lmap,
    int  prb_start,
    int  prb_count,
    int  ref_prb,
    real dmrs_amp,
    int  qm,
    int  seed
  );
  import "DPI-C" function void fi_wave_cinit(
    int occ,
    int sym,
    int group,
    int c_init
  );
  import "DPI-C" function int fi_wave_build();
  import "DPI-C" function int fi_wave_sample(
    int ant,
    int n
  );
  import "DPI-C" function int fi_wave_slot_start(int slot);
  import "DPI-C" function int fi_wave_load(string folder);
  import "DPI-C" function int fi_wave_info(int what);
  import "DPI-C" function int fi_wave_nclip();
  import "DPI-C" function void fm_ingress_reset(int log2win);
  import "DPI-C" function void fm_ingress_nco(int word);
  import "DPI-C" function void fm_ingress_nco_at(
    int index,
    int word
  );
  import "DPI-C" function void fm_ingress_slip_at(
    int index,
    int insert
  );
  import "DPI-C" function void fm_ingress_window(int log2win);
  import "DPI-C" function void fm_ingress_run(int count);
  import "DPI-C" function int fm_ingress_get(
    int what,
    int ant
  );
  import "DPI-C" function void fm_top_reset();
  import "DPI-C" function void fm_top_config(
    int scs,
    int log2,
    int n_prb,
    int backoff,
    int carrier_step,
    int nco_word,
    int log2win
  );
  import "DPI-C" function void fm_top_place(
    int index,
    int sym,
    int slot
  );
  import "DPI-C" function void fm_top_desc(
    int n,
    int value
  );
  import "DPI-C" function void fm_top_commit(int tag);
  import "DPI-C" function void fm_top_coef(
    int addr,
    int data
  );
  import "DPI-C" function void fm_top_run(int vectors);
  import "DPI-C" function int fm_top_npackets();
  import "DPI-C" function int fm_top_packet(int k);
  import "DPI-C" function void fm_top_beat(
    int k,
    int b,
    output longint data,
    output int user,
    output int last
  );
  import "DPI-C" function int fm_top_npages();
  import "DPI-C" function void fm_top_loops(
    int loop_en,
    int afc_gain,
    int tim_gain,
    int cpml_win,
    int gate
  );
  import "DPI-C" function int fm_top_reg(int what);
  import "DPI-C" function void fm_top_search(
    int start_vectors,
    int window,
    int mix
  );
  import "DPI-C" function int fm_top_peak(
    int rank,
    int half
  );
  import "DPI-C" function void fm_top_fw_at(
    int vectors,
    int load_nco
  );
  import "DPI-C" function void fm_top_flush_at(int vectors);
  import "DPI-C" function void fm_top_flush_quiet(
    int first,
    int restart
  );
  import "DPI-C" function void fm_top_base_word_at(int vectors);
  import "DPI-C" function void fm_top_place_at(
    int vectors,
    int index,
    int sym,
    int slot
  );
  import "DPI-C" function void fm_top_pause_at(int vectors);
  import "DPI-C" function void fm_top_stop_at(int vectors);
  import "DPI-C" function void fm_top_arm_at(
    int vectors,
    int log2
  );
  import "DPI-C" function void fm_top_take_at(
    int vectors,
    int eq_beats
  );
  import "DPI-C" function void fm_top_read_at(
    int vectors,
    int eq_beats,
    int exact
  );
  import "DPI-C" function int fm_top_nreads();
  import "DPI-C" function int fm_top_tl_read(
    int k,
    int what
  );
  import "DPI-C" function int fm_top_early_takes();
  import "DPI-C" function int fm_top_late_takes();
  import "DPI-C" function int fm_top_untaken();
  import "DPI-C" function int fm_top_refused();
  import "DPI-C" function int fm_top_late(int what);
  import "DPI-C" function void fm_top_pace(int tenths);
  import "DPI-C" function void fm_top_flushed(int tag);
  import "DPI-C" function void fm_top_seen(
    int vectors,
    int kind
  );
  import "DPI-C" function int fm_top_npilots();
  import "DPI-C" function int fm_top_order_error();
  import "DPI-C" function int fm_top_ambiguous();
  import "DPI-C" function int fm_top_unordered();
  import "DPI-C" function int fm_top_stale_pages();
  import "DPI-C" function int fm_top_search_done();
  import "DPI-C" function int fm_top_stale(int gated);
  import "DPI-C" function int fm_top_npilot_errors();
  import "DPI-C" function int fm_top_pilot_error(
    int k,
    int what
  );
  import "DPI-C" function int fm_top_nevents();
  import "DPI-C" function int fm_top_event(
    int k,
    int what
  );
  import "DPI-C" function int fm_top_input_of(int index);
  import "DPI-C" function void fm_top_drop(
    int slot,
    int sym
  );
  import "DPI-C" function void fm_top_clip_thr(int thr);
  import "DPI-C" function void fm_top_cfg_at(
    int slot,
    int n_prb,
    int backoff,
    int carrier_step,
    int clip_thr
  );
  import "DPI-C" function void fm_top_numer_at(
    int slot,
    int scs,
    int log2
  );
  import "DPI-C" function int fm_top_nunfit();
  import "DPI-C" function int fm_top_unfit(int k);
  import "DPI-C" function int fm_top_entry_nv(
    int job,
    int est
  );
  import "DPI-C" function int fm_top_entry_info(
    int job,
    int est,
    int what
  );
  import "DPI-C" function int fm_top_nloops();
  import "DPI-C" function int fm_top_loops_word(
    int k,
    int w
  );
  import "DPI-C" function int fm_top_nest();
  import "DPI-C" function int fm_top_est(
    int k,
    int what
  );
  import "DPI-C" function int fm_top_eq_summary(
    int tag,
    int what
  );
  import "DPI-C" function int fm_top_job_summary(
    int k,
    int what
  );
  import "DPI-C" function int fm_top_rs_record(
    int k,
    int est,
    int w
  );
  import "DPI-C" function int fm_top_nest_of(int k);
  import "DPI-C" function int fm_top_slip_at(
    int slot,
    int sym
  );
  import "DPI-C" function int fm_top_nssb();
  import "DPI-C" function int fm_top_ssb_tag(int k);
  import "DPI-C" function void fm_top_pbch_beat(
    int k,
    int b,
    output longint data,
    output int user,
    output int last
  );
  import "DPI-C" function int fm_top_ssb_record(
    int k,
    int w
  );
  import "DPI-C" function int fi_wave_pdsch_cinit(
    int n_slot_sym,
    int l,
    int n_id,
    int n_scid,
    int lambda
  );

  `include "fi_tb_util.svh"
  `include "fi_tb_axil.svh"
  `include "fi_tb_rx.svh"
  `include "fi_tb_mon.svh"
  `include "fi_tb_regs.svh"
  `include "fi_tb_desc.svh"
  `include "fi_tb_cover.svh"
  `include "fi_tb_env.svh"
  `include "fi_tb_rand.svh"
  `include "fi_tb_fw.svh"
  `include "fi_tests_basic.svh"
  `include "fi_tests_reg.svh"
  `include "fi_tests_front.svh"
  `include "fi_tests_pdsch.svh"
  `include "fi_tests_clip.svh"
  `include "fi_tests_loss.svh"
  `include "fi_tests_dr.svh"
  `include "fi_tests_random.svh"
  `include "fi_tests_cover.svh"
  `include "fi_tests_epoch.svh"
  `include "fi_tests_place.svh"
  `include "fi_tests_place_seq.svh"
  `include "fi_tests_reset_edge.svh"
  `include "fi_tests_meas.svh"
  `include "fi_tb_factory.svh"
endpackage
