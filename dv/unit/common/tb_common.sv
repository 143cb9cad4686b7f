// Random test of the shared FIFO, round-robin arbiter and RAM wrappers against queue and array models
module tb_common;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned FIFO_W = 16;
  localparam int unsigned FIFO_D = 5;
  localparam int unsigned ARB_N = 5;
  localparam int unsigned RAM_W = 24;
  localparam int unsigned RAM_D = 40;
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // FIFO under random push and pop
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [FIFO_W-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [FIFO_W-1:0] fifo_out_data;
  logic [$clog2(FIFO_D+1)-1:0] fifo_count;
  logic [FIFO_W-1:0] fifo_model[$];
  int unsigned fifo_pops = 0;

  mly_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_D)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_in_valid),
      .o_ready(fifo_in_ready),
      .i_data (fifo_in_data),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_data),
      .o_count(fifo_count)
  );

  // Arbiter with random requests, checked for rotation
  logic [ARB_N-1:0] arb_req;
  logic arb_advance;
  logic [ARB_N-1:0] arb_grant;
  logic [$clog2(ARB_N)-1:0] arb_index;
  logic arb_valid;
  int arb_last = -1;
  int unsigned arb_grants[ARB_N];

  mly_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (arb_req),
      .i_advance(arb_advance),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  // RAMs against an array model
  logic ram_we;
  logic ram_re;
  logic [$clog2(RAM_D)-1:0] ram_waddr;
  logic [$clog2(RAM_D)-1:0] ram_raddr;
  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] ram_rdata;
  logic [RAM_W-1:0] sp_rdata;
  logic [RAM_W-1:0] ram_model[RAM_D];
  logic [RAM_W-1:0] sp_model[RAM_D];
  // Written places, kept apart from the data because X values are randomized in these builds
  bit ram_known[RAM_D];
  bit sp_known[RAM_D];
  logic [RAM_W-1:0] ram_expect;
  logic [RAM_W-1:0] sp_expect;
  logic ram_check;
  logic sp_check;
  logic sp_en;
  logic sp_we;

  mly_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_D)
  ) u_ram (
      .i_clk  (clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  mly_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_D)
  ) u_sp (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (ram_waddr),
      .i_wdata(ram_wdata),
      .o_rdata(sp_rdata)
  );

  // Expected grant: first requester after the last grant, cyclically
  function automatic int expected_grant(logic [ARB_N-1:0] req, int last);
    int candidate;
    for (int step = 1; step <= ARB_N; step++) begin
      candidate = (last < 0) ? step - 1 : (last + step) % ARB_N;
      if (req[candidate]) return candidate;
    end
    return -1;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fifo_in_valid = 0;
    fifo_out_ready = 0;
    fifo_in_data = '0;
    arb_req = '0;
    arb_advance = 0;
    ram_we = 0;
    ram_re = 0;
    sp_en = 0;
    sp_we = 0;
    ram_waddr = '0;
    ram_raddr = '0;
    ram_wdata = '0;
    ram_check = 0;
    sp_check = 0;
    for (int i = 0; i < RAM_D; i++) begin
      ram_model[i] = 'x;
      sp_model[i]  = 'x;
      ram_known[i] = 1'b0;
      sp_known[i]  = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive on the falling edge, check before the rising edge, update the models on it
      @(negedge clk);
      rst_n = (cycle != CYCLES / 2);
      fifo_in_valid = ($urandom % 3) != 0;
      fifo_in_data = FIFO_W'($urandom);
      fifo_out_ready = ($urandom % 4) != 0;
      arb_req = ARB_N'($urandom);
      arb_advance = ($urandom % 5) != 0;
      ram_we = 1'($urandom % 2);
      ram_re = 1'($urandom % 2);
      ram_waddr = ($clog2(RAM_D))'($urandom % RAM_D);
      ram_raddr = ($clog2(RAM_D))'($urandom % RAM_D);
      ram_wdata = RAM_W'($urandom);
      sp_en = 1'($urandom % 2);
      sp_we = 1'($urandom % 2);
      #0.5;

      // RAM read data of the previous cycle's read
      if (ram_check && ram_rdata !== ram_expect) begin
        $error("ram_1r1w: data %h expected %h", ram_rdata, ram_expect);
        errors++;
      end
      if (sp_check && sp_rdata !== sp_expect) begin
        $error("ram_sp: data %h expected %h", sp_rdata, sp_expect);
        errors++;
      end
      ram_check  = ram_re && ram_known[ram_raddr];
      ram_expect = ram_model[ram_raddr];
      if (ram_we) begin
        ram_model[ram_waddr] = ram_wdata;
        ram_known[ram_waddr] = 1'b1;
      end
      sp_check  = sp_en && !sp_we && sp_known[ram_waddr];
      sp_expect = sp_model[ram_waddr];
      if (sp_en && sp_we) begin
        sp_model[ram_waddr] = ram_wdata;
        sp_known[ram_waddr] = 1'b1;
      end

      if (!rst_n) begin
        fifo_model.delete();
        arb_last = -1;
        continue;
      end

      // FIFO against its queue model
      if (fifo_out_valid !== (fifo_model.size() != 0) || fifo_in_ready !== (fifo_model.size() < FIFO_D)) begin
        $error("fifo: valid %b ready %b with %0d entries", fifo_out_valid, fifo_in_ready,
               fifo_model.size());
        errors++;
      end
      if (fifo_out_valid && fifo_out_ready && fifo_model.size() != 0) begin
        logic [FIFO_W-1:0] expected;
        expected = fifo_model.pop_front();
        fifo_pops++;
        if (fifo_out_data !== expected) begin
          $error("fifo: data %h expected %h", fifo_out_data, expected);
          errors++;
        end
      end
      if (fifo_in_valid && fifo_in_ready) fifo_model.push_back(fifo_in_data);

      // Arbiter against the rotation rule
      if (arb_valid !== (arb_req != '0)) begin
        $error("arb: valid %b with requests %b", arb_valid, arb_req);
        errors++;
      end
      if (arb_valid) begin
        int expected;
        expected = expected_grant(arb_req, arb_last);
        if (int'(arb_index) != expected || arb_grant != (ARB_N'(1) << arb_index)) begin
          $error("arb: grant %0d expected %0d (req %b last %0d)", arb_index, expected, arb_req,
                 arb_last);
          errors++;
        end
        if (arb_advance) begin
          arb_last = int'(arb_index);
          arb_grants[arb_index]++;
        end
      end
    end

    if (fifo_pops < CYCLES / 4) begin
      $error("fifo: only %0d pops", fifo_pops);
      errors++;
    end
    for (int i = 0; i < ARB_N; i++) begin
      if (arb_grants[i] < CYCLES / (4 * ARB_N)) begin
        $error("arb: requester %0d granted %0d times", i, arb_grants[i]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (10 * CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
