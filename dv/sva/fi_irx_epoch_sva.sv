module fi_irx_epoch_sva #(
    parameter NPAGE = 18
) (
    input logic             aclk,
    input logic             aresetn,
    input logic             flush,
    input logic             place_valid,
    input logic [      1:0] ctrl_epoch,
    input logic [     15:0] ctrl_fft_count,
    input logic [     15:0] ctrl_cpml_count,
    input logic [      1:0] loops_epoch,
    input logic             loops_pending,
    input logic             loops_taken,
    input logic             tl_valid,
    input logic [      1:0] tl_epoch,
    input logic             page_start_valid,
    input logic [      4:0] page_start_page,
    input logic [      1:0] page_start_epoch,
    input logic             page_drop_valid,
    input logic [      1:0] page_drop_epoch,
    input logic [NPAGE-1:0] page_free,
    input logic             est_valid,
    input logic [      1:0] est_epoch,
    input logic             pil_cfo_valid,
    input logic             fpt_valid,
    input logic [      1:0] pil_epoch,
    input logic             est_enter,
    input logic             pil_enter,
    input logic             fpt_enter,
    input logic             pop_est,
    input logic             pop_pil,
    input logic             pop_fpt,
    input logic [      1:0] est_head_epoch,
    input logic [      1:0] pil_head_epoch,
    input logic [      1:0] fpt_head_epoch,
    input logic [      3:0] loops_held,
    input logic [      1:0] place_epoch,
    input logic             ls_cfo_pulse,
    input logic             ls_fpt_pulse,
    input logic             ls_kept_valid,
    input logic [      1:0] ls_kept_epoch
);

  // fi_ctrl keeps its own copy of the epoch, equal to that of fi_loops whenever fi_loops
  // has no placement waiting, and never lets two pulses merge in fi_loops
  a_copy :
  assert property (@(posedge aclk) disable iff (!aresetn) !loops_pending |-> ctrl_epoch == loops_epoch)
  else $error("fi_ctrl epoch %0d, fi_loops epoch %0d", ctrl_epoch, loops_epoch);

  a_no_merge :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) place_valid |-> !loops_pending)
  else $error("fi_ctrl: placement while fi_loops still holds the previous one");

  // Every item is tagged with the number of placements taken before its event. An item is
  // taken as current after a wrap only if it is consumed four or more placements later.
  int unsigned gen;
  int unsigned fft_queue[$];
  int unsigned cpml_queue[$];
  int unsigned est_queue[$];
  logic [1:0] pil_queue[$];
  logic [1:0] fpt_queue[$];
  int unsigned page_gen[NPAGE];
  int unsigned item;
  logic [1:0] epoch;
  int count[2][4];
  logic [6:0] served;
  logic [1:0] served_epoch[7];
  logic [1:0] popped;
  logic [3:0] in_loops;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      gen = 0;
      fft_queue.delete();
      cpml_queue.delete();
      est_queue.delete();
      pil_queue.delete();
      fpt_queue.delete();
      served = '0;
    end else begin
      // fi_ctrl counts the events of each epoch in fi_fft and fi_cpml exactly
      for (int e = 0; e < 4; e++) begin
        count[0][e] = 0;
        count[1][e] = 0;
      end
      foreach (fft_queue[i]) count[0][fft_queue[i]%4]++;
      foreach (cpml_queue[i]) count[1][cpml_queue[i]%4]++;
      for (int e = 0; e < 4; e++) begin
        a_fft_count :
        assert (ctrl_fft_count[4*e+:4] == count[0][e])
        else
          $error(
              "fi_ctrl counts %0d fi_fft events of epoch %0d, %0d held",
              ctrl_fft_count[4*e+:4],
              e,
              count[0][e]
          );
        a_cpml_count :
        assert (ctrl_cpml_count[4*e+:4] == count[1][e])
        else
          $error(
              "fi_ctrl counts %0d fi_cpml events of epoch %0d, %0d held",
              ctrl_cpml_count[4*e+:4],
              e,
              count[1][e]
          );
      end

      // nothing of the epoch a placement reuses is in flight when fi_loops takes it
      if (loops_taken) begin
        foreach (fft_queue[i]) begin
          a_taken_fft :
          assert (gen - fft_queue[i] < 3)
          else
            $error("placement taken with an fi_fft event %0d placements old", gen - fft_queue[i]);
        end
        foreach (cpml_queue[i]) begin
          a_taken_cpml :
          assert (gen - cpml_queue[i] < 3)
          else
            $error("placement taken with an fi_cpml event %0d placements old", gen - cpml_queue[i]);
        end
        a_taken_loops :
        assert (!loops_held[loops_epoch+2'd1])
        else $error("placement taken while fi_loops reports an input of its epoch");
        for (int p = 0; p < NPAGE; p++) begin
          a_taken_page :
          assert (page_free[p] || gen - page_gen[p] < 3)
          else
            $error(
                "placement taken with page %0d of %0d placements back in use", p, gen - page_gen[p]
            );
        end
        a_taken_ls :
        assert (!((ls_cfo_pulse || ls_fpt_pulse) && ls_kept_epoch == loops_epoch + 2'd1))
        else $error("placement taken with an fi_ls output of its epoch on its way");
        a_taken_kept :
        assert (!(ls_kept_valid && ls_kept_epoch == loops_epoch + 2'd1))
        else $error("placement taken while fi_ls keeps a symbol of its epoch");
      end

      // every loop input in fi_loops, queued or served, is in its report, and fi_ctrl places
      // no epoch that the report or the fi_loops ports carry
      in_loops = '0;
      foreach (est_queue[i]) in_loops[est_queue[i]%4] = 1'b1;
      foreach (pil_queue[i]) in_loops[pil_queue[i]] = 1'b1;
      foreach (fpt_queue[i]) in_loops[fpt_queue[i]] = 1'b1;
      for (int k = 0; k < 7; k++) if (served[k]) in_loops[served_epoch[k]] = 1'b1;
      a_loops_held :
      assert ((in_loops & ~loops_held) == '0)
      else $error("fi_loops holds inputs of epochs %b, reports %b", in_loops, loops_held);
      if (place_valid) begin
        a_place_held :
        assert (!loops_held[place_epoch] && !(est_valid && est_epoch == place_epoch) &&
                !((pil_cfo_valid || fpt_valid) && pil_epoch == place_epoch))
        else $error("placement into epoch %0d with a loop input of it in fi_loops", place_epoch);
      end

      // consumers never see an item of a placement four or more back
      if (page_start_valid || page_drop_valid) begin
        a_fft_event :
        assert (fft_queue.size() > 0)
        else $error("page start or drop without an event");
        if (fft_queue.size() > 0) begin
          item = fft_queue.pop_front();
          a_page_epoch :
          assert ((page_start_valid ? page_start_epoch : page_drop_epoch) == item[1:0])
          else $error("page start or drop with the epoch of another placement");
          a_page_age :
          assert (gen - item < 4)
          else $error("page start or drop %0d placements old", gen - item);
          if (page_start_valid) page_gen[page_start_page] = item;
        end
      end
      if (est_valid) begin
        a_cpml_event :
        assert (cpml_queue.size() > 0)
        else $error("estimate without an event");
        if (cpml_queue.size() > 0) begin
          item = cpml_queue.pop_front();
          a_est_epoch :
          assert (est_epoch == item[1:0])
          else $error("estimate with the epoch of another placement");
          if (est_enter) est_queue.push_back(item);
        end
      end
      popped = '0;
      if (pop_est) begin
        if (est_queue.size() > 0) begin
          item   = est_queue.pop_front();
          popped = item[1:0];
          a_est_head :
          assert (est_head_epoch == item[1:0])
          else $error("estimate queue of fi_loops out of step");
          a_est_age :
          assert (gen - item < 4)
          else $error("estimate %0d placements old served by fi_loops", gen - item);
        end
      end
      if (pop_pil && pil_queue.size() > 0) begin
        epoch  = pil_queue.pop_front();
        popped = epoch;
        a_pil_head :
        assert (pil_head_epoch == epoch)
        else $error("pilot queue of fi_loops out of step");
      end
      if (pop_fpt && fpt_queue.size() > 0) begin
        epoch  = fpt_queue.pop_front();
        popped = epoch;
        a_fpt_head :
        assert (fpt_head_epoch == epoch)
        else $error("first-path queue of fi_loops out of step");
      end
      if (pil_enter) pil_queue.push_back(pil_epoch);
      if (fpt_enter) fpt_queue.push_back(pil_epoch);
      if (tl_valid) begin
        a_tl_epoch :
        assert (tl_epoch == gen[1:0])
        else $error("event of epoch %0d after %0d placements", tl_epoch, gen);
        fft_queue.push_back(gen);
        cpml_queue.push_back(gen);
      end
      if (loops_taken) gen = gen + 1;

      // one input at a time in the fusion pipeline of fi_loops
      for (int k = 6; k > 0; k--) begin
        served[k] = served[k-1];
        served_epoch[k] = served_epoch[k-1];
      end
      served[0] = pop_est || pop_pil || pop_fpt;
      served_epoch[0] = popped;
    end
  end

endmodule

bind fi_irx fi_irx_epoch_sva u_fi_irx_epoch_sva (
    .aclk(aclk),
    .aresetn(aresetn),
    .flush(flush),
    .place_valid(place_valid),
    .ctrl_epoch(u_ctrl.u_epoch.epoch_reg),
    .ctrl_fft_count({
      u_ctrl.u_epoch.fft_count_reg[3],
      u_ctrl.u_epoch.fft_count_reg[2],
      u_ctrl.u_epoch.fft_count_reg[1],
      u_ctrl.u_epoch.fft_count_reg[0]
    }),
    .ctrl_cpml_count({
      u_ctrl.u_epoch.cpml_count_reg[3],
      u_ctrl.u_epoch.cpml_count_reg[2],
      u_ctrl.u_epoch.cpml_count_reg[1],
      u_ctrl.u_epoch.cpml_count_reg[0]
    }),
    .loops_epoch(u_loops.epoch_reg),
    .loops_pending(u_loops.place_pend_reg),
    .loops_taken(u_loops.count_clear),
    .tl_valid(tl_valid),
    .tl_epoch(tl_event[121:120]),
    .page_start_valid(page_start_valid),
    .page_start_page(page_start_page),
    .page_start_epoch(page_start_epoch),
    .page_drop_valid(page_drop_valid),
    .page_drop_epoch(page_drop_epoch),
    .page_free(page_free),
    .est_valid(est_valid),
    .est_epoch(est[64:63]),
    .pil_cfo_valid(pil_cfo_valid),
    .fpt_valid(fpt_valid),
    .pil_epoch(pil_epoch),
    .est_enter(u_loops.u_fuse.est_enter),
    .pil_enter(u_loops.u_fuse.pil_enter),
    .fpt_enter(u_loops.u_fuse.fpt_enter),
    .pop_est(u_loops.u_fuse.pop_est),
    .pop_pil(u_loops.u_fuse.pop_pil),
    .pop_fpt(u_loops.u_fuse.pop_fpt),
    .est_head_epoch(u_loops.u_fuse.est_head[21:20]),
    .pil_head_epoch(u_loops.u_fuse.pil_head[21:20]),
    .fpt_head_epoch(u_loops.u_fuse.fpt_head[21:20]),
    .loops_held(loops_held),
    .place_epoch(place_epoch),
    .ls_cfo_pulse(u_ls.u_tail.cfo_pulse_reg),
    .ls_fpt_pulse(u_ls.u_tail.fpt_pulse_reg),
    .ls_kept_valid(u_ls.u_tail.kept_valid_reg),
    .ls_kept_epoch(u_ls.u_tail.kept_epoch_reg)
);
