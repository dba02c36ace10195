`include "fi_defs.vh"

module fi_search_corr (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 scs,
    input  wire                 in_valid,
    input  wire [         63:0] in_data,
    input  wire [`FI_IDX_W-1:0] in_tag,
    input  wire                 job_mark,
    output wire                 job_start,
    output wire                 overrun,
    output wire                 cand_valid,
    output wire                 cand_mark,
    output wire [`FI_IDX_W-1:0] cand_tag,
    output wire [         25:0] cand_energy,
    output wire [         83:0] cand_num,
    output wire [         11:0] cand_hyp
);

  localparam NID2 = 3;
  localparam NUM_W = 28;
  localparam SD_W = 624;
  localparam OP_W = 52;

  // window bookkeeping: each half of the pair-sum memory is busy from the
  // start of its window until the rotation has fetched its last pair
  wire                  job_buf;
  wire                  meta_valid;
  wire [          25:0] meta_energy;
  wire [ `FI_IDX_W-1:0] meta_tag;
  wire                  meta_buf;
  wire                  go;
  wire                  go_buf;
  wire                  take;
  wire                  take_buf;
  wire                  free;
  wire                  free_buf;
  wire                  centre_valid;
  wire                  centre_buf;
  wire [NID2*NUM_W-1:0] centre_num;

  reg  [           1:0] busy_reg;
  reg  [           1:0] go_reg;
  reg  [           1:0] mark_reg;
  reg  [          25:0] energy_reg      [0:1];
  reg  [ `FI_IDX_W-1:0] tag_reg         [0:1];
  reg  [NID2*NUM_W-1:0] centre_reg      [0:1];
  reg                   tail_mark_reg;
  reg  [          25:0] tail_energy_reg;
  reg  [ `FI_IDX_W-1:0] tail_tag_reg;
  reg  [NID2*NUM_W-1:0] tail_centre_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      busy_reg <= 2'b00;
      go_reg   <= 2'b00;
    end else begin
      if (free) begin
        busy_reg[free_buf] <= 1'b0;
      end
      if (job_start) begin
        busy_reg[job_buf] <= 1'b1;
      end
      if (take) begin
        go_reg[take_buf] <= 1'b0;
      end
      if (go) begin
        go_reg[go_buf] <= 1'b1;
      end
    end
  end

  always @(posedge aclk) begin
    if (job_start) begin
      mark_reg[job_buf] <= job_mark;
    end
    if (meta_valid) begin
      energy_reg[meta_buf] <= meta_energy;
      tag_reg[meta_buf]    <= meta_tag;
    end
    if (centre_valid) begin
      centre_reg[centre_buf] <= centre_num;
    end
    if (free) begin
      tail_mark_reg   <= mark_reg[free_buf];
      tail_energy_reg <= energy_reg[free_buf];
      tail_tag_reg    <= tag_reg[free_buf];
      tail_centre_reg <= centre_reg[free_buf];
    end
  end

  // history and partial sums
  wire         step_valid;
  wire [511:0] step_data;
  wire [  7:0] step_live;
  wire [  4:0] step_row;
  wire         step_first;
  wire         step_last;
  wire         step_high;
  wire [  1:0] step_seg;
  wire [  1:0] step_pair;
  wire         step_end;
  wire         step_buf;
  /* verilator lint_off UNUSEDSIGNAL */  // the sequencer state is only watched by assertions
  wire         hist_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_search_hist u_hist (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .flush      (flush),
      .scs        (scs),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .in_tag     (in_tag),
      .buf_busy   (busy_reg),
      .job_start  (job_start),
      .job_buf    (job_buf),
      .overrun    (overrun),
      .busy       (hist_busy),
      .meta_valid (meta_valid),
      .meta_energy(meta_energy),
      .meta_tag   (meta_tag),
      .meta_buf   (meta_buf),
      .go         (go),
      .go_buf     (go_buf),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_live  (step_live),
      .step_row   (step_row),
      .step_first (step_first),
      .step_last  (step_last),
      .step_high  (step_high),
      .step_seg   (step_seg),
      .step_pair  (step_pair),
      .step_end   (step_end),
      .step_buf   (step_buf)
  );

  wire            sd_valid;
  wire [     4:0] sd_addr;
  wire [SD_W-1:0] sd_data;

  fi_search_psum u_psum (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .scs         (scs),
      .step_valid  (step_valid),
      .step_data   (step_data),
      .step_live   (step_live),
      .step_row    (step_row),
      .step_first  (step_first),
      .step_last   (step_last),
      .step_high   (step_high),
      .step_seg    (step_seg),
      .step_pair   (step_pair),
      .step_end    (step_end),
      .step_buf    (step_buf),
      .sd_valid    (sd_valid),
      .sd_addr     (sd_addr),
      .sd_data     (sd_data),
      .centre_valid(centre_valid),
      .centre_buf  (centre_buf),
      .centre_num  (centre_num)
  );

  // pair sums and differences, two windows of 16 (segment, pair) words
  wire            rd_en;
  wire [     4:0] rd_addr;
  wire [     1:0] rd_ant;
  wire [SD_W-1:0] rd_data;
  reg  [     1:0] fetch_ant_reg;

  fi_ram_1r1w #(
      .WIDTH (SD_W),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_pairs (
      .aclk   (aclk),
      .wr_en  (sd_valid),
      .wr_addr(sd_addr),
      .wr_data(sd_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  always @(posedge aclk) begin
    if (rd_en) begin
      fetch_ant_reg <= rd_ant;
    end
  end

  // rotation lanes, three for each N_ID2
  wire        load_next0;
  wire        load_next1;
  wire        frame_start;
  wire        r1_valid;
  wire [ 1:0] r1_kk;
  wire [ 2:0] r1_lane_valid;
  wire [ 2:0] r1_first;
  wire [ 2:0] r1_last;
  wire        r1_win_first;
  wire        r1_win_last;
  wire [53:0] r1_const;

  fi_search_seq u_seq (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .scs          (scs),
      .ready        (go_reg),
      .take         (take),
      .take_buf     (take_buf),
      .free         (free),
      .free_buf     (free_buf),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_ant       (rd_ant),
      .load_next0   (load_next0),
      .load_next1   (load_next1),
      .frame_start  (frame_start),
      .r1_valid     (r1_valid),
      .r1_kk        (r1_kk),
      .r1_lane_valid(r1_lane_valid),
      .r1_first     (r1_first),
      .r1_last      (r1_last),
      .r1_win_first (r1_win_first),
      .r1_win_last  (r1_win_last),
      .r1_const     (r1_const)
  );

  wire [      NID2-1:0] best_valid;
  wire [NID2*NUM_W-1:0] best_num;
  wire [    NID2*4-1:0] best_hyp;

  genvar u;
  generate
    for (u = 0; u < NID2; u = u + 1) begin : g_nid
      localparam [1:0] U = u;

      wire [3:0] word;

      assign word = {U, fetch_ant_reg};

      fi_search_rot u_rot (
          .aclk         (aclk),
          .aresetn      (aresetn),
          .flush        (flush),
          .fetch_data   (rd_data[word*OP_W+:OP_W]),
          .load_next0   (load_next0),
          .load_next1   (load_next1),
          .frame_start  (frame_start),
          .r1_valid     (r1_valid),
          .r1_kk        (r1_kk),
          .r1_lane_valid(r1_lane_valid),
          .r1_first     (r1_first),
          .r1_last      (r1_last),
          .r1_win_first (r1_win_first),
          .r1_win_last  (r1_win_last),
          .r1_const     (r1_const),
          .centre_num   (tail_centre_reg[u*NUM_W+:NUM_W]),
          .best_valid   (best_valid[u]),
          .best_num     (best_num[u*NUM_W+:NUM_W]),
          .best_hyp     (best_hyp[u*4+:4])
      );
    end
  endgenerate

  assign cand_valid  = &best_valid;
  assign cand_mark   = tail_mark_reg;
  assign cand_tag    = tail_tag_reg;
  assign cand_energy = tail_energy_reg;
  assign cand_num    = best_num;
  assign cand_hyp    = best_hyp;

endmodule
