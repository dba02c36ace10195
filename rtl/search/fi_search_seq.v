module fi_search_seq (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        flush,
    input  wire        scs,
    input  wire [ 1:0] ready,
    output wire        take,
    output wire        take_buf,
    output wire        free,
    output wire        free_buf,
    output wire        rd_en,
    output wire [ 4:0] rd_addr,
    output wire [ 1:0] rd_ant,
    output wire        load_next0,
    output wire        load_next1,
    output wire        frame_start,
    output wire        r1_valid,
    output wire [ 1:0] r1_kk,
    output wire [ 2:0] r1_lane_valid,
    output wire [ 2:0] r1_first,
    output wire [ 2:0] r1_last,
    output wire        r1_win_first,
    output wire        r1_win_last,
    output wire [53:0] r1_const
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  `include "fi_search_rot_tbl.vh"

  // A frame is four cycles, k = 1..4, in which each of three lanes turns
  // one item. Items are numbered by segment, then antenna, then pair.
  reg  [1:0] state_reg;
  reg  [1:0] kk_reg;
  reg  [4:0] frame_reg;
  reg  [6:0] base_reg;
  reg        cur_buf_reg;
  reg        next_buf_reg;
  reg        cont_reg;
  reg        take_reg;

  wire [4:0] frame_last;
  wire [6:0] items;
  wire       last_frame;
  wire       ready_next;
  wire       run;

  assign frame_last = scs ? 5'd10 : 5'd21;
  assign items      = scs ? 7'd32 : 7'd64;
  assign last_frame = (frame_reg == frame_last);
  assign ready_next = ready[next_buf_reg];
  assign run        = (state_reg == ST_RUN);

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg    <= ST_IDLE;
      kk_reg       <= 2'd0;
      frame_reg    <= 5'd0;
      base_reg     <= 7'd0;
      cur_buf_reg  <= 1'b0;
      next_buf_reg <= 1'b0;
      cont_reg     <= 1'b0;
      take_reg     <= 1'b0;
    end else begin
      take_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          kk_reg <= 2'd0;
          if (ready_next) begin
            state_reg    <= ST_PRE;
            take_reg     <= 1'b1;
            next_buf_reg <= !next_buf_reg;
          end
        end
        ST_PRE: begin
          kk_reg <= kk_reg + 1'b1;
          if (kk_reg == 2'd3) begin
            state_reg   <= ST_RUN;
            frame_reg   <= 5'd0;
            base_reg    <= 7'd0;
            cur_buf_reg <= !next_buf_reg;
          end
        end
        default: begin
          kk_reg <= kk_reg + 1'b1;
          if (last_frame && (kk_reg == 2'd0) && ready_next) begin
            cont_reg     <= 1'b1;
            take_reg     <= 1'b1;
            next_buf_reg <= !next_buf_reg;
          end
          if (kk_reg == 2'd3) begin
            frame_reg <= frame_reg + 1'b1;
            base_reg  <= base_reg + 7'd3;
            if (last_frame) begin
              cont_reg    <= 1'b0;
              frame_reg   <= 5'd0;
              base_reg    <= 7'd0;
              cur_buf_reg <= !next_buf_reg;
              if (!cont_reg) begin
                state_reg <= ST_IDLE;
              end
            end
          end
        end
      endcase
    end
  end

  // operand fetch: lane j of the next frame is read at kk = j + 1
  wire       fetch_new;
  wire [6:0] fetch_item;
  wire       fetch;
  wire       fetch_buf;

  assign fetch_new = (state_reg == ST_PRE) || (run && last_frame);
  assign fetch_item = (fetch_new ? 7'd0 : base_reg + 7'd3) + {5'd0, kk_reg - 2'd1};
  assign fetch      = ((state_reg == ST_PRE) || (run && (!last_frame || cont_reg))) &&
      (kk_reg != 2'd0) && (fetch_item < items);
  assign fetch_buf = fetch_new ? !next_buf_reg : cur_buf_reg;

  assign rd_en = fetch;
  assign rd_addr    = scs ? {fetch_buf, fetch_item[4:3], 1'b0, fetch_item[0]} :
      {fetch_buf, fetch_item[5:4], fetch_item[1:0]};
  assign rd_ant = scs ? fetch_item[2:1] : fetch_item[3:2];
  assign load_next0 = (kk_reg == 2'd2);
  assign load_next1 = (kk_reg == 2'd3);
  assign frame_start = run && (kk_reg == 2'd0);

  // lanes of the frame, registered to line up with the operands
  reg            r1_valid_reg;
  reg     [ 1:0] r1_kk_reg;
  reg     [ 2:0] r1_lane_valid_reg;
  reg     [ 2:0] r1_first_reg;
  reg     [ 2:0] r1_last_reg;
  reg            r1_win_first_reg;
  reg            r1_win_last_reg;
  reg     [53:0] r1_const_reg;

  integer        j;
  reg     [ 6:0] item;
  reg     [ 5:0] pair;
  reg     [ 2:0] lane_valid;
  reg     [ 2:0] first;
  reg     [ 2:0] last;

  always @(*) begin
    for (j = 0; j < 3; j = j + 1) begin
      item = base_reg + j[6:0];
      pair[j*2+:2] = scs ? {1'b0, item[0]} : item[1:0];
      lane_valid[j] = item < items;
      first[j] = pair[j*2+:2] == 2'd0;
      last[j] = pair[j*2+:2] == (scs ? 2'd1 : 2'd3);
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= run;
    end
  end

  always @(posedge aclk) begin
    r1_kk_reg         <= kk_reg;
    r1_win_first_reg  <= (frame_reg == 5'd0);
    r1_win_last_reg   <= last_frame;
    r1_lane_valid_reg <= lane_valid;
    r1_first_reg      <= first;
    r1_last_reg       <= last;
    for (j = 0; j < 3; j = j + 1) begin
      r1_const_reg[j*18+:18] <= fi_sign_mag(srch_rot_entry({scs, kk_reg, pair[j*2+:2]}));
    end
  end

  // {Z, C} as sign and magnitude each, for the unsigned multipliers
  function [17:0] fi_sign_mag;
    input [17:0] entry;
    reg [8:0] c;
    reg [8:0] z;
    begin
      c = entry[8:0];
      z = entry[17:9];
      fi_sign_mag = {z[8], z[8] ? 8'd0 - z[7:0] : z[7:0], c[8], c[8] ? 8'd0 - c[7:0] : c[7:0]};
    end
  endfunction

  assign take          = take_reg;
  assign take_buf      = !next_buf_reg;
  assign free          = run && last_frame && (kk_reg == 2'd0);
  assign free_buf      = cur_buf_reg;
  assign r1_valid      = r1_valid_reg;
  assign r1_kk         = r1_kk_reg;
  assign r1_lane_valid = r1_lane_valid_reg;
  assign r1_first      = r1_first_reg;
  assign r1_last       = r1_last_reg;
  assign r1_win_first  = r1_win_first_reg;
  assign r1_win_last   = r1_win_last_reg;
  assign r1_const      = r1_const_reg;

endmodule
