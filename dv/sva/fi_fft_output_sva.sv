module fi_fft_output_sva (
    input logic aclk,
    input logic aresetn,
    input logic flush,
    input logic start,
    input logic active_reg,
    input logic desc_valid,
    input logic desc_ready,
    input logic desc_head_valid,
    input logic scale_valid,
    input logic scale_ready,
    input logic scale_head_valid,
    input logic in_valid,
    input logic in_tag
);

  a_tag_valid :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) in_tag |-> in_valid)
  else $error("fi_fft_output: tag without a bin");

  // a transform's descriptor and scales are there when its first bin leaves
  a_desc_ready :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) start |-> desc_head_valid && scale_head_valid)
  else $error("fi_fft_output: first bin before its descriptor or scale");

  a_no_overlap :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) start |-> !active_reg)
  else $error("fi_fft_output: transform starts before the last one ended");

  a_desc_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) desc_valid |-> desc_ready)
  else $error("fi_fft_output: descriptor queue overflow");

  a_scale_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) scale_valid |-> scale_ready)
  else $error("fi_fft_output: scale queue overflow");

endmodule

bind fi_fft_output fi_fft_output_sva u_fi_fft_output_sva (
    .aclk            (aclk),
    .aresetn         (aresetn),
    .flush           (flush),
    .start           (start),
    .active_reg      (active_reg),
    .desc_valid      (desc_valid),
    .desc_ready      (desc_ready),
    .desc_head_valid (desc_head_valid),
    .scale_valid     (scale_valid),
    .scale_ready     (scale_ready),
    .scale_head_valid(scale_head_valid),
    .in_valid        (in_valid),
    .in_tag          (in_tag)
);
