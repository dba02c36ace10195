module fi_fft_stage #(
    parameter WIDTH      = 16,
    parameter DELAY_LOG2 = 11
) (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   flush,
    input  wire                   restart,
    input  wire                   entry,
    input  wire                   trivial,
    input  wire                   in_valid,
    input  wire                   in_tag,
    input  wire [    8*WIDTH-1:0] in_data,
    output wire                   out_valid,
    output wire                   out_tag,
    output wire [8*(WIDTH+1)-1:0] out_data,
    output wire [ DELAY_LOG2+1:0] out_pos
);

  localparam NCOMP = 8;
  localparam OUT_W = WIDTH + 1;
  localparam LINE_W = NCOMP * OUT_W;
  localparam COUNT_W = DELAY_LOG2 + 2;
  localparam DELAY = 1 << DELAY_LOG2;
  localparam FLOP_LIMIT = 4096;
  localparam USE_RAM = (DELAY * LINE_W > FLOP_LIMIT) ? 1 : 0;
  localparam [COUNT_W-1:0] DELAY_COUNT = DELAY;

  reg  [COUNT_W-1:0] count_reg;

  wire               second;
  wire               rotate;
  wire [ LINE_W-1:0] pop_data;
  reg  [ LINE_W-1:0] push_data;
  reg  [ LINE_W-1:0] result;

  assign second = count_reg[DELAY_LOG2];
  assign rotate = trivial && second && count_reg[DELAY_LOG2+1];

  // position counter. A later stage sees its first sample after the delays of
  // the stages before it, N - 2D samples, so its count starts at 2D modulo 4D.
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (restart) begin
      count_reg <= {!entry, {(COUNT_W - 1) {1'b0}}};
    end else if (in_valid) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  // butterfly, with b replaced by -j b in the last quarter of a trivial stage
  integer ant;
  reg signed [OUT_W-1:0] a_re;
  reg signed [OUT_W-1:0] a_im;
  reg signed [OUT_W-1:0] x_re;
  reg signed [OUT_W-1:0] x_im;
  reg signed [OUT_W-1:0] b_re;
  reg signed [OUT_W-1:0] sum_re;
  reg signed [OUT_W-1:0] sum_im;
  reg signed [OUT_W-1:0] diff_re;
  reg signed [OUT_W-1:0] diff_im;

  always @(*) begin
    push_data = {LINE_W{1'b0}};
    result    = {LINE_W{1'b0}};
    for (ant = 0; ant < 4; ant = ant + 1) begin
      a_re = pop_data[(2*ant)*OUT_W+:OUT_W];
      a_im = pop_data[(2*ant+1)*OUT_W+:OUT_W];
      x_re = {in_data[(2*ant+1)*WIDTH-1], in_data[(2*ant)*WIDTH+:WIDTH]};
      x_im = {in_data[(2*ant+2)*WIDTH-1], in_data[(2*ant+1)*WIDTH+:WIDTH]};
      b_re = rotate ? x_im : x_re;
      sum_re = a_re + b_re;
      diff_re = a_re - b_re;
      sum_im = rotate ? (a_im - x_re) : (a_im + x_im);
      diff_im = rotate ? (a_im + x_re) : (a_im - x_im);
      if (second) begin
        push_data[(2*ant)*OUT_W+:OUT_W]   = diff_re;
        push_data[(2*ant+1)*OUT_W+:OUT_W] = diff_im;
        result[(2*ant)*OUT_W+:OUT_W]      = sum_re;
        result[(2*ant+1)*OUT_W+:OUT_W]    = sum_im;
      end else begin
        push_data[(2*ant)*OUT_W+:OUT_W]   = x_re;
        push_data[(2*ant+1)*OUT_W+:OUT_W] = x_im;
        result[(2*ant)*OUT_W+:OUT_W]      = a_re;
        result[(2*ant+1)*OUT_W+:OUT_W]    = a_im;
      end
    end
  end

  // delay line
  generate
    if (USE_RAM) begin : g_ram
      fi_fft_delay #(
          .WIDTH     (LINE_W),
          .DELAY_LOG2(DELAY_LOG2)
      ) u_delay (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .flush    (flush),
          .push     (in_valid),
          .index    (count_reg[DELAY_LOG2-1:0]),
          .push_data(push_data),
          .pop_data (pop_data)
      );
    end else begin : g_flop
      reg [LINE_W-1:0] line_reg[0:DELAY-1];
      integer tap;

      always @(posedge aclk) begin
        if (in_valid) begin
          for (tap = DELAY - 1; tap > 0; tap = tap - 1) begin
            line_reg[tap] <= line_reg[tap-1];
          end
          line_reg[0] <= push_data;
        end
      end

      assign pop_data = line_reg[DELAY-1];
    end
  endgenerate

  // output
  reg               out_valid_reg;
  reg               out_tag_reg;
  reg [ LINE_W-1:0] out_data_reg;
  reg [COUNT_W-1:0] out_pos_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      out_valid_reg <= 1'b0;
      out_tag_reg   <= 1'b0;
    end else begin
      out_valid_reg <= in_valid;
      out_tag_reg   <= in_valid && in_tag;
    end
  end

  always @(posedge aclk) begin
    if (in_valid) begin
      out_data_reg <= result;
      out_pos_reg  <= count_reg - DELAY_COUNT;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_tag   = out_tag_reg;
  assign out_data  = out_data_reg;
  assign out_pos   = out_pos_reg;

endmodule
