module fi_loops_fuse_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        table_clear,
    input logic [ 1:0] epoch,
    input logic        rec_valid,
    input logic        pop_pil,
    input logic        same_slot,
    input logic [ 3:0] rec_class,
    input logic [31:0] rec_freq,
    input logic [43:0] rec_sum,
    input logic        s1_valid,
    input logic [ 1:0] s1_kind,
    input logic [ 1:0] s1_epoch,
    input logic [ 3:0] s1_sym,
    input logic [ 3:0] s1_first,
    input logic        s1_scs,
    input logic        hit,
    input logic        found_first,
    input logic        s2_valid,
    input logic [ 1:0] s2_kind,
    input logic        s2_hit,
    input logic [15:0] s2_recip,
    input logic [31:0] s2_first,
    input logic [15:0] s2_value,
    input logic [43:0] s2_sum_then,
    input logic [43:0] s2_first_sum,
    input logic        s3_valid,
    input logic        s3_hit,
    input logic        s6_valid,
    input logic [ 1:0] s6_kind,
    input logic        s6_hit,
    input logic [31:0] s6_freq,
    input logic        err_valid,
    input logic        err_freq_use,
    input logic        err_time_use,
    input logic        count_clear,
    input logic        est_valid,
    input logic [15:0] est_metric,
    input logic        est_gate,
    input logic        est_offer,
    input logic        est_ready,
    input logic [ 1:0] est_epoch,
    input logic        pil_cfo_valid,
    input logic        pil_offer,
    input logic        pil_ready,
    input logic        fpt_valid,
    input logic        fpt_offer,
    input logic        fpt_ready,
    input logic [ 1:0] pil_epoch,
    input logic [31:0] drops,
    input logic        pop_est,
    input logic        pop_fpt,
    input logic [ 3:0] held_epochs
);

  localparam logic [1:0] KIND_PIL = 2'd1;

  logic live;

  always_ff @(posedge aclk) live <= aresetn && !flush;

  // records are far enough apart for the weighted sum of the next one
  a_record_spacing :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) rec_valid |=> !rec_valid [* 4])
  else $error("fi_loops: symbol records closer than five cycles");

  // the earlier record of a pilot cfo is read one cycle ahead of its lookup
  a_first_read_steady :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) pop_pil |-> !rec_valid && !table_clear)
  else $error("fi_loops: symbol record written while a pilot cfo reads its earlier symbol");

  a_first_read_port :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) pop_pil |-> !s1_valid)
  else $error("fi_loops: pilot cfo taken while the record memory reads for another input");

  // weighted frequency sum, from its own copy of the previous record
  logic        [31:0] last_freq;
  logic        [ 3:0] last_class;
  logic        [43:0] last_sum;
  logic        [31:0] first_freq;
  logic signed [43:0] sum_want;

  assign sum_want = same_slot ?
      signed'(last_sum) + 44'(signed'(last_freq - first_freq)) * 44'(10'd128 + last_class) : '0;

  always_ff @(posedge aclk) begin
    if (rec_valid) begin
      last_freq  <= rec_freq;
      last_class <= rec_class;
      last_sum   <= rec_sum;
      if (!same_slot) first_freq <= rec_freq;
    end
  end

  a_record_sum :
  assert property (@(posedge aclk) disable iff (!aresetn || flush || table_clear) rec_valid |-> rec_sum == sum_want)
  else $error("fi_loops: weighted frequency sum %0h, expected %0h", rec_sum, sum_want);

  // an input of another placement, or a pilot cfo without its earlier symbol, is dropped and counted
  a_epoch_drop :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) s1_valid && s1_epoch != epoch |-> !hit)
  else $error("fi_loops: input of epoch %0d used in epoch %0d", s1_epoch, epoch);

  a_first_drop :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      s1_valid && s1_kind == KIND_PIL && !(found_first && s1_first < s1_sym) |-> !hit)
  else $error("fi_loops: pilot cfo used without a record of its earlier symbol");

  a_drop_counted :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) s1_valid && !hit |-> ##2 s3_valid && !s3_hit)
  else $error("fi_loops: dropped input not counted");

  a_drop_unused :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      s1_valid && !hit |-> ##6 err_valid && !err_freq_use && !err_time_use)
  else $error("fi_loops: dropped input updated a loop");

  // span reciprocal, round(2^23 / (137 d + x))
  int unsigned span_want;
  int unsigned recip_want;

  always_comb begin
    span_want = 137 * 32'(4'(s1_sym - s1_first));
    if (s1_scs) begin
      if (s1_first == 4'd0) span_want = span_want + 2;
    end else begin
      if (s1_first == 4'd0) span_want = span_want + 1;
      if (s1_first <= 4'd7 && s1_sym > 4'd7) span_want = span_want + 1;
    end
    recip_want = (span_want == 0) ? 0 : (2 * (32'd1 << 23) + span_want) / (2 * span_want);
  end

  a_recip :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      s1_valid && s1_kind == KIND_PIL && hit |=> s2_recip == 16'($past(
      recip_want
  )))
  else $error("fi_loops: span reciprocal %0d", s2_recip);

  // weighted mean frequency of a pilot cfo, four cycles after its records are read
  logic signed [63:0] mean_product;
  logic        [31:0] mean_want;

  assign mean_product = 64'(signed'(s2_sum_then - s2_first_sum)) * 64'(s2_recip);
  assign mean_want = s2_first + {{8{s2_value[15]}}, s2_value, 8'd0} + 32'((mean_product + 64'(1 << 22)) >>> 23);

  a_mean :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      s2_valid && s2_kind == KIND_PIL && s2_hit |-> ##4 s6_valid && s6_kind == KIND_PIL && s6_freq == $past(
      mean_want, 4
  ))
  else $error("fi_loops: pilot reference %0h, expected %0h", s6_freq, $past(mean_want, 4));

  // A queue is offered an input only with room, and a late estimate (metric and gate 0) never
  // reaches its queue. Both are decided in the cycle of the pulse.
  logic est_late;

  assign est_late = est_valid && est_metric == '0 && !est_gate;

  a_est_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) est_offer |-> est_ready)
  else $error("fi_loops: estimate queue offered an input while full");

  a_pil_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) pil_offer |-> pil_ready)
  else $error("fi_loops: pilot queue offered an input while full");

  a_fpt_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) fpt_offer |-> fpt_ready)
  else $error("fi_loops: first-path queue offered an input while full");

  a_late_out :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) est_late |-> !est_offer)
  else $error("fi_loops: late estimate entered its queue");

  a_est_taken :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
      est_valid && !est_late && est_ready |-> est_offer)
  else $error("fi_loops: estimate with room not queued");

  a_pil_taken :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) pil_cfo_valid && pil_ready |-> pil_offer)
  else $error("fi_loops: pilot cfo with room not queued");

  a_fpt_taken :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) fpt_valid && fpt_ready |-> fpt_offer)
  else $error("fi_loops: first-path timing with room not queued");

  // late estimates are counted in drops[31:24], saturating, and cleared by placement and flush
  logic [7:0] late_want;

  always_ff @(posedge aclk) begin
    if (!aresetn || flush || count_clear) late_want <= '0;
    else if (est_late && late_want != 8'hff) late_want <= late_want + 1'b1;
  end

  a_late_count :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) drops[31:24] == late_want)
  else $error("fi_loops: %0d late estimates counted, expected %0d", drops[31:24], late_want);

  // Epochs of the inputs held, from their own copy of the queues and of the service pipeline.
  // An input counts from the cycle after its arrival through the cycle of its errors.
  localparam int SERVICE = 7;

  logic [1:0] est_held[$];
  logic [1:0] pil_held[$];
  logic [1:0] fpt_held[$];
  logic [SERVICE-1:0] served;
  logic [1:0] served_epoch[SERVICE];
  logic [3:0] held_want;
  logic [1:0] popped;
  logic pop_any;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      est_held.delete();
      pil_held.delete();
      fpt_held.delete();
      served = '0;
    end else begin
      held_want = '0;
      foreach (est_held[i]) held_want[est_held[i]] = 1'b1;
      foreach (pil_held[i]) held_want[pil_held[i]] = 1'b1;
      foreach (fpt_held[i]) held_want[fpt_held[i]] = 1'b1;
      for (int k = 0; k < SERVICE; k++) if (served[k]) held_want[served_epoch[k]] = 1'b1;
      a_held :
      assert (held_epochs == held_want)
      else $error("fi_loops: reports epochs %b of its inputs, holds %b", held_epochs, held_want);

      pop_any = pop_est || pop_pil || pop_fpt;
      a_one_served :
      assert (!pop_any || served == '0)
      else $error("fi_loops: input taken while another is served");
      popped = '0;
      if (pop_est && est_held.size() > 0) popped = est_held.pop_front();
      else if (pop_pil && pil_held.size() > 0) popped = pil_held.pop_front();
      else if (pop_fpt && fpt_held.size() > 0) popped = fpt_held.pop_front();
      for (int k = SERVICE - 1; k > 0; k--) begin
        served[k] = served[k-1];
        served_epoch[k] = served_epoch[k-1];
      end
      served[0] = pop_any;
      served_epoch[0] = popped;
      if (est_offer && est_ready) est_held.push_back(est_epoch);
      if (pil_offer && pil_ready) pil_held.push_back(pil_epoch);
      if (fpt_offer && fpt_ready) fpt_held.push_back(pil_epoch);
    end
  end

  a_known :
  assert property (@(posedge aclk) disable iff (!aresetn || !live) !$isunknown(
      {s1_valid, s6_valid, err_valid}
  ))
  else $error("fi_loops: unknown input pipeline control");

endmodule

bind fi_loops_fuse fi_loops_fuse_sva u_fi_loops_fuse_sva (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .flush        (flush),
    .table_clear  (table_clear),
    .epoch        (epoch),
    .rec_valid    (rec_valid),
    .pop_pil      (pop_pil),
    .same_slot    (same_slot),
    .rec_class    (rec_class),
    .rec_freq     (rec_freq),
    .rec_sum      (rec_sum),
    .s1_valid     (s1_valid_reg),
    .s1_kind      (s1_kind_reg),
    .s1_epoch     (s1_epoch_reg),
    .s1_sym       (s1_sym_reg),
    .s1_first     (s1_first_reg),
    .s1_scs       (slot_scs_reg[which]),
    .hit          (hit),
    .found_first  (found_first),
    .s2_valid     (s2_valid_reg),
    .s2_kind      (s2_kind_reg),
    .s2_hit       (s2_hit_reg),
    .s2_recip     (s2_recip_reg),
    .s2_first     (s2_first_reg),
    .s2_value     (s2_value_reg),
    .s2_sum_then  (rec_sum_then),
    .s2_first_sum (first_sum_reg),
    .s3_valid     (s3_valid_reg),
    .s3_hit       (s3_hit_reg),
    .s6_valid     (s6_valid_reg),
    .s6_kind      (s6_kind_reg),
    .s6_hit       (s6_hit_reg),
    .s6_freq      (s6_freq_reg),
    .err_valid    (err_valid),
    .err_freq_use (err_freq_use),
    .err_time_use (err_time_use),
    .count_clear  (count_clear),
    .est_valid    (est_valid),
    .est_metric   (est[59:44]),
    .est_gate     (est[60]),
    .est_offer    (u_est_queue.s_valid),
    .est_ready    (u_est_queue.s_ready),
    .est_epoch    (est_epoch),
    .pil_cfo_valid(pil_cfo_valid),
    .pil_offer    (u_pil_queue.s_valid),
    .pil_ready    (u_pil_queue.s_ready),
    .fpt_valid    (fpt_valid),
    .fpt_offer    (u_fpt_queue.s_valid),
    .fpt_ready    (u_fpt_queue.s_ready),
    .pil_epoch    (pil_epoch),
    .drops        (drops),
    .pop_est      (pop_est),
    .pop_fpt      (pop_fpt),
    .held_epochs  (held_epochs)
);
