// RAM wrappers built on the PDK macro models: random reads and writes against a reference memory
module tb_ram;

  timeunit 1ns; timeprecision 100ps;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed = 1;
  int unsigned write_percent = 40;
  int unsigned cycles = 20000;
  int errors = 0;

  // One-port shapes: two rows of 2048x39 tiles, one 64x256 tile, and four 128x64 tiles in depth
  mly_ram_sp_check #(
      .WIDTH(70),
      .DEPTH(4000)
  ) u_sp_deep (
      .i_clk(clk)
  );
  mly_ram_sp_check #(
      .WIDTH(200),
      .DEPTH(40)
  ) u_sp_wide (
      .i_clk(clk)
  );
  mly_ram_sp_check #(
      .WIDTH(64),
      .DEPTH(512)
  ) u_sp_narrow (
      .i_clk(clk)
  );

  // Register-file shapes: 3 rows by 2 columns of 128x64, one row of 64x64, 32x46 columns
  mly_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_rf_deep (
      .i_clk(clk)
  );
  mly_ram_1r1w_check #(
      .WIDTH(2545),
      .DEPTH(8)
  ) u_rf_wide (
      .i_clk(clk)
  );
  mly_ram_1r1w_check #(
      .WIDTH(46),
      .DEPTH(32)
  ) u_rf_small (
      .i_clk(clk)
  );

  // The key ring's shape: 21 tiles of 32x46 by area rather than 15 of 64x64 by count
  mly_ram_1r1w_check #(
      .WIDTH(948),
      .DEPTH(16),
      .LEAST_AREA(1'b1)
  ) u_rf_area (
      .i_clk(clk)
  );

  // Distributed register files: 56 columns in blocks of 16, and 8 rows with a fanout of 2, so four
  // copies of the write data and two blocks per row
  mly_ram_1r1w_check #(
      .WIDTH(2545),
      .DEPTH(8),
      .READ_LATENCY(3)
  ) u_dist_wide (
      .i_clk(clk)
  );
  mly_ram_1r1w_check #(
      .WIDTH(100),
      .DEPTH(1000),
      .READ_LATENCY(3),
      .TILE_FANOUT(2)
  ) u_dist_deep (
      .i_clk(clk)
  );
  mly_ram_1r1w_check #(
      .WIDTH(46),
      .DEPTH(32),
      .READ_LATENCY(3)
  ) u_dist_small (
      .i_clk(clk)
  );

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("writes=%d", write_percent));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    repeat (cycles) @(posedge clk);
    #0.5;
    errors = u_sp_deep.errors + u_sp_wide.errors + u_sp_narrow.errors + u_rf_deep.errors +
        u_rf_wide.errors + u_rf_small.errors + u_rf_area.errors + u_dist_wide.errors + u_dist_deep.errors +
        u_dist_small.errors;
    $display(
        "reads checked: %0d",
        u_sp_deep.checked + u_sp_wide.checked + u_sp_narrow.checked + u_rf_deep.checked + u_rf_wide.checked + u_rf_small.checked + u_rf_area.checked + u_dist_wide.checked + u_dist_deep.checked + u_dist_small.checked);
    // Shape 0 is the 32x46 register file
    if (u_rf_area.dut.SHAPE != 0) begin
      $display("mly_ram_1r1w 16x948 by area: shape %0d, want 0", u_rf_area.dut.SHAPE);
      errors++;
    end
    if (errors == 0 && u_sp_deep.checked > 0 && u_rf_wide.checked > 0 && u_dist_wide.checked > 0 &&
        u_dist_deep.checked > 0 && u_dist_small.checked > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Drives one single-port wrapper and compares every read with a reference memory
module mly_ram_sp_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic i_clk
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] reference[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] want;
  bit want_known = 0;
  int errors = 0;
  int checked = 0;

  mly_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  always @(posedge i_clk) begin
    // Read data is held from the last read until the next one
    if (want_known) begin
      checked++;
      if (rdata !== want) begin
        errors++;
        if (errors < 5) $display("mly_ram_sp %0dx%0d: read %h, want %h", DEPTH, WIDTH, rdata, want);
      end
    end
    if (en && we) begin
      reference[addr] = wdata;
      written[addr]   = 1;
    end else if (en && written[addr]) begin
      want = reference[addr];
      want_known = 1;
    end else if (en) begin
      want_known = 0;
    end
    en <= ($urandom_range(99) < 80);
    we <= ($urandom_range(99) < tb_ram.write_percent);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

endmodule

// Drives one 1R1W wrapper and compares every read with a reference memory
module mly_ram_1r1w_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned READ_LATENCY = 1,
    parameter bit LEAST_AREA = 1'b0,
    parameter int unsigned TILE_FANOUT = 16
) (
    input logic i_clk
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef struct {
    bit read;
    bit known;
    logic [WIDTH-1:0] data;
  } expect_t;

  logic we = 1'b0;
  logic re = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] reference[DEPTH];
  bit written[DEPTH];
  expect_t in_flight[$];
  logic [WIDTH-1:0] want;
  bit want_known = 0;
  int errors = 0;
  int checked = 0;

  mly_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .READ_LATENCY(READ_LATENCY),
      .LEAST_AREA(LEAST_AREA),
      .TILE_FANOUT(TILE_FANOUT)
  ) dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  always @(posedge i_clk) begin
    expect_t issued;
    expect_t due;
    if (want_known) begin
      checked++;
      if (rdata !== want) begin
        errors++;
        if (errors < 5)
          $display(
              "mly_ram_1r1w %0dx%0d latency %0d: read %h, want %h",
              DEPTH,
              WIDTH,
              READ_LATENCY,
              rdata,
              want
          );
      end
    end

    // The read sees the memory before this cycle's write, and its data stays until the next read
    // returns
    issued.read  = re;
    issued.known = re && written[raddr];
    issued.data  = reference[raddr];
    in_flight.push_back(issued);
    if (in_flight.size() == READ_LATENCY) begin
      due = in_flight.pop_front();
      if (due.read) begin
        want = due.data;
        want_known = due.known;
      end
    end

    if (we) begin
      reference[waddr] = wdata;
      written[waddr]   = 1;
    end
    we <= ($urandom_range(99) < tb_ram.write_percent);
    re <= ($urandom_range(99) < 70);
    waddr <= ADDR_W'($urandom_range(DEPTH - 1));
    raddr <= ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

endmodule
