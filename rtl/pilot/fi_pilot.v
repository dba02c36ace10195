`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_pilot (
    input  wire                     aclk,
    input  wire                     aresetn,
    input  wire                     flush,
    input  wire                     setup_valid,
    output wire                     setup_ready,
    input  wire [3*`FI_CINIT_W-1:0] setup_cinit,
    input  wire [             15:0] setup_start,
    /* verilator lint_off UNUSEDSIGNAL */  // the no-data bits do not shape the stream
    input  wire [             15:0] setup_pattern,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             23:0] setup_ports,
    input  wire [     `FI_SC_W-1:0] setup_nsc,
    output wire                     pil_valid,
    input  wire                     pil_ready,
    output wire [    `FI_PIL_W-1:0] pil_data
);

  localparam NGROUP = 3;
  localparam NBANK = 2;
  localparam NGEN = NGROUP * NBANK;

  // setup banks
  reg     [   NBANK-1:0] full_reg;
  reg                    wr_bank_reg;
  reg                    rd_bank_reg;
  reg     [        11:0] pattern_reg    [0:NBANK-1];
  reg     [        23:0] ports_reg      [0:NBANK-1];
  reg     [`FI_SC_W-1:0] nsc_reg        [0:NBANK-1];
  reg     [   NBANK-1:0] lead_reg;
  reg                    partner_reg;
  reg     [    NGEN-1:0] primed_reg;
  reg     [    NGEN-1:0] prime_sent_reg;
  reg     [    NGEN-1:0] parity_reg;

  // stream position
  reg     [`FI_SC_W-1:0] index_reg;
  reg     [         2:0] phase_reg;

  wire                   run;
  wire                   setup_fire;
  wire                   pil_fire;
  wire    [    NGEN-1:0] gen_load_ready;
  wire    [    NGEN-1:0] gen_busy;
  wire    [    NGEN-1:0] gen_out_valid;
  wire    [  2*NGEN-1:0] gen_bits;
  reg     [    NGEN-1:0] gen_load;
  reg     [    NGEN-1:0] gen_step;
  wire                   bank_ready;

  // active pattern
  wire    [        11:0] pattern;
  wire    [        23:0] ports;
  wire                   pair;
  wire    [         2:0] spacing;
  wire    [         2:0] offset;
  wire    [         1:0] gstep;
  wire    [         1:0] ngroup;
  wire                   fcc;
  wire                   unit_pair;
  wire                   lead;
  wire                   other_bank;
  wire                   rd_primed;
  wire                   other_primed;
  wire                   streaming;
  wire                   last;

  reg     [  NGROUP-1:0] hit;
  reg     [         3:0] group_phase;
  reg                    pilot;
  reg     [         1:0] group;
  reg     [         1:0] qpsk;
  reg     [         1:0] qpsk1;
  reg                    kprime;
  reg     [         3:0] neg0;
  reg     [         3:0] neg1;

  integer                g;
  integer                g_1;
  integer                g_2;
  integer                bank;
  integer                layer;

  assign run = aresetn && !flush;

  // a bank is filled when it is empty and its generators can load
  assign bank_ready = !full_reg[wr_bank_reg] &&
      (wr_bank_reg ? &gen_load_ready[NGEN-1:NGROUP] : &gen_load_ready[NGROUP-1:0]);
  assign setup_ready = run && bank_ready;
  assign setup_fire = setup_valid && setup_ready;

  assign pattern = pattern_reg[rd_bank_reg];
  assign ports = ports_reg[rd_bank_reg];
  assign pair = pattern[`FI_PW_PAIR];
  assign spacing = pattern[`FI_PW_SPACING_LSB+:3];
  assign offset = pattern[`FI_PW_OFFSET_LSB+:3];
  assign gstep = pattern[`FI_PW_GSTEP_LSB+:2];
  assign ngroup = pattern[`FI_PW_NGROUP_LSB+:2];
  assign fcc = pattern[11];
  assign unit_pair = pair || fcc;

  // a double-symbol pair takes two setups, the second symbol's c_init into the other bank, and
  // both banks then stream together
  assign lead = lead_reg[rd_bank_reg];
  assign other_bank = !rd_bank_reg;
  assign rd_primed = rd_bank_reg ? &primed_reg[NGEN-1:NGROUP] : &primed_reg[NGROUP-1:0];
  assign other_primed = other_bank ? &primed_reg[NGEN-1:NGROUP] : &primed_reg[NGROUP-1:0];
  assign streaming = full_reg[rd_bank_reg] && rd_primed &&
      (!lead || (full_reg[other_bank] && other_primed));
  assign last = (index_reg == nsc_reg[rd_bank_reg] - 1'b1);

  assign pil_valid = run && streaming;
  assign pil_fire = pil_valid && pil_ready;

  // element of the current subcarrier
  always @(*) begin
    hit = {NGROUP{1'b0}};
    for (g = 0; g < NGROUP; g = g + 1) begin
      group_phase = {1'b0, offset} + g[3:0] * {2'b00, gstep};
      if (g < ngroup) begin
        if (pair) begin
          hit[g] = ({1'b0, phase_reg} == group_phase) || ({1'b0, phase_reg} == group_phase + 4'd1);
        end else begin
          hit[g] = ({1'b0, phase_reg} == group_phase);
        end
      end
    end

    pilot = |hit;
    if (hit[0]) begin
      group = 2'd0;
    end else if (hit[1]) begin
      group = 2'd1;
    end else begin
      group = 2'd2;
    end

    qpsk   = gen_bits[2*(rd_bank_reg*NGROUP+group)+:2];
    qpsk1  = lead ? gen_bits[2*(other_bank*NGROUP+group)+:2] : qpsk;
    kprime = unit_pair && parity_reg[rd_bank_reg*NGROUP+group];

    for (layer = 0; layer < `FI_NLAYER; layer = layer + 1) begin
      neg0[layer] = ports[`FI_D_LMAP_LSB+4*layer+2] && kprime;
      neg1[layer] = neg0[layer] ^ ports[`FI_D_LMAP_LSB+4*layer+3];
    end
  end

  assign pil_data = {qpsk1, last, neg1, neg0, kprime, qpsk, group, pilot};

  // generator loads and steps
  always @(*) begin
    for (bank = 0; bank < NBANK; bank = bank + 1) begin
      for (g_1 = 0; g_1 < NGROUP; g_1 = g_1 + 1) begin
        gen_load[bank*NGROUP+g_1] = setup_fire && (wr_bank_reg == bank[0]);
        gen_step[bank*NGROUP+g_1] = 1'b0;
        if (full_reg[bank] && !primed_reg[bank*NGROUP+g_1] && !prime_sent_reg[bank*NGROUP+g_1] &&
            !gen_busy[bank*NGROUP+g_1]) begin
          gen_step[bank*NGROUP+g_1] = 1'b1;
        end
        if (pil_fire && pilot && ((rd_bank_reg == bank[0]) || lead) && (group == g_1[1:0])) begin
          gen_step[bank*NGROUP+g_1] = 1'b1;
        end
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < NGEN; k = k + 1) begin : g_gen
      fi_gold u_gold (
          .aclk       (aclk),
          .aresetn    (aresetn),
          .load_valid (gen_load[k]),
          .load_ready (gen_load_ready[k]),
          .load_cinit (setup_cinit[(k%NGROUP)*`FI_CINIT_W+:`FI_CINIT_W]),
          .load_offset(setup_start),
          .busy       (gen_busy[k]),
          .step       (gen_step[k]),
          .out_bits   (gen_bits[2*k+:2]),
          .out_valid  (gen_out_valid[k])
      );
    end
  endgenerate

  // bank fields
  always @(posedge aclk) begin
    if (setup_fire) begin
      pattern_reg[wr_bank_reg] <= {setup_pattern[`FI_PW_FCC], setup_pattern[10:0]};
      ports_reg[wr_bank_reg]   <= setup_ports;
      nsc_reg[wr_bank_reg]     <= setup_nsc;
    end
  end

  // bank state and stream position
  always @(posedge aclk) begin
    if (!run) begin
      full_reg       <= {NBANK{1'b0}};
      wr_bank_reg    <= 1'b0;
      rd_bank_reg    <= 1'b0;
      partner_reg    <= 1'b0;
      lead_reg       <= {NBANK{1'b0}};
      primed_reg     <= {NGEN{1'b0}};
      prime_sent_reg <= {NGEN{1'b0}};
      parity_reg     <= {NGEN{1'b0}};
      index_reg      <= {`FI_SC_W{1'b0}};
      phase_reg      <= 3'd0;
    end else begin
      for (g_2 = 0; g_2 < NGEN; g_2 = g_2 + 1) begin
        if (gen_load[g_2]) begin
          primed_reg[g_2]     <= 1'b0;
          prime_sent_reg[g_2] <= 1'b0;
          parity_reg[g_2]     <= setup_start[0];
        end else begin
          if (gen_out_valid[g_2]) begin
            primed_reg[g_2] <= 1'b1;
          end
          if (gen_step[g_2]) begin
            prime_sent_reg[g_2] <= 1'b1;
          end
        end
      end

      if (setup_fire) begin
        full_reg[wr_bank_reg] <= 1'b1;
        wr_bank_reg           <= !wr_bank_reg;
        partner_reg           <= setup_pattern[`FI_PW_DOUBLE] && !partner_reg;
        lead_reg[wr_bank_reg] <= setup_pattern[`FI_PW_DOUBLE] && !partner_reg;
      end

      if (pil_fire) begin
        if (pilot) begin
          parity_reg[rd_bank_reg*NGROUP+group] <= !parity_reg[rd_bank_reg*NGROUP+group];
        end
        if (last) begin
          full_reg[rd_bank_reg] <= 1'b0;
          if (lead) begin
            full_reg[other_bank] <= 1'b0;
          end else begin
            rd_bank_reg <= !rd_bank_reg;
          end
          index_reg <= {`FI_SC_W{1'b0}};
          phase_reg <= 3'd0;
        end else begin
          index_reg <= index_reg + 1'b1;
          if (phase_reg == spacing - 3'd1) begin
            phase_reg <= 3'd0;
          end else begin
            phase_reg <= phase_reg + 3'd1;
          end
        end
      end
    end
  end

endmodule
