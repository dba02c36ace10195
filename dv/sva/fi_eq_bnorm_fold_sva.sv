module fi_eq_bnorm_fold_sva #(
    parameter N = 2,
    parameter W = 34
) (
    input logic           aclk,
    input logic           aresetn,
    input logic           in_first,
    input logic           in_second,
    input logic [N*W-1:0] in_data
);

  // the upper half is shifted in the cycle after the lower half, from the same set
  a_second_after_first :
  assert property (@(posedge aclk) disable iff (!aresetn) in_second |-> $past(in_first))
  else $error("fi_eq_bnorm_fold: second half without a first");

  a_set_held :
  assert property (@(posedge aclk) disable iff (!aresetn) in_second |-> $stable(in_data))
  else $error("fi_eq_bnorm_fold: set changed before its second half");

  a_upper_zero :
  assert property (@(posedge aclk) disable iff (!aresetn) in_first |=> in_second || ($past(
      in_data[N*W-1:(N/2)*W]
  ) == '0))
  else $error("fi_eq_bnorm_fold: upper half not zero without a second cycle");

  c_second :
  cover property (@(posedge aclk) in_second);

endmodule

bind fi_eq_bnorm_fold fi_eq_bnorm_fold_sva #(
    .N(N),
    .W(W)
) u_fi_eq_bnorm_fold_sva (.*);
