`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_apply;

  localparam UNIT = "fi_eq.u_apply";

  reg aclk;
  reg aresetn;
  reg w_valid;
  reg [16*32-1:0] w_data;
  reg [4*12-1:0] w_exp;
  reg [4*36-1:0] w_mse;
  reg [4*12-1:0] w_mexp;
  reg [3:0] w_clamp;
  reg [5:0] w_meta;
  reg side_valid;
  reg [`FI_EQSIDE_W-1:0] side_data;

  wire side_ready;
  wire out_valid;
  wire [`FI_EQEL_W-1:0] out_elem;

  fi_eq_u_apply dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .w_valid(w_valid),
      .w_data(w_data),
      .w_exp(w_exp),
      .w_mse(w_mse),
      .w_mexp(w_mexp),
      .w_clamp(w_clamp),
      .w_meta(w_meta),
      .side_valid(side_valid),
      .side_data(side_data),
      .side_ready(side_ready),
      .out_valid(out_valid),
      .out_elem(out_elem)
  );

  wire [1:0] watched = {
    `include "tb_gate_eq_apply.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  side_ready=%b out_valid=%b", side_ready, out_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    w_valid = 1'b0;
    w_data = 'bx;
    w_exp = 'bx;
    w_mse = 'bx;
    w_mexp = 'bx;
    w_clamp = 'bx;
    w_meta = 'bx;
    side_valid = 1'b0;
    side_data = 'bx;

    reset_and_check;
  end

endmodule
