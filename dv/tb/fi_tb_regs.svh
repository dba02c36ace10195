// register map as the register section of the interface specification gives it
localparam bit [15:0] R_ID = 16'h0000;
localparam bit [15:0] R_VERSION = 16'h0004;
localparam bit [15:0] R_CAPS = 16'h0008;
localparam bit [15:0] R_CTRL = 16'h0010;
localparam bit [15:0] R_STATE = 16'h0014;
localparam bit [15:0] R_EVT_STATUS = 16'h0020;
localparam bit [15:0] R_ERR_STATUS = 16'h0024;
localparam bit [15:0] R_EVT_ENABLE = 16'h0028;
localparam bit [15:0] R_ERR_ENABLE = 16'h002C;
localparam bit [15:0] R_CNT_MEAS_DROP = 16'h0040;
localparam bit [15:0] R_CNT_PAGE_DROP = 16'h0044;
localparam bit [15:0] R_CNT_REFUSED = 16'h0048;
localparam bit [15:0] R_CNT_LANE_ERR = 16'h004C;
localparam bit [15:0] R_CNT_RETIRED = 16'h0050;
localparam bit [15:0] R_SLIP_COUNT = 16'h0054;
localparam bit [15:0] R_NCO_PHASE = 16'h0058;
localparam bit [15:0] R_MEAS_LIMIT = 16'h0060;
localparam bit [15:0] R_SH_NUMER = 16'h0100;
localparam bit [15:0] R_SH_BACKOFF = 16'h0104;
localparam bit [15:0] R_SH_LOOP_GAIN = 16'h0108;
localparam bit [15:0] R_SH_LOOP_EN = 16'h010C;
localparam bit [15:0] R_SH_CARRIER_STEP = 16'h0110;
localparam bit [15:0] R_SH_CPML = 16'h0114;
localparam bit [15:0] R_SH_INGRESS = 16'h0118;
localparam bit [15:0] R_SH_SSB_MIX = 16'h011C;
localparam bit [15:0] R_SH_ARM = 16'h0120;
localparam bit [15:0] R_ACT_NUMER = 16'h0140;
localparam bit [15:0] R_PLACE_INDEX = 16'h0180;
localparam bit [15:0] R_PLACE_POS = 16'h0184;
localparam bit [15:0] R_PLACE_CMD = 16'h0188;
localparam bit [15:0] R_RENUM = 16'h018C;
localparam bit [15:0] R_NCO_LOAD = 16'h0190;
localparam bit [15:0] R_TL_POS = 16'h0194;
localparam bit [15:0] R_SV_INDEX = 16'h0198;
localparam bit [15:0] R_SRCH_WINDOW = 16'h01C0;
localparam bit [15:0] R_SRCH_STATUS = 16'h01C4;
localparam bit [15:0] R_PEAK0_LO = 16'h0200;
localparam bit [15:0] R_EST_POS = 16'h0240;
localparam bit [15:0] R_EST_TIMING = 16'h0244;
localparam bit [15:0] R_EST_METRIC = 16'h0248;
localparam bit [15:0] R_CPML_SCO = 16'h024C;
localparam bit [15:0] R_CPML_ACQ_CFG = 16'h0250;
localparam bit [15:0] R_CPML_ACQ_COUNT = 16'h0254;
localparam bit [15:0] R_PWR0 = 16'h0280;
localparam bit [15:0] R_CLIP0 = 16'h0290;
localparam bit [15:0] R_AFC_WORD = 16'h02A0;
localparam bit [15:0] R_TIM_ERR = 16'h02A4;
localparam bit [15:0] R_PIL_CFO = 16'h02A8;
localparam bit [15:0] R_FPT_TIMING = 16'h02AC;
localparam bit [15:0] R_DESC0 = 16'h0400;
localparam bit [15:0] R_COMMIT = 16'h0480;
localparam bit [15:0] R_QUEUE = 16'h0484;
localparam bit [15:0] R_JOB_STATE = 16'h0488;
localparam bit [15:0] R_HOLD_RELEASE = 16'h048C;
localparam bit [15:0] R_RESOURCES = 16'h0490;
localparam bit [15:0] R_PAGE_FREE = 16'h0494;
localparam bit [15:0] R_COEF0 = 16'h4000;

localparam bit [1:0] RESP_OKAY = 2'b00;
localparam bit [1:0] RESP_SLVERR = 2'b10;

// status bits
localparam int EVT_SRCH_DONE = 0;
localparam int EVT_BOUNDARY = 1;
localparam int EVT_SHADOW_APPLIED = 2;
localparam int EVT_JOB_END = 3;
localparam int EVT_FLUSH_DONE = 4;
localparam int EVT_TL_STARTED = 5;
localparam int EVT_TL_STOPPED = 6;
localparam int EVT_PWR = 7;
localparam int EVT_EST = 8;
localparam int EVT_PILOT = 9;
localparam int ERR_COMMIT_BAD = 0;
localparam int ERR_COMMIT_LATE = 1;
localparam int ERR_COMMIT_FULL = 2;
localparam int ERR_ARM_BAD = 3;
localparam int ERR_PAGE_DROP = 4;
localparam int ERR_MEAS_DROP = 5;
localparam int ERR_LANE = 6;
localparam int ERR_JOB_FAILED = 7;
localparam int ERR_JOB_RETIRED = 8;
localparam int ERR_BUS = 9;
localparam int ERR_CMD = 10;
localparam int ERR_PLACE_PAST = 11;

// commit refusal causes
localparam int CAUSE_NONE = 0;
localparam int CAUSE_FULL = 1;
localparam int CAUSE_TYPE = 2;
localparam int CAUSE_SYMBOLS = 3;
localparam int CAUSE_PATTERN = 4;
localparam int CAUSE_PORTS = 5;
localparam int CAUSE_PRB = 6;
localparam int CAUSE_BUNDLE = 7;
localparam int CAUSE_MODE = 8;
localparam int CAUSE_SCALE = 9;
localparam int CAUSE_SSB = 10;
localparam int CAUSE_LATE = 11;

// job outcomes
localparam int OUT_DONE = 0;
localparam int OUT_LATE = 1;
localparam int OUT_UNFIT = 2;
localparam int OUT_FLUSHED = 3;
localparam int OUT_FAILED = 4;

// error record codes
localparam int ERRREC_PAGE_DROP = 1;
localparam int ERRREC_COMMIT = 2;
localparam int ERRREC_LANE = 3;
localparam int ERRREC_ARM = 4;
localparam int ERRREC_BUS = 5;

localparam bit [31:0] CAPS_VALUE = {8'd24, 2'd0, 3'd4, 3'd4, 3'd6, 5'd16, 8'd18};
localparam bit [31:0] SH_NUMER_RESET = {7'd0, 9'd273, 8'd0, 4'd12, 3'd0, 1'b1};
localparam bit [31:0] SH_CPML_RESET = {16'hE666, 10'd0, 6'd8};
localparam bit [31:0] SH_INGRESS_RESET = {11'd0, 5'd10, 16'd0};

// named bits of descriptor word n over every job type, the rest is written as zero
function automatic bit [31:0] desc_named_bits(int n);
  case (n)
    0: return 32'hffff0007;
    1: return 32'h3fff3fff;
    2: return 32'h01ffffff;
    3: return 32'h00ffff07;
    4: return 32'h001fffff;
    5: return 32'h1fff00ff;
    6: return 32'h00000f77;
    7, 20, 21, 22, 23: return 32'h0;
    default: return 32'h7fffffff;
  endcase
endfunction

// one register with its documented reset value and the bits a write keeps
class fi_reg_def;
  string name;
  bit [15:0] addr;
  bit [31:0] reset;
  bit [31:0] rw_mask;  // bits that read back what was written
  bit mapped;

  function new(string name, bit [15:0] addr, bit [31:0] reset, bit [31:0] rw_mask);
    this.name = name;
    this.addr = addr;
    this.reset = reset;
    this.rw_mask = rw_mask;
    mapped = 1;
  endfunction
endclass

class fi_reg_map;
  static fi_reg_def regs[$];

  static function void add(string name, bit [15:0] addr, bit [31:0] reset, bit [31:0] rw_mask);
    fi_reg_def r = new(name, addr, reset, rw_mask);
    regs.push_back(r);
  endfunction

  // registers whose value after reset is fixed without any traffic
  static function void build();
    if (regs.size() != 0) return;
    add("ID", R_ID, 32'h46495258, 0);
    add("VERSION", R_VERSION, 32'h00010000, 0);
    add("CAPS", R_CAPS, CAPS_VALUE, 0);
    add("CTRL", R_CTRL, 0, 0);
    add("STATE", R_STATE, {3'd0, 5'd18, 5'd0, 3'd6, 3'd0, 5'd0, 2'd0, 2'b11, 4'd0}, 0);
    add("EVT_STATUS", R_EVT_STATUS, 0, 0);
    add("ERR_STATUS", R_ERR_STATUS, 0, 0);
    add("EVT_ENABLE", R_EVT_ENABLE, 0, 32'h000007ff);
    add("ERR_ENABLE", R_ERR_ENABLE, 0, 32'h00000fff);
    add("CNT_MEAS_DROP", R_CNT_MEAS_DROP, 0, 0);
    add("CNT_PAGE_DROP", R_CNT_PAGE_DROP, 0, 0);
    add("CNT_REFUSED", R_CNT_REFUSED, 0, 0);
    add("CNT_LANE_ERR", R_CNT_LANE_ERR, 0, 0);
    add("CNT_RETIRED", R_CNT_RETIRED, 0, 0);
    add("SLIP_COUNT", R_SLIP_COUNT, 0, 0);
    add("NCO_PHASE", R_NCO_PHASE, 0, 0);
    add("MEAS_LIMIT", R_MEAS_LIMIT, 32'd4096, 32'h0000ffff);
    add("SH_NUMER", R_SH_NUMER, SH_NUMER_RESET, 32'h01ff00f1);
    add("SH_BACKOFF", R_SH_BACKOFF, 0, 32'h000000ff);
    add("SH_LOOP_GAIN", R_SH_LOOP_GAIN, 0, 32'hffffffff);
    add("SH_LOOP_EN", R_SH_LOOP_EN, 0, 32'h00000003);
    add("SH_CARRIER_STEP", R_SH_CARRIER_STEP, 0, 32'hffffffff);
    add("SH_CPML", R_SH_CPML, SH_CPML_RESET, 32'hffff003f);
    add("SH_INGRESS", R_SH_INGRESS, SH_INGRESS_RESET, 32'h001f0fff);
    add("SH_SSB_MIX", R_SH_SSB_MIX, 0, 32'hffffffff);
    add("SH_ARM", R_SH_ARM, 0, 0);
    add("ACT_NUMER", 16'h0140, SH_NUMER_RESET, 0);
    add("ACT_BACKOFF", 16'h0144, 0, 0);
    add("ACT_LOOP_GAIN", 16'h0148, 0, 0);
    add("ACT_LOOP_EN", 16'h014C, 0, 0);
    add("ACT_CARRIER_STEP", 16'h0150, 0, 0);
    add("ACT_CPML", 16'h0154, SH_CPML_RESET, 0);
    add("ACT_INGRESS", 16'h0158, SH_INGRESS_RESET, 0);
    add("ACT_SSB_MIX", 16'h015C, 0, 0);
    add("PLACE_INDEX", R_PLACE_INDEX, 0, 32'hffffffff);
    add("PLACE_POS", R_PLACE_POS, 0, 32'hffff000f);
    add("PLACE_CMD", R_PLACE_CMD, 0, 0);
    add("RENUM", R_RENUM, 0, 0);
    add("NCO_LOAD", R_NCO_LOAD, 0, 0);
    add("TL_POS", R_TL_POS, 0, 0);
    add("SV_INDEX", R_SV_INDEX, 0, 0);
    add("SRCH_WINDOW", R_SRCH_WINDOW, 0, 32'h00ffffff);
    add("SRCH_STATUS", R_SRCH_STATUS, 0, 0);
    for (int n = 0; n < 8; n++) begin
      add($sformatf("PEAK%0d_LO", n), 16'(R_PEAK0_LO + 8 * n), 0, 0);
      add($sformatf("PEAK%0d_HI", n), 16'(R_PEAK0_LO + 8 * n + 4), 0, 0);
    end
    add("EST_POS", R_EST_POS, 0, 0);
    add("EST_TIMING", R_EST_TIMING, 0, 0);
    add("EST_METRIC", R_EST_METRIC, 0, 0);
    add("CPML_SCO", R_CPML_SCO, 0, 0);
    add("CPML_ACQ_CFG", R_CPML_ACQ_CFG, 32'd4, 32'h0000000f);
    add("CPML_ACQ_COUNT", 16'h0254, 0, 0);
    add("CPML_ACQ_RE", 16'h0258, 0, 0);
    add("CPML_ACQ_IM", 16'h025C, 0, 0);
    add("CPML_ACQ_ENERGY", 16'h0260, 0, 0);
    for (int n = 0; n < 4; n++) begin
      add($sformatf("PWR%0d", n), 16'(R_PWR0 + 4 * n), 0, 0);
      add($sformatf("CLIP%0d", n), 16'(R_CLIP0 + 4 * n), 0, 0);
    end
    add("AFC_WORD", R_AFC_WORD, 0, 0);
    add("TIM_ERR", R_TIM_ERR, 0, 0);
    add("PIL_CFO", R_PIL_CFO, 0, 0);
    add("FPT_TIMING", R_FPT_TIMING, 0, 0);
    for (int n = 0; n < 24; n++)
    add($sformatf("DESC%0d", n), 16'(R_DESC0 + 4 * n), 0, desc_named_bits(n));
    add("COMMIT", R_COMMIT, 0, 0);
    add("QUEUE", R_QUEUE, 0, 0);
    add("JOB_STATE", R_JOB_STATE, 0, 0);
    add("HOLD_RELEASE", R_HOLD_RELEASE, 0, 0);
    add("RESOURCES", R_RESOURCES, 0, 0);
    add("PAGE_FREE", R_PAGE_FREE, 32'h0003ffff, 0);
  endfunction

  static function bit is_mapped(bit [15:0] addr);
    build();
    if (addr >= R_COEF0) return 1;
    foreach (regs[i]) if (regs[i].addr == {addr[15:2], 2'b00}) return 1;
    return 0;
  endfunction
endclass
