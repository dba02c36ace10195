`include "fi_defs.vh"

module fi_ctrl_record (
    // job table
    input wire [           `FI_NJOB-1:0] job_valid,
    input wire [           `FI_NJOB-1:0] job_ending,
    input wire [         `FI_NJOB*4-1:0] job_outcome_bus,
    input wire [`FI_NJOB*`FI_TYPE_W-1:0] job_type_bus,
    input wire [`FI_NJOB*`FI_SLOT_W-1:0] job_slot_bus,
    input wire [         `FI_NJOB*3-1:0] job_rs_fail_bus,
    input wire [  `FI_NJOB*`FI_NSYM-1:0] job_data_fail_bus,
    input wire [  `FI_NJOB*`FI_NSYM-1:0] job_dropped_bus,

    // lowest ended job and its status record
    output reg                  found,
    output reg  [`FI_TAG_W-1:0] tag,
    output reg  [`FI_REP_W-1:0] data,
    output wire                 failed
);

  localparam NJOB = `FI_NJOB;
  localparam NSYM = `FI_NSYM;
  localparam TAG_W = `FI_TAG_W;
  localparam TYPE_W = `FI_TYPE_W;
  localparam SLOT_W = `FI_SLOT_W;

  localparam [3:0] OUTCOME_DONE = 4'd0;
  localparam [3:0] OUTCOME_FAILED = 4'd4;
  localparam [3:0] JOB_RECORD_WORDS = 4'd3;

  integer j;
  integer l;

  reg [3:0] fail_count;
  wire [3:0] outcome = job_outcome_bus[4*tag+:4];
  wire [2:0] rs_fail = job_rs_fail_bus[3*tag+:3];
  wire [NSYM-1:0] data_fail = job_data_fail_bus[NSYM*tag+:NSYM];

  always @(*) begin
    found = 1'b0;
    tag   = {TAG_W{1'b0}};
    for (j = NJOB - 1; j >= 0; j = j - 1) begin
      if (job_valid[j] && job_ending[j]) begin
        found = 1'b1;
        tag   = j[TAG_W-1:0];
      end
    end

    fail_count = 4'd0;
    for (l = 0; l < NSYM; l = l + 1) begin
      fail_count = fail_count + {3'd0, data_fail[l]};
    end

    data = {`FI_REP_W{1'b0}};
    data[7:0] = `FI_REC_JOB;
    data[11:8] = JOB_RECORD_WORDS;
    data[15:12] = tag;
    data[16+:TYPE_W] = job_type_bus[TYPE_W*tag+:TYPE_W];
    data[23:20] = outcome;
    data[32+:SLOT_W] = job_slot_bus[SLOT_W*tag+:SLOT_W];
    data[48+:3] = rs_fail;
    data[52+:4] = fail_count;
    data[64+:NSYM] = data_fail;
    data[80+:NSYM] = job_dropped_bus[NSYM*tag+:NSYM];
  end

  assign failed = (outcome == OUTCOME_FAILED) ||
      ((outcome == OUTCOME_DONE) && ((rs_fail != 3'd0) || (data_fail != {NSYM{1'b0}})));

endmodule
