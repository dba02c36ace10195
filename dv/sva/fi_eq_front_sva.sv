`include "fi_eq_fields.vh"

module fi_eq_front_sva (
    input logic                   aclk,
    input logic                   aresetn,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   tok_valid,
    input logic [`FI_EQTOK_W-1:0] tok_data,
    input logic                   held_reg,
    input logic                   accept,
    input logic                   sym_last,
    input logic                   pairing
);

  // a pair occupies the weight application for two cycles
  a_pair_gap :
  assert property (@(posedge aclk) disable iff (!aresetn) tok_valid && tok_data[`FI_EQTOK_META_LSB+`FI_EQMETA_PAIR] |=> !tok_valid)
  else $error("fi_eq_front: solve right after a pair");

  // a 4x4 solve occupies the solver for two cycles
  a_wide_gap :
  assert property (@(posedge aclk) disable iff (!aresetn) tok_valid && (tok_data[`FI_EQTOK_META_LSB+:`FI_EQMETA_RANK_W] > 3'd2) |=> !tok_valid)
  else $error("fi_eq_front: solve right after a 4x4 solve");

  // no element is held across the end of a symbol
  a_symbol_flushed :
  assert property (@(posedge aclk) disable iff (!aresetn) accept && sym_last |=> !held_reg)
  else $error("fi_eq_front: element held after the last of its symbol");

  a_unpaired_held :
  assert property (@(posedge aclk) disable iff (!aresetn) accept && !pairing |-> !held_reg)
  else $error("fi_eq_front: element held outside a paired symbol");

  c_pair :
  cover property (@(posedge aclk) tok_valid && tok_data[`FI_EQTOK_META_LSB+`FI_EQMETA_PAIR]);

  c_blocked :
  cover property (@(posedge aclk) in_valid && !in_ready);

endmodule

bind fi_eq_front fi_eq_front_sva u_fi_eq_front_sva (.*);
