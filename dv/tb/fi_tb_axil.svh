// axi4-lite master with random channel delays
class fi_axil;
  vif_t vif;
  fi_rng rng;
  int max_delay = 2;
  int timeout = 5000;
  semaphore lock;
  int writes = 0;
  int reads = 0;

  bit dry;  // answer every access at once without the bus, to exercise a test's model alone

  function new(vif_t vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    lock = new(1);
    dry = $test$plusargs("dry");
  endfunction

  task automatic idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
  endtask

  // a handshake at an edge in reset is an error on either side
  task automatic watch();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn) continue;
      if (vif.awvalid && vif.awready) fi_log::error("axi4-lite write address taken in reset");
      if (vif.wvalid && vif.wready) fi_log::error("axi4-lite write data taken in reset");
      if (vif.bvalid && vif.bready) fi_log::error("axi4-lite write response taken in reset");
      if (vif.arvalid && vif.arready) fi_log::error("axi4-lite read address taken in reset");
      if (vif.rvalid && vif.rready) fi_log::error("axi4-lite read response taken in reset");
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge vif.aclk);
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hf);
    int aw_delay = rng.range(0, max_delay);
    int w_delay = rng.range(0, max_delay);
    int b_delay = rng.range(0, max_delay);
    bit ok = 1;
    if (dry) begin
      resp = 2'b00;
      @(posedge vif.aclk);
      return;
    end
    lock.get(1);
    fork
      begin
        int n = 0;
        if (aw_delay > 0) wait_cycles(aw_delay);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        @(posedge vif.aclk);
        while (!vif.awready && n < timeout) begin
          @(posedge vif.aclk);
          n++;
        end
        if (n >= timeout) ok = 0;
        vif.awvalid <= 1'b0;
      end
      begin
        int n = 0;
        if (w_delay > 0) wait_cycles(w_delay);
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        @(posedge vif.aclk);
        while (!vif.wready && n < timeout) begin
          @(posedge vif.aclk);
          n++;
        end
        if (n >= timeout) ok = 0;
        vif.wvalid <= 1'b0;
      end
    join
    resp = 2'b11;
    if (ok) begin
      int n = 0;
      if (b_delay > 0) wait_cycles(b_delay);
      vif.bready <= 1'b1;
      @(posedge vif.aclk);
      while (!vif.bvalid && n < timeout) begin
        @(posedge vif.aclk);
        n++;
      end
      if (n >= timeout) ok = 0;
      else resp = vif.bresp;
      vif.bready <= 1'b0;
    end
    if (!ok) fi_log::fatal($sformatf("axil write %04h timed out", addr));
    writes++;
    lock.put(1);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int ar_delay = rng.range(0, max_delay);
    int r_delay = rng.range(0, max_delay);
    int n = 0;
    bit ok = 1;
    if (dry) begin
      data = 0;
      resp = 2'b00;
      @(posedge vif.aclk);
      return;
    end
    lock.get(1);
    if (ar_delay > 0) wait_cycles(ar_delay);
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    @(posedge vif.aclk);
    while (!vif.arready && n < timeout) begin
      @(posedge vif.aclk);
      n++;
    end
    if (n >= timeout) ok = 0;
    vif.arvalid <= 1'b0;
    data = 32'hdeadbeef;
    resp = 2'b11;
    if (ok) begin
      n = 0;
      if (r_delay > 0) wait_cycles(r_delay);
      vif.rready <= 1'b1;
      @(posedge vif.aclk);
      while (!vif.rvalid && n < timeout) begin
        @(posedge vif.aclk);
        n++;
      end
      if (n >= timeout) ok = 0;
      else begin
        data = vif.rdata;
        resp = vif.rresp;
      end
      vif.rready <= 1'b0;
    end
    if (!ok) fi_log::fatal($sformatf("axil read %04h timed out", addr));
    reads++;
    lock.put(1);
  endtask

  // writes that must succeed
  task automatic wr(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    fi_log::check(resp == 2'b00, $sformatf("write %04h=%08h got bresp %0d", addr, data, resp));
  endtask

  task automatic rd(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    fi_log::check(resp == 2'b00, $sformatf("read %04h got rresp %0d", addr, resp));
  endtask
endclass
