`include "fi_defs.vh"

module fi_ctrl_list (
    input  wire [           `FI_SYM_W-1:0] sym,
    input  wire [`FI_MAX_RS*`FI_SYM_W-1:0] rs_sym,
    input  wire [                     2:0] rs_count,
    input  wire [                     1:0] time_mode,
    input  wire                            time_extrap,
    output reg  [          `FI_MAX_RS-1:0] member
);

  localparam MAX_RS = `FI_MAX_RS;
  localparam SYM_W = `FI_SYM_W;

  reg [MAX_RS-1:0] present;
  reg [MAX_RS-1:0] at_or_before;
  reg [MAX_RS-1:0] earlier;
  reg [MAX_RS-1:0] equal;
  reg [MAX_RS-1:0] later;
  reg [MAX_RS-1:0] latest_le;
  reg [MAX_RS-1:0] second_le;
  reg [MAX_RS-1:0] latest_lt;
  reg [MAX_RS-1:0] earliest_gt;
  reg [SYM_W-1:0] position;

  integer i;

  always @(*) begin
    for (i = 0; i < MAX_RS; i = i + 1) begin
      position        = rs_sym[SYM_W*i+:SYM_W];
      present[i]      = (i < rs_count);
      at_or_before[i] = present[i] && (position <= sym);
      earlier[i]      = present[i] && (position < sym);
      equal[i]        = present[i] && (position == sym);
      later[i]        = present[i] && (position > sym);
    end

    // rs symbols ascend, so the masks above are prefixes or suffixes
    latest_le   = {MAX_RS{1'b0}};
    second_le   = {MAX_RS{1'b0}};
    latest_lt   = {MAX_RS{1'b0}};
    earliest_gt = {MAX_RS{1'b0}};
    for (i = 0; i < MAX_RS; i = i + 1) begin
      if (at_or_before[i] && ((i == MAX_RS - 1) || !at_or_before[i+1])) begin
        latest_le[i] = 1'b1;
      end
      if (earlier[i] && ((i == MAX_RS - 1) || !earlier[i+1])) begin
        latest_lt[i] = 1'b1;
      end
      if (later[i] && ((i == 0) || !later[i-1])) begin
        earliest_gt[i] = 1'b1;
      end
    end
    for (i = 0; i < MAX_RS - 1; i = i + 1) begin
      if (latest_le[i+1]) begin
        second_le[i] = 1'b1;
      end
    end

    case (time_mode)
      `FI_TIME_LINEAR: begin
        if (time_extrap) begin
          member = (|at_or_before) ? (latest_le | second_le) : {{(MAX_RS - 1) {1'b0}}, 1'b1};
        end else if (|equal) begin
          member = equal;
        end else if ((|earlier) && (|later)) begin
          member = latest_lt | earliest_gt;
        end else if (|earlier) begin
          member = latest_lt;
        end else begin
          member = {{(MAX_RS - 1) {1'b0}}, 1'b1};
        end
      end
      `FI_TIME_WIENER: begin
        if (!time_extrap) begin
          member = present;
        end else begin
          member = (|at_or_before) ? at_or_before : {{(MAX_RS - 1) {1'b0}}, 1'b1};
        end
      end
      default: begin
        member = (|at_or_before) ? latest_le : {{(MAX_RS - 1) {1'b0}}, 1'b1};
      end
    endcase
  end

endmodule
