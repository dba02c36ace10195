module fi_fft_inbuf_sva (
    input logic        aclk,
    input logic        aresetn,
    input logic        flush,
    input logic        frame_valid,
    input logic        frame_ready,
    input logic        write_reg,
    input logic        issue,
    input logic        read_pending_reg,
    input logic        queue_ready,
    input logic [11:0] wr_ptr_reg,
    input logic [11:0] rd_ptr_reg,
    input logic        sdf_restart,
    input logic        pipe_idle,
    input logic        entry,
    input logic        chain,
    input logic        select_reg
);

  localparam int BUFFER_WORDS = 2048;

  logic [11:0] held;

  assign held = wr_ptr_reg - rd_ptr_reg;

  a_frames_fit :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) frame_valid |-> frame_ready)
  else $error("fi_fft_inbuf: transform queue overflow");

  // the window writer never overtakes the reader
  a_no_overrun :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) int'(held) <= BUFFER_WORDS)
  else $error("fi_fft_inbuf: input buffer overrun, %0d words held", held);

  a_one_port :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) !(write_reg && issue))
  else $error("fi_fft_inbuf: read and write in one cycle");

  a_queue_room :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) read_pending_reg |-> queue_ready)
  else $error("fi_fft_inbuf: read word without room");

  a_restart_idle :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) entry && !chain && !pipe_idle |=> !sdf_restart)
  else $error("fi_fft_inbuf: pipeline restarted while busy");

  // every window holds an even number of vectors, so the half select returns
  // to the low half at its end and is not cleared again at entry
  a_entry_low_half :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) entry && !chain |-> !select_reg)
  else $error("fi_fft_inbuf: transform entered on the high half of a word");

  a_chain_high_half :
  assert property (@(posedge aclk) disable iff (!aresetn || flush) chain |-> select_reg)
  else $error("fi_fft_inbuf: chained transform follows a window that ended on the low half");

endmodule

bind fi_fft_inbuf fi_fft_inbuf_sva u_fi_fft_inbuf_sva (
    .aclk            (aclk),
    .aresetn         (aresetn),
    .flush           (flush),
    .frame_valid     (frame_valid),
    .frame_ready     (frame_ready),
    .write_reg       (write_reg),
    .issue           (issue),
    .read_pending_reg(read_pending_reg),
    .queue_ready     (queue_ready),
    .wr_ptr_reg      (wr_ptr_reg),
    .rd_ptr_reg      (rd_ptr_reg),
    .sdf_restart     (sdf_restart),
    .pipe_idle       (pipe_idle),
    .entry           (entry),
    .chain           (chain),
    .select_reg      (select_reg)
);
