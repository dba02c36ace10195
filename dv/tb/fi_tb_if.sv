interface fi_tb_if (
    input logic aclk
);
  logic                                         aresetn;

  logic            [                 3:0]       rx_tvalid;
  logic            [                 3:0]       rx_tready;
  logic            [                 3:0][31:0] rx_tdata;

  logic                                         awvalid;
  logic                                         awready;
  logic            [                15:0]       awaddr;
  logic                                         wvalid;
  logic                                         wready;
  logic            [                31:0]       wdata;
  logic            [                 3:0]       wstrb;
  logic                                         bvalid;
  logic                                         bready;
  logic            [                 1:0]       bresp;
  logic                                         arvalid;
  logic                                         arready;
  logic            [                15:0]       araddr;
  logic                                         rvalid;
  logic                                         rready;
  logic            [                31:0]       rdata;
  logic            [                 1:0]       rresp;

  logic                                         irq_event;
  logic                                         irq_error;

  logic                                         eq_tvalid;
  logic                                         eq_tready;
  logic            [  `FI_EQ_TDATA_W-1:0]       eq_tdata;
  logic            [  `FI_EQ_TUSER_W-1:0]       eq_tuser;
  logic                                         eq_tlast;

  logic                                         pbch_tvalid;
  logic                                         pbch_tready;
  logic            [`FI_PBCH_TDATA_W-1:0]       pbch_tdata;
  logic            [`FI_PBCH_TUSER_W-1:0]       pbch_tuser;
  logic                                         pbch_tlast;

  logic                                         meas_tvalid;
  logic                                         meas_tready;
  logic            [                31:0]       meas_tdata;
  logic                                         meas_tlast;

  // internal events for the latency breakdown
  logic                                         page_start_valid;
  logic            [      `FI_PAGE_W-1:0]       page_start_page;
  logic            [       `FI_SYM_W-1:0]       page_start_sym;
  logic                                         page_written_valid;
  logic            [      `FI_PAGE_W-1:0]       page_written_page;
  logic                                         ls_wi_taken;
  logic                                         ls_done_valid;
  logic                                         eq_wi_taken;

  // vectors leaving fi_ingress, to tell which ones a flush covered
  logic                                         sv_valid;
  logic            [       `FI_IDX_W-1:0]       sv_index;

  // free-running cycle count for logs and deadlines
  longint unsigned                              cycle;
endinterface
