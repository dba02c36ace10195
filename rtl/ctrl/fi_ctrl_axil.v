module fi_ctrl_axil (
    input wire aclk,
    input wire aresetn,
    input wire block,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire        wr_valid,
    output wire [15:0] wr_addr,
    output wire [31:0] wr_data,
    output wire        wr_full,
    input  wire        wr_done,
    input  wire        wr_error,

    output wire        rd_valid,
    output wire [15:0] rd_addr,
    input  wire [31:0] rd_data,
    input  wire        rd_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // write channel holding registers
  reg         aw_full_reg;
  reg  [15:0] aw_addr_reg;
  reg         w_full_reg;
  reg  [31:0] w_data_reg;
  reg         w_strb_full_reg;
  reg         wr_issued_reg;
  reg         bvalid_reg;
  reg  [ 1:0] bresp_reg;

  // read channel holding registers
  reg         ar_full_reg;
  reg  [15:0] ar_addr_reg;
  reg         rd_issued_reg;
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;
  reg  [ 1:0] rresp_reg;

  wire        aw_take;
  wire        w_take;
  wire        ar_take;
  wire        b_take;
  wire        r_take;

  // no handshake in reset or while blocked, valids included
  assign s_axil_awready = aresetn && !block && !aw_full_reg;
  assign s_axil_wready = aresetn && !block && !w_full_reg;
  assign s_axil_arready = aresetn && !block && !ar_full_reg;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign r_take = s_axil_rvalid && s_axil_rready;

  assign wr_valid = aw_full_reg && w_full_reg && !wr_issued_reg;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_full = w_strb_full_reg;

  assign rd_valid = ar_full_reg && !rd_issued_reg;
  assign rd_addr = ar_addr_reg;

  assign s_axil_bvalid = bvalid_reg && aresetn;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_rvalid = rvalid_reg && aresetn;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  // write path
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_full_reg     <= 1'b0;
      aw_addr_reg     <= 16'd0;
      w_full_reg      <= 1'b0;
      w_data_reg      <= 32'd0;
      w_strb_full_reg <= 1'b0;
      wr_issued_reg   <= 1'b0;
      bvalid_reg      <= 1'b0;
      bresp_reg       <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end
      if (w_take) begin
        w_full_reg      <= 1'b1;
        w_data_reg      <= s_axil_wdata;
        w_strb_full_reg <= (s_axil_wstrb == 4'hf);
      end
      if (wr_valid) begin
        wr_issued_reg <= 1'b1;
      end
      if (wr_done) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (b_take) begin
        bvalid_reg    <= 1'b0;
        aw_full_reg   <= 1'b0;
        w_full_reg    <= 1'b0;
        wr_issued_reg <= 1'b0;
      end
    end
  end

  // read path, answered in the cycle after issue
  always @(posedge aclk) begin
    if (!aresetn) begin
      ar_full_reg   <= 1'b0;
      ar_addr_reg   <= 16'd0;
      rd_issued_reg <= 1'b0;
      rvalid_reg    <= 1'b0;
      rdata_reg     <= 32'd0;
      rresp_reg     <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_full_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr;
      end
      if (rd_valid) begin
        rd_issued_reg <= 1'b1;
        rvalid_reg    <= 1'b1;
        rdata_reg     <= rd_error ? 32'd0 : rd_data;
        rresp_reg     <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end
      if (r_take) begin
        rvalid_reg    <= 1'b0;
        ar_full_reg   <= 1'b0;
        rd_issued_reg <= 1'b0;
      end
    end
  end

endmodule
