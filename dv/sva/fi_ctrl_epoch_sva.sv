module fi_ctrl_epoch_sva #(
    parameter NPAGE = 18
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             flush,
    input logic             place_valid,
    input logic [      1:0] place_epoch,
    input logic [     15:0] fft_count,
    input logic [     15:0] cpml_count,
    input logic [      3:0] loops_held,
    input logic             est_valid,
    input logic [      1:0] est_epoch,
    input logic             pil_cfo_valid,
    input logic             fpt_valid,
    input logic [      1:0] pil_epoch,
    input logic             page_start_valid,
    input logic [      4:0] page_start_page,
    input logic [      1:0] page_start_epoch,
    input logic [NPAGE-1:0] page_free
);

  // epoch of every page as started, kept here apart from the design
  logic [1:0] page_epoch[NPAGE];
  logic [3:0] page_live;

  always_ff @(posedge aclk) begin
    if (page_start_valid) page_epoch[page_start_page] <= page_start_epoch;
  end

  always_comb begin
    page_live = '0;
    for (int p = 0; p < NPAGE; p++) if (!page_free[p]) page_live[page_epoch[p]] = 1'b1;
  end

  // placements leave fi_ctrl at least 16 cycles apart, so fi_loops never merges two
  a_place_apart :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) place_valid |=> !place_valid [* 15])
  else $error("fi_ctrl: placements closer than 16 cycles");

  // nothing of the epoch a placement starts again is left in the block as fi_ctrl sees it, and
  // no loop input of it is on the fi_loops ports or in the fi_loops report
  a_place_epoch_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) place_valid |->
      fft_count[4*place_epoch+:4] == 4'd0 && cpml_count[4*place_epoch+:4] == 4'd0 &&
      !page_live[place_epoch])
  else
    $error(
        "fi_ctrl: placement into epoch %0d while it is in use (fft %0d, cpml %0d, pages %0d)",
        place_epoch,
        fft_count[4*place_epoch+:4],
        cpml_count[4*place_epoch+:4],
        page_live[place_epoch]
    );

  a_place_loops_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) place_valid |->
      !loops_held[place_epoch] && !(est_valid && est_epoch == place_epoch) &&
      !((pil_cfo_valid || fpt_valid) && pil_epoch == place_epoch))
  else
    $error(
        "fi_ctrl: placement into epoch %0d while a loop input of it is in fi_loops (report %b)",
        place_epoch,
        loops_held
    );

endmodule

bind fi_ctrl_epoch fi_ctrl_epoch_sva u_fi_ctrl_epoch_sva (
    .aclk            (aclk),
    .aresetn         (aresetn),
    .flush           (flush),
    .place_valid     (place_valid),
    .place_epoch     (place_epoch),
    .fft_count       ({fft_count_reg[3], fft_count_reg[2], fft_count_reg[1], fft_count_reg[0]}),
    .cpml_count      ({cpml_count_reg[3], cpml_count_reg[2], cpml_count_reg[1], cpml_count_reg[0]}),
    .loops_held      (loops_held),
    .est_valid       (est_valid),
    .est_epoch       (est_epoch),
    .pil_cfo_valid   (pil_cfo_valid),
    .fpt_valid       (fpt_valid),
    .pil_epoch       (pil_epoch),
    .page_start_valid(page_start_valid),
    .page_start_page (page_start_page),
    .page_start_epoch(page_start_epoch),
    .page_free       (page_free)
);
