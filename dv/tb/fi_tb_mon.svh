class fi_beat;
  bit [63:0] data;
  bit [31:0] user;
  bit last;
  longint unsigned cycle;
endclass

class fi_record;
  bit [31:0] word[$];
  longint unsigned cycle;

  function int rtype();
    return word.size() ? int'(word[0][7:0]) : -1;
  endfunction

  function int nwords();
    return word.size() ? int'(word[0][11:8]) : 0;
  endfunction

  function int tag();
    return word.size() ? int'(word[0][15:12]) : 0;
  endfunction
endclass

typedef enum {
  STREAM_EQ,
  STREAM_PBCH,
  STREAM_MEAS
} stream_e;

// output monitor that also drives the stream's tready
class fi_stream_mon;
  vif_t     vif;
  stream_e  kind;
  fi_rng    rng;
  int       ready_pct        = 100;
  longint   hold_until       = 0;  // tready low until this cycle
  bit       hold             = 0;  // tready low while set
  fi_beat   beats       [$];
  fi_record records     [$];
  fi_record arrived     [$];  // every record in arrival order, kept when records are taken
  fi_record partial;
  longint   count            = 0;
  longint   stall_cycles     = 0;

  function new(vif_t vif, stream_e kind, longint unsigned seed);
    this.vif = vif;
    this.kind = kind;
    rng = new(seed);
    partial = new;
  endfunction

  function void clear();
    beats.delete();
    records.delete();
    arrived.delete();
    partial = new;
  endfunction

  task automatic run();
    bit ready = 0;
    forever begin
      bit valid;
      fi_beat b;
      @(posedge vif.aclk);
      case (kind)
        STREAM_EQ: valid = vif.eq_tvalid;
        STREAM_PBCH: valid = vif.pbch_tvalid;
        default: valid = vif.meas_tvalid;
      endcase
      // the block must not offer a beat at an edge in reset, and one taken there is lost
      if (!vif.aresetn) begin
        if (valid && ready) fi_log::error({port(), " beat taken at an edge in reset"});
        valid = 0;
      end
      if (valid && !ready) stall_cycles++;
      if (valid && ready) begin
        b = new;
        b.cycle = vif.cycle;
        case (kind)
          STREAM_EQ: begin
            b.data = vif.eq_tdata;
            b.user = vif.eq_tuser;
            b.last = vif.eq_tlast;
          end
          STREAM_PBCH: begin
            b.data = vif.pbch_tdata;
            b.user = vif.pbch_tuser;
            b.last = vif.pbch_tlast;
          end
          default: begin
            b.data = {32'd0, vif.meas_tdata};
            b.user = 0;
            b.last = vif.meas_tlast;
          end
        endcase
        count++;
        if (kind == STREAM_MEAS) take_word(b);
        else beats.push_back(b);
      end
      ready = !hold && longint'(vif.cycle) + 1 >= hold_until && rng.chance(ready_pct);
      case (kind)
        STREAM_EQ: vif.eq_tready <= ready;
        STREAM_PBCH: vif.pbch_tready <= ready;
        default: vif.meas_tready <= ready;
      endcase
    end
  endtask

  function string port();
    case (kind)
      STREAM_EQ: return "m_eq";
      STREAM_PBCH: return "m_pbch";
      default: return "m_meas";
    endcase
  endfunction

  function void take_word(fi_beat b);
    if (partial.word.size() == 0) partial.cycle = b.cycle;
    partial.word.push_back(b.data[31:0]);
    if (b.last) begin
      fi_log::check(partial.nwords() == partial.word.size(), $sformatf(
                    "m_meas record type %02h says %0d words, carried %0d",
                    partial.rtype(),
                    partial.nwords(),
                    partial.word.size()
                    ));
      records.push_back(partial);
      arrived.push_back(partial);
      partial = new;
    end else if (partial.word.size() >= 8) begin
      fi_log::error("m_meas record longer than eight words without tlast");
      records.push_back(partial);
      arrived.push_back(partial);
      partial = new;
    end
  endfunction
endclass
