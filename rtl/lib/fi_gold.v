module fi_gold (
    input  wire        aclk,
    input  wire        aresetn,
    input  wire        load_valid,
    output wire        load_ready,
    input  wire [30:0] load_cinit,
    input  wire [15:0] load_offset,
    output wire        busy,
    input  wire        step,
    output wire [ 1:0] out_bits,
    output wire        out_valid
);

  localparam NSTATE = 31;
  localparam MATRIX_W = NSTATE * NSTATE;
  localparam OFFSET_W = 16;
  localparam NJUMP = OFFSET_W + 1;
  localparam JUMP_W = 5;
  localparam [NSTATE-1:0] X1_SEED = {{(NSTATE - 1) {1'b0}}, 1'b1};
  localparam [JUMP_W-1:0] LAST_JUMP = NJUMP - 1;

  `include "fi_gold_jump_tbl.vh"

  wire [NJUMP*MATRIX_W-1:0] x1_jumps;
  wire [NJUMP*MATRIX_W-1:0] x2_jumps;

  // matrix 0 is the Nc advance, matrix k the advance by 2^k
  assign x1_jumps = {
    GOLD_X1_JUMP_16,
    GOLD_X1_JUMP_15,
    GOLD_X1_JUMP_14,
    GOLD_X1_JUMP_13,
    GOLD_X1_JUMP_12,
    GOLD_X1_JUMP_11,
    GOLD_X1_JUMP_10,
    GOLD_X1_JUMP_9,
    GOLD_X1_JUMP_8,
    GOLD_X1_JUMP_7,
    GOLD_X1_JUMP_6,
    GOLD_X1_JUMP_5,
    GOLD_X1_JUMP_4,
    GOLD_X1_JUMP_3,
    GOLD_X1_JUMP_2,
    GOLD_X1_JUMP_1,
    GOLD_X1_JUMP_0
  };

  assign x2_jumps = {
    GOLD_X2_JUMP_16,
    GOLD_X2_JUMP_15,
    GOLD_X2_JUMP_14,
    GOLD_X2_JUMP_13,
    GOLD_X2_JUMP_12,
    GOLD_X2_JUMP_11,
    GOLD_X2_JUMP_10,
    GOLD_X2_JUMP_9,
    GOLD_X2_JUMP_8,
    GOLD_X2_JUMP_7,
    GOLD_X2_JUMP_6,
    GOLD_X2_JUMP_5,
    GOLD_X2_JUMP_4,
    GOLD_X2_JUMP_3,
    GOLD_X2_JUMP_2,
    GOLD_X2_JUMP_1,
    GOLD_X2_JUMP_0
  };

  reg     [  NSTATE-1:0] x1_reg;
  reg     [  NSTATE-1:0] x1_next;
  reg     [  NSTATE-1:0] x2_reg;
  reg     [  NSTATE-1:0] x2_next;
  reg     [   NJUMP-1:0] jump_mask_reg;
  reg     [   NJUMP-1:0] jump_mask_next;
  reg     [  JUMP_W-1:0] jump_reg;
  reg     [  JUMP_W-1:0] jump_next;
  reg                    busy_reg;
  reg                    busy_next;
  reg                    load_ready_reg;
  reg                    out_valid_reg;
  reg     [         1:0] out_bits_reg;

  wire                   load_fire;
  wire                   step_fire;
  wire    [MATRIX_W-1:0] x1_matrix;
  wire    [MATRIX_W-1:0] x2_matrix;
  reg     [  NSTATE-1:0] x1_jumped;
  reg     [  NSTATE-1:0] x2_jumped;
  wire    [  NSTATE-1:0] x1_stepped;
  wire    [  NSTATE-1:0] x2_stepped;

  integer                row;

  assign load_fire = load_valid && load_ready_reg;
  assign step_fire = step && !busy_reg && !load_fire;

  // jump by the selected matrix
  assign x1_matrix = x1_jumps[jump_reg*MATRIX_W+:MATRIX_W];
  assign x2_matrix = x2_jumps[jump_reg*MATRIX_W+:MATRIX_W];

  always @(*) begin
    for (row = 0; row < NSTATE; row = row + 1) begin
      x1_jumped[row] = ^(x1_matrix[row*NSTATE+:NSTATE] & x1_reg);
      x2_jumped[row] = ^(x2_matrix[row*NSTATE+:NSTATE] & x2_reg);
    end
  end

  // two steps of each m-sequence
  assign x1_stepped = {x1_reg[4] ^ x1_reg[1], x1_reg[3] ^ x1_reg[0], x1_reg[NSTATE-1:2]};
  assign x2_stepped = {
    x2_reg[4] ^ x2_reg[3] ^ x2_reg[2] ^ x2_reg[1],
    x2_reg[3] ^ x2_reg[2] ^ x2_reg[1] ^ x2_reg[0],
    x2_reg[NSTATE-1:2]
  };

  always @(*) begin
    x1_next        = x1_reg;
    x2_next        = x2_reg;
    jump_mask_next = jump_mask_reg;
    jump_next      = jump_reg;
    busy_next      = busy_reg;

    if (load_fire) begin
      x1_next        = X1_SEED;
      x2_next        = load_cinit;
      jump_mask_next = {load_offset, 1'b1};
      jump_next      = {JUMP_W{1'b0}};
      busy_next      = 1'b1;
    end else if (busy_reg) begin
      if (jump_mask_reg[0]) begin
        x1_next = x1_jumped;
        x2_next = x2_jumped;
      end
      jump_mask_next = {1'b0, jump_mask_reg[NJUMP-1:1]};
      jump_next      = jump_reg + 1'b1;
      if (jump_reg == LAST_JUMP) begin
        busy_next = 1'b0;
      end
    end else if (step_fire) begin
      x1_next = x1_stepped;
      x2_next = x2_stepped;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      x1_reg         <= X1_SEED;
      x2_reg         <= {NSTATE{1'b0}};
      jump_mask_reg  <= {NJUMP{1'b0}};
      jump_reg       <= {JUMP_W{1'b0}};
      busy_reg       <= 1'b0;
      load_ready_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_bits_reg   <= 2'b00;
    end else begin
      x1_reg         <= x1_next;
      x2_reg         <= x2_next;
      jump_mask_reg  <= jump_mask_next;
      jump_reg       <= jump_next;
      busy_reg       <= busy_next;
      load_ready_reg <= !busy_next;
      out_valid_reg  <= step_fire;
      if (step_fire) begin
        out_bits_reg <= {x1_reg[1] ^ x2_reg[1], x1_reg[0] ^ x2_reg[0]};
      end
    end
  end

  assign load_ready = load_ready_reg;
  assign busy       = busy_reg;
  assign out_bits   = out_bits_reg;
  assign out_valid  = out_valid_reg;

endmodule
