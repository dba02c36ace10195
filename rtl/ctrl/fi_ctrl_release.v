`include "fi_defs.vh"

module fi_ctrl_release (
    input wire flush,

    // job table
    input wire [                     `FI_NJOB-1:0] job_double,
    input wire [`FI_NJOB*`FI_MAX_RS*`FI_SYM_W-1:0] job_rs_sym_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_ssb_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_need_hold_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_started_bus,
    input wire [            `FI_NJOB*`FI_NSYM-1:0] job_dropped_bus,
    input wire [ `FI_NJOB*`FI_NSYM*`FI_PAGE_W-1:0] job_page_bus,

    // finished reads
    input wire                  ls_done_valid,
    input wire [ `FI_TAG_W-1:0] ls_done_tag,
    input wire [           1:0] ls_done_rsidx,
    input wire                  fail_found,
    input wire [ `FI_TAG_W-1:0] fail_tag,
    input wire [           1:0] fail_rsidx,
    input wire                  eq_done_take,
    input wire                  head_done_pvalid,
    input wire [`FI_PAGE_W-1:0] head_done_page,
    input wire                  ssb_done_valid,
    input wire [ `FI_TAG_W-1:0] ssb_done_tag,
    input wire                  lost_found,
    input wire [ `FI_TAG_W-1:0] lost_tag,
    input wire                  hold_release_valid,
    input wire [ `FI_TAG_W-1:0] hold_release_tag,

    // one bit per page and reader kind
    output reg [`FI_NPAGE-1:0] release_ls0,
    output reg [`FI_NPAGE-1:0] release_ls1,
    output reg [`FI_NPAGE-1:0] release_fail,
    output reg [`FI_NPAGE-1:0] release_eq,
    output reg [`FI_NPAGE-1:0] release_ssb,
    output reg [`FI_NPAGE-1:0] release_hold
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam NPAGE = `FI_NPAGE;
  localparam MAX_RS = `FI_MAX_RS;
  localparam SYM_W = `FI_SYM_W;
  localparam PAGE_W = `FI_PAGE_W;

  integer j;
  integer l;

  `include "fi_ctrl_functions.vh"

  function automatic [NPAGE-1:0] page_onehot;
    input [PAGE_W-1:0] page;
    begin
      page_onehot = {{(NPAGE - 1) {1'b0}}, 1'b1} << page;
    end
  endfunction

  // job table views
  reg [MAX_RS*SYM_W-1:0] job_rs_sym[0:NJOB-1];
  reg [NSYM-1:0] job_need_ssb[0:NJOB-1];
  reg [NSYM-1:0] job_need_hold[0:NJOB-1];
  reg [NSYM-1:0] job_started[0:NJOB-1];
  reg [NSYM-1:0] job_dropped[0:NJOB-1];
  reg [NSYM*PAGE_W-1:0] job_page[0:NJOB-1];

  always @(*) begin
    for (j = 0; j < NJOB; j = j + 1) begin
      job_rs_sym[j] = job_rs_sym_bus[MAX_RS*SYM_W*j+:MAX_RS*SYM_W];
      job_need_ssb[j] = job_need_ssb_bus[NSYM*j+:NSYM];
      job_need_hold[j] = job_need_hold_bus[NSYM*j+:NSYM];
      job_started[j] = job_started_bus[NSYM*j+:NSYM];
      job_dropped[j] = job_dropped_bus[NSYM*j+:NSYM];
      job_page[j] = job_page_bus[NSYM*PAGE_W*j+:NSYM*PAGE_W];
    end
  end

  reg [SYM_W-1:0] done_first;
  reg [SYM_W-1:0] done_second;
  reg [SYM_W-1:0] fail_first;
  reg [SYM_W-1:0] fail_second;

  always @(*) begin
    release_ls0  = {NPAGE{1'b0}};
    release_ls1  = {NPAGE{1'b0}};
    release_fail = {NPAGE{1'b0}};
    release_eq   = {NPAGE{1'b0}};
    release_ssb  = {NPAGE{1'b0}};
    release_hold = {NPAGE{1'b0}};

    // rs estimates, both pages of a pair
    done_first   = job_rs_sym[ls_done_tag][SYM_W*ls_done_rsidx+:SYM_W];
    done_second  = done_first + 1'b1;
    if (ls_done_valid && !flush) begin
      release_ls0 = page_onehot(page_of(job_page[ls_done_tag], done_first));
      if (job_double[ls_done_tag]) begin
        release_ls1 = page_onehot(page_of(job_page[ls_done_tag], done_second));
      end
    end

    // a failed pair gives back the page of its written half
    fail_first  = job_rs_sym[fail_tag][SYM_W*fail_rsidx+:SYM_W];
    fail_second = fail_first + 1'b1;
    if (fail_found && !flush && job_double[fail_tag]) begin
      if (!job_dropped[fail_tag][fail_first]) begin
        release_fail = page_onehot(page_of(job_page[fail_tag], fail_first));
      end else if (!job_dropped[fail_tag][fail_second]) begin
        release_fail = page_onehot(page_of(job_page[fail_tag], fail_second));
      end
    end

    if (eq_done_take && head_done_pvalid) begin
      release_eq = page_onehot(head_done_page);
    end

    // ssb jobs, done or lost, and hold references
    for (l = 0; l < NSYM; l = l + 1) begin
      if (ssb_done_valid && !flush && job_need_ssb[ssb_done_tag][l] &&
          !job_dropped[ssb_done_tag][l]) begin
        release_ssb = release_ssb | page_onehot(page_of(job_page[ssb_done_tag], l[SYM_W-1:0]));
      end
      if (lost_found && !flush && !(ssb_done_valid && (ssb_done_tag == lost_tag)) &&
          job_need_ssb[lost_tag][l] && !job_dropped[lost_tag][l]) begin
        release_ssb = release_ssb | page_onehot(page_of(job_page[lost_tag], l[SYM_W-1:0]));
      end
      if (hold_release_valid && !flush && job_need_hold[hold_release_tag][l] &&
          job_started[hold_release_tag][l] && !job_dropped[hold_release_tag][l]) begin
        release_hold = release_hold |
            page_onehot(page_of(job_page[hold_release_tag], l[SYM_W-1:0]));
      end
    end
  end

endmodule
