// firmware sequences over the register map
class fi_fw;
  fi_env env;
  fi_axil axil;
  bit [31:0] staged[24];
  bit staged_valid[24];

  function new(fi_env env);
    this.env = env;
    axil = env.axil;
    forget_staging();
  endfunction

  // the staging area is cleared by reset
  function void forget_staging();
    foreach (staged[i]) begin
      staged[i] = 0;
      staged_valid[i] = 1;
    end
  endfunction

  task automatic rd(bit [15:0] addr, output bit [31:0] data);
    axil.rd(addr, data);
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data);
    axil.wr(addr, data);
  endtask

  // write only the words that differ from the staging area
  task automatic stage(fi_desc d);
    for (int n = 0; n < 24; n++) begin
      bit [31:0] w = d.word(n);
      if (!staged_valid[n] || staged[n] != w) begin
        axil.wr(16'(R_DESC0 + 4 * n), w);
        staged[n] = w;
        staged_valid[n] = 1;
      end
    end
  endtask

  task automatic commit(fi_desc d, output bit [1:0] resp, output int tag, output int cause);
    bit [31:0] v;
    stage(d);
    axil.write(R_COMMIT, 32'd0, resp);
    axil.rd(R_COMMIT, v);
    tag   = int'(v[3:0]);
    cause = int'(v[20:16]);
  endtask

  task automatic flush();
    bit [1:0] resp;
    bit [31:0] v;
    int n = 0;
    axil.write(R_CTRL, 32'd1, resp);
    fi_log::check(resp == RESP_OKAY, "flush write refused");
    // a read can slip in before flush rises, later ones wait for its end
    do begin
      axil.rd(R_STATE, v);
      n++;
    end while (v[0] && n < 4);
    fi_log::check(!v[0], "STATE.FLUSHING still set after the flush");
  endtask

  function bit [31:0] numer(int scs, int fft_log2, int n_prb);
    return {7'd0, 9'(n_prb), 8'd0, 4'(fft_log2), 3'd0, 1'(scs)};
  endfunction

  task automatic arm(output bit [1:0] resp);
    axil.write(R_SH_ARM, 32'd1, resp);
  endtask

  task automatic clear_status();
    axil.wr(R_EVT_STATUS, 32'hffffffff);
    axil.wr(R_ERR_STATUS, 32'hffffffff);
  endtask
endclass

// m_meas records that belong to fi_ctrl
class fi_rec_check;
  static function bit is_job(fi_record r, int tag, int jtype, int outcome);
    return r.rtype() == `FI_REC_JOB && r.word.size() == 3 && r.tag() == tag &&
        int'(r.word[0][18:16]) == jtype && int'(r.word[0][23:20]) == outcome;
  endfunction

  static function bit is_error(fi_record r, int code);
    return r.rtype() == `FI_REC_ERROR && r.word.size() == 2 && int'(r.word[0][23:16]) == code;
  endfunction

  // take the records of one type out of a monitor, in arrival order
  static function void take(fi_stream_mon m, int rtype, ref fi_record out[$]);
    fi_record keep[$];
    foreach (m.records[i]) begin
      if (m.records[i].rtype() == rtype) out.push_back(m.records[i]);
      else keep.push_back(m.records[i]);
    end
    m.records = keep;
  endfunction
endclass
