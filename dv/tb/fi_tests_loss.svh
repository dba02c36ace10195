// a sweep point of the implementation loss, from a case folder of the double model
class fi_test_loss extends fi_test_pdsch;
  string case_dir;
  string beats_path;
  int case_len = -1;

  function new(vif_t vif, string name);
    super.new(vif, name);
    if (!$value$plusargs("case=%s", case_dir)) fi_log::error("no +case folder");
    if (!$value$plusargs("beats=%s", beats_path)) fi_log::error("no +beats file");
    backoff = 0;
    carrier_step = 0;
    loop_en = 0;
    nco_word = 0;
    ready_pct = 100;
    if (case_dir != "") read_case();
  endfunction

  function void read_case();
    int fd;
    int got;
    bit [31:0] w[24];
    case_len = fi_wave_load(case_dir);
    if (case_len <= 0) begin
      fi_log::error($sformatf("case folder %s cannot be loaded", case_dir));
      return;
    end
    log2 = fi_wave_info(0);
    scs = fi_wave_info(1);
    n_prb = fi_wave_info(2);
    nslots = fi_wave_info(3);
    lead = fi_wave_info(4);

    // descriptors, one job a line, committed in file order
    fd = $fopen({case_dir, "/descriptors.txt"}, "r");
    if (fd == 0) begin
      fi_log::error("descriptors.txt cannot be opened");
      return;
    end
    forever begin
      fi_desc d;
      if ($fscanf(fd, "%h", w[0]) != 1) break;
      got = 1;
      for (int n = 1; n < 24; n++) if ($fscanf(fd, "%h", w[n]) == 1) got++;
      if (got != 24) begin
        fi_log::error($sformatf("descriptor line %0d of %0d words", jobs.size(), got));
        break;
      end
      d = new;
      d.from_words(w);
      jobs.push_back(d);
      qm.push_back(6);
    end
    $fclose(fd);
    if (jobs.size() == 0) fi_log::error("no job in descriptors.txt");

    // coefficient window writes
    fd = $fopen({case_dir, "/coef.txt"}, "r");
    if (fd == 0) begin
      fi_log::error("coef.txt cannot be opened");
      return;
    end
    forever begin
      int addr;
      int data;
      got = $fscanf(fd, "%h %h", addr, data);
      if (got != 2) break;
      coef_addr.push_back(addr);
      coef_data.push_back(data);
    end
    if (!$feof(fd)) fi_log::error($sformatf("coef.txt: line %0d malformed", coef_addr.size() + 1));
    $fclose(fd);
    fi_log::info($sformatf(
                 "case %s: %0d samples, N=%0d, %0d PRBs, %0d jobs, %0d coefficient writes",
                 case_dir,
                 case_len,
                 1 << log2,
                 n_prb,
                 jobs.size(),
                 coef_addr.size()
                 ));
  endfunction

  virtual function void build_wave(output int len);
    len = case_len;
  endfunction

  task run();
    if (case_len <= 0) return;
    super.run();
    dump_beats();
  endtask

  // the block's m_eq beats in the dump format of compare-eq
  function void dump_beats();
    int fd = $fopen(beats_path, "w");
    if (fd == 0) begin
      fi_log::error($sformatf("%s cannot be written", beats_path));
      return;
    end
    foreach (acc_tags[j]) $fdisplay(fd, "job %0d %0d", j, acc_tags[j]);
    foreach (env.eq.beats[i])
      $fdisplay(fd, "%016h %08h %0d", env.eq.beats[i].data, env.eq.beats[i].user,
                env.eq.beats[i].last);
    $fclose(fd);
    fi_log::check(env.eq.beats.size() > 0, "no m_eq beat to measure");
  endfunction
endclass
