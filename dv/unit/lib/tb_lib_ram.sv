module lib_ram_case #(
    parameter bit          TWO_PORT = 1'b0,
    parameter int          WIDTH    = 32,
    parameter int          DEPTH    = 64,
    parameter int          ADDR_W   = 6,
    parameter int unsigned SEED     = 1,
    parameter string       NAME     = "ram",
    parameter int          KIND     = -1,
    parameter int          TILES    = 0
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int NCYCLE = 4 * DEPTH + 3000;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;

  generate
    if (TWO_PORT) begin : g_1r1w
      fi_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .aclk   (aclk),
          .wr_en  (en),
          .wr_addr(addr),
          .wr_data(wdata),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rdata)
      );
    end else begin : g_sp
      fi_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .aclk (aclk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

  Rng rng;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  function automatic logic [ADDR_W-1:0] pick_addr(int cycle);
    // sweep the depth first, then random addresses with a hot region
    if (cycle < DEPTH) return ADDR_W'(cycle);
    if (rng.chance(30)) return ADDR_W'(rng.below(8));
    return ADDR_W'(rng.below(DEPTH));
  endfunction

  initial begin
    rng = new(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    expected_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    addr = '0;
    rd_addr = '0;
    wdata = '0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;

    for (int cycle = 0; cycle < NCYCLE; cycle++) begin
      @(posedge aclk);

      // data read at the previous edge
      if (expected_known) begin
        checks++;
        if (rdata !== expected) fail($sformatf("read %h, expected %h", rdata, expected));
      end

      // the model sees this edge
      if (TWO_PORT) begin
        if (rd_en) begin
          expected_known = written[rd_addr];
          expected = model[rd_addr];
        end
        if (en) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end else if (en) begin
        expected_known = written[addr];
        expected = model[addr];
        if (we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
      end

      // next access
      if (TWO_PORT) begin
        en <= (cycle < DEPTH) || rng.chance(50);
        addr <= pick_addr(cycle);
        wdata <= rng.bits(WIDTH);
        rd_en <= (cycle >= DEPTH) && rng.chance(60);
        rd_addr <= (cycle >= DEPTH && rng.chance(
            20
        )) ? pick_addr(
            cycle
        ) : ADDR_W'(rng.below(
            DEPTH
        ));
      end else begin
        en <= (cycle < DEPTH) || rng.chance(70);
        we <= (cycle < DEPTH) || rng.chance(40);
        addr <= pick_addr(cycle);
        wdata <= rng.bits(WIDTH);
      end
    end

    // a read of the address being written returns the old word
    if (TWO_PORT) begin
      @(posedge aclk);
      en <= 1'b1;
      addr <= '0;
      wdata <= ~model[0];
      rd_en <= 1'b1;
      rd_addr <= '0;
      expected = model[0];
      @(posedge aclk);
      en <= 1'b0;
      rd_en <= 1'b0;
      @(posedge aclk);
      checks++;
      if (rdata !== expected) fail("same-address read did not return the old word");
    end

    report(NAME, errors, checks);
    done = 1'b1;
  end

  // the macro choice, worked out by hand for each case
  task automatic check_mapping(int kind, int tiles);
    if (kind != KIND || tiles != TILES)
      $display(
          "TEST %s_mapping FAIL (kind %0d with %0d macros, expected kind %0d with %0d)",
          NAME,
          kind,
          tiles,
          KIND,
          TILES
      );
    else $display("TEST %s_mapping PASS (kind %0d, %0d macros)", NAME, kind, tiles);
  endtask

  generate
    if (WIDTH * DEPTH <= 4096) begin : g_check_flop
      initial if (KIND != -1) check_mapping(-1, 0);
    end else if (TWO_PORT) begin : g_check_1r1w
      initial
        check_mapping(g_1r1w.u_dut.g_macro.KIND,
                      g_1r1w.u_dut.g_macro.ROWS * g_1r1w.u_dut.g_macro.COLS);
    end else begin : g_check_sp
      initial
        check_mapping(g_sp.u_dut.g_macro.KIND, g_sp.u_dut.g_macro.ROWS * g_sp.u_dut.g_macro.COLS);
    end
  endgenerate

endmodule

module tb_lib_ram;
  logic aclk = 1'b0;
  logic [12:0] done;
  int cycles = 0;

  always #1 aclk = ~aclk;

  // one-port: flops, a column of macros, a large tiled array, a single
  // macro, a shallow array, a wide array and an odd one
  lib_ram_case #(
      .WIDTH (32),
      .DEPTH (64),
      .ADDR_W(6),
      .SEED  (21),
      .NAME  ("ram_sp_32x64")
  ) u_sp0 (
      .aclk(aclk),
      .done(done[0])
  );
  lib_ram_case #(
      .WIDTH (32),
      .DEPTH (1024),
      .ADDR_W(10),
      .SEED  (22),
      .NAME  ("ram_sp_32x1024"),
      .KIND  (2),
      .TILES (4)
  ) u_sp1 (
      .aclk(aclk),
      .done(done[1])
  );
  lib_ram_case #(
      .WIDTH (128),
      .DEPTH (3276),
      .ADDR_W(12),
      .SEED  (23),
      .NAME  ("ram_sp_128x3276"),
      .KIND  (2),
      .TILES (52)
  ) u_sp2 (
      .aclk(aclk),
      .done(done[2])
  );
  lib_ram_case #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11),
      .SEED  (24),
      .NAME  ("ram_sp_39x2048"),
      .KIND  (0),
      .TILES (1)
  ) u_sp3 (
      .aclk(aclk),
      .done(done[3])
  );
  lib_ram_case #(
      .WIDTH (256),
      .DEPTH (32),
      .ADDR_W(5),
      .SEED  (25),
      .NAME  ("ram_sp_256x32"),
      .KIND  (5),
      .TILES (1)
  ) u_sp4 (
      .aclk(aclk),
      .done(done[4])
  );
  lib_ram_case #(
      .WIDTH (300),
      .DEPTH (100),
      .ADDR_W(7),
      .SEED  (26),
      .NAME  ("ram_sp_300x100"),
      .KIND  (7),
      .TILES (24)
  ) u_sp5 (
      .aclk(aclk),
      .done(done[5])
  );
  lib_ram_case #(
      .WIDTH (20),
      .DEPTH (300),
      .ADDR_W(9),
      .SEED  (27),
      .NAME  ("ram_sp_20x300"),
      .KIND  (6),
      .TILES (5)
  ) u_sp6 (
      .aclk(aclk),
      .done(done[6])
  );

  // two-port: flops, one macro, a large tiled array, the 32x46 macro, an
  // array just under the flop limit and a tiled odd one
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(16),
      .DEPTH(64),
      .ADDR_W(6),
      .SEED(31),
      .NAME("ram_1r1w_16x64")
  ) u_tp0 (
      .aclk(aclk),
      .done(done[7])
  );
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(64),
      .DEPTH(128),
      .ADDR_W(7),
      .SEED(32),
      .NAME("ram_1r1w_64x128"),
      .KIND(0),
      .TILES(1)
  ) u_tp1 (
      .aclk(aclk),
      .done(done[8])
  );
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(128),
      .DEPTH(3276),
      .ADDR_W(12),
      .SEED(33),
      .NAME("ram_1r1w_128x3276"),
      .KIND(0),
      .TILES(52)
  ) u_tp2 (
      .aclk(aclk),
      .done(done[9])
  );
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(46),
      .DEPTH(100),
      .ADDR_W(7),
      .SEED(34),
      .NAME("ram_1r1w_46x100"),
      .KIND(2),
      .TILES(4)
  ) u_tp3 (
      .aclk(aclk),
      .done(done[10])
  );
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(100),
      .DEPTH(40),
      .ADDR_W(6),
      .SEED(35),
      .NAME("ram_1r1w_100x40")
  ) u_tp4 (
      .aclk(aclk),
      .done(done[11])
  );
  lib_ram_case #(
      .TWO_PORT(1'b1),
      .WIDTH(70),
      .DEPTH(200),
      .ADDR_W(8),
      .SEED(36),
      .NAME("ram_1r1w_70x200"),
      .KIND(2),
      .TILES(14)
  ) u_tp5 (
      .aclk(aclk),
      .done(done[12])
  );

  // watchdog
  always @(posedge aclk) begin
    cycles <= cycles + 1;
    if (cycles > 40000) begin
      $display("TEST tb_lib_ram FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
    if (&done) begin
      $display("DONE tb_lib_ram");
      $finish;
    end
  end

endmodule
