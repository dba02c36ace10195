module fi_ls_sva (
    input logic         aclk,
    input logic         aresetn,
    input logic         flush,
    input logic         wi_valid,
    input logic         wi_ready,
    input logic         rd_valid,
    input logic         rd_ready,
    input logic [  4:0] rd_page,
    input logic [ 11:0] rd_addr,
    input logic         rd_rvalid,
    input logic         comb_valid,
    input logic         comb_ready,
    input logic [511:0] comb_data,
    input logic         rep_valid,
    input logic         rep_ready,
    input logic [255:0] rep_data,
    input logic         done_valid,
    input logic [  4:0] outstanding_reg,
    input logic [  4:0] ret_count,
    input logic [  7:0] rec_count,
    input logic [  4:0] comb_count,
    input logic         rec_push,
    input logic         comb_push,
    input logic         pil_setup_valid,
    input logic         pil_setup_ready
);

  logic live;

  always_ff @(posedge aclk) live <= aresetn && !flush;

  a_closed :
  assert property (@(posedge aclk) !aresetn || flush |-> !wi_ready && !rd_valid)
  else $error("fi_ls: accepts work in reset or flush");

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn) !$isunknown(
      {wi_ready, rd_valid, comb_valid, rep_valid, done_valid}
  ))
  else $error("fi_ls: unknown control output");

  // page reads are held until taken
  a_rd_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_page
  ) && $stable(
      rd_addr
  ))
  else $error("fi_ls: read request changed while stalled");

  // every returned word has room
  a_ret_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      outstanding_reg + ret_count <= 16)
  else $error("fi_ls: more reads outstanding than return space");

  a_rec_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rec_push |-> rec_count < 128)
  else $error("fi_ls: residual record pushed into a full fifo");

  a_comb_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) comb_push |-> comb_count < 16)
  else $error("fi_ls: comb beat pushed into a full fifo");

  a_comb_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      comb_valid && !comb_ready |=> comb_valid && $stable(
      comb_data
  ))
  else $error("fi_ls: comb beat changed while stalled");

  a_rep_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      rep_valid && !rep_ready |=> rep_valid && $stable(
      rep_data
  ))
  else $error("fi_ls: report changed while stalled");

  a_setup_stable :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || !live)
      pil_setup_valid && !pil_setup_ready |=> pil_setup_valid)
  else $error("fi_ls: pilot setup withdrawn");

  a_done_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) done_valid |=> !done_valid)
  else $error("fi_ls: done longer than one cycle");

endmodule
