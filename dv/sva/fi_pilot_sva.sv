module fi_pilot_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        setup_valid,
    input logic        setup_ready,
    input logic        pil_valid,
    input logic        pil_ready,
    input logic [16:0] pil_data,
    input logic [ 1:0] full_reg,
    input logic [ 1:0] lead_reg,
    input logic        rd_bank_reg
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn && !flush;

  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !setup_ready && !pil_valid)
  else $error("fi_pilot: port open in reset or flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown({setup_ready, pil_valid}))
  else $error("fi_pilot: unknown handshake");

  a_pil_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      pil_valid && !pil_ready |=> pil_valid && $stable(
      pil_data
  ))
  else $error("fi_pilot: pilot element changed while stalled");

  a_setup_known :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) setup_valid |-> !$isunknown(
      setup_ready
  ))
  else $error("fi_pilot: setup ready unknown");

  a_pair_banks :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      pil_valid && lead_reg[rd_bank_reg] |-> &full_reg)
  else $error("fi_pilot: pair streams without both symbols set up");

endmodule
