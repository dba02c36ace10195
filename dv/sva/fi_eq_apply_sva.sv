module fi_eq_apply_sva (
    input logic aclk,
    input logic aresetn,
    input logic w_valid,
    input logic second_reg,
    input logic take,
    input logic side_valid
);

  a_no_overlap :
  assert property (@(posedge aclk) disable iff (!aresetn) !(w_valid && second_reg))
  else $error("fi_eq_apply: weights arrived during the second element of a pair");

  a_element_there :
  assert property (@(posedge aclk) disable iff (!aresetn) take |-> side_valid)
  else $error("fi_eq_apply: element queue empty when its weights arrived");

endmodule

bind fi_eq_apply fi_eq_apply_sva u_fi_eq_apply_sva (.*);
