`include "fi_defs.vh"
`include "fi_fft_defs.vh"

module fi_fft_sdf (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      flush,
    input  wire                      restart,
    input  wire [`FI_FFT_LOG2_W-1:0] log2,
    input  wire                      in_valid,
    input  wire                      in_tag,
    input  wire [     `FI_VEC_W-1:0] in_data,
    output wire                      out_valid,
    output wire                      out_tag,
    output wire [ 8*`FI_FFT_Y_W-1:0] out_data
);

  localparam NSTAGE = 12;
  localparam NCOMP = 8;
  localparam IQ_W = 16;
  localparam OUT_W = `FI_FFT_Y_W;
  localparam LINK_W = NCOMP * OUT_W;
  localparam LAST_INJECT = 4;
  localparam [3:0] LOG2_MAX = 4'd12;

  // input width of each stage, see the format table of the numerics
  function integer stage_width;
    input integer stage;
    begin
      case (stage)
        0: stage_width = 16;
        1: stage_width = 17;
        2: stage_width = 18;
        3: stage_width = 19;
        4: stage_width = 19;
        5: stage_width = 20;
        6: stage_width = 20;
        7: stage_width = 21;
        8: stage_width = 21;
        9: stage_width = 22;
        10: stage_width = 22;
        default: stage_width = 23;
      endcase
    end
  endfunction

  // left shift of a sample entering at a stage
  function integer inject_shift;
    input integer stage;
    begin
      case (stage)
        0: inject_shift = 0;
        1: inject_shift = 1;
        2: inject_shift = 1;
        default: inject_shift = 2;
      endcase
    end
  endfunction

  wire [                  3:0] first;
  wire [             NSTAGE:0] link_valid;
  wire [             NSTAGE:0] link_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // every link is as wide as the widest stage
  wire [(NSTAGE+1)*LINK_W-1:0] link_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign first = LOG2_MAX - log2;

  genvar h;
  genvar c;
  generate
    for (h = 0; h < NSTAGE; h = h + 1) begin : g_stage
      localparam IN_W = stage_width(h);
      localparam [3:0] STAGE_ID = h;

      wire                      stage_valid;
      wire                      stage_tag;
      wire [    NCOMP*IN_W-1:0] stage_data;
      wire                      bf_valid;
      wire                      bf_tag;
      wire [NCOMP*(IN_W+1)-1:0] bf_data;
      wire [          11-h+1:0] bf_pos;
      wire                      trivial;

      assign trivial = (h % 2 == 1) && (first != STAGE_ID);

      // entry point
      if (h <= LAST_INJECT) begin : g_entry
        wire                  entry;
        wire [NCOMP*IN_W-1:0] inject;

        assign entry = (first == STAGE_ID);

        for (c = 0; c < NCOMP; c = c + 1) begin : g_comp
          if (IN_W == IQ_W) begin : g_same
            assign inject[c*IN_W+:IN_W] = in_data[c*IQ_W+:IQ_W];
          end else begin : g_wide
            localparam SHIFT = inject_shift(h);
            localparam EXTEND = IN_W - IQ_W - SHIFT;

            assign inject[c*IN_W+:IN_W] = {
              {EXTEND{in_data[(c+1)*IQ_W-1]}}, in_data[c*IQ_W+:IQ_W], {SHIFT{1'b0}}
            };
          end
        end

        assign stage_valid = entry ? in_valid : link_valid[h];
        assign stage_tag   = entry ? in_tag : link_tag[h];
        assign stage_data  = entry ? inject : link_data[h*LINK_W+:NCOMP*IN_W];
      end else begin : g_chain
        assign stage_valid = link_valid[h];
        assign stage_tag   = link_tag[h];
        assign stage_data  = link_data[h*LINK_W+:NCOMP*IN_W];
      end

      fi_fft_stage #(
          .WIDTH     (IN_W),
          .DELAY_LOG2(11 - h)
      ) u_stage (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .flush    (flush),
          .restart  (restart),
          .entry    (first == STAGE_ID),
          .trivial  (trivial),
          .in_valid (stage_valid),
          .in_tag   (stage_tag),
          .in_data  (stage_data),
          .out_valid(bf_valid),
          .out_tag  (bf_tag),
          .out_data (bf_data),
          .out_pos  (bf_pos)
      );

      // twiddle after every odd stage up to 9
      if ((h % 2 == 1) && (h <= 9)) begin : g_twiddle
        localparam NEXT_W = stage_width(h + 1);

        fi_fft_twiddle #(
            .STAGE(h),
            .IN_W (IN_W + 1),
            .OUT_W(NEXT_W)
        ) u_twiddle (
            .aclk     (aclk),
            .aresetn  (aresetn),
            .flush    (flush),
            .single   (first == STAGE_ID),
            .in_valid (bf_valid),
            .in_tag   (bf_tag),
            .in_pos   (bf_pos),
            .in_data  (bf_data),
            .out_valid(link_valid[h+1]),
            .out_tag  (link_tag[h+1]),
            .out_data (link_data[(h+1)*LINK_W+:NCOMP*NEXT_W])
        );

        if (NEXT_W < OUT_W) begin : g_pad
          assign link_data[(h+1)*LINK_W+NCOMP*NEXT_W+:LINK_W-NCOMP*NEXT_W] = {(LINK_W - NCOMP * NEXT_W) {1'b0}};
        end
      end else begin : g_direct
        /* verilator lint_off UNUSEDSIGNAL */  // positions are used only ahead of a twiddle
        wire [11-h+1:0] unused_pos;
        /* verilator lint_on UNUSEDSIGNAL */

        assign unused_pos = bf_pos;
        assign link_valid[h+1] = bf_valid;
        assign link_tag[h+1] = bf_tag;
        assign link_data[(h+1)*LINK_W+:NCOMP*(IN_W+1)] = bf_data;

        if (IN_W + 1 < OUT_W) begin : g_pad
          assign link_data[(h+1)*LINK_W+NCOMP*(IN_W+1)+:LINK_W-NCOMP*(IN_W+1)] = {(LINK_W - NCOMP * (IN_W + 1)) {1'b0}};
        end
      end
    end
  endgenerate

  // stage 0 is fed only at its entry point
  assign link_valid[0] = 1'b0;
  assign link_tag[0] = 1'b0;
  assign link_data[LINK_W-1:0] = {LINK_W{1'b0}};

  assign out_valid = link_valid[NSTAGE];
  assign out_tag = link_tag[NSTAGE];
  assign out_data = link_data[NSTAGE*LINK_W+:LINK_W];

endmodule
