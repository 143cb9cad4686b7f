// Unit testbench of mly_key
module tb_key;
  import mly_pkg::*;

  import "DPI-C" function void mly_hash(
    input bit [KEY_W-1:0] key,
    input bit [127:0] k1,
    input bit [127:0] k2,
    output int h1,
    output int h2
  );

  localparam int unsigned WATCHDOG = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic [1:0] desc_valid;
  logic [1:0] desc_ready;
  pdesc_t [1:0] desc;
  logic cmd_valid;
  logic cmd_ready;
  icmd_t cmd;
  logic kdesc_valid;
  logic kdesc_ready;
  kdesc_t kdesc;
  cnt_inc_t cnt_inc;

  always #1 clk = !clk;

  mly_key dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_desc_valid (desc_valid),
      .o_desc_ready (desc_ready),
      .i_desc       (desc),
      .i_cmd_valid  (cmd_valid),
      .o_cmd_ready  (cmd_ready),
      .i_cmd        (cmd),
      .o_kdesc_valid(kdesc_valid),
      .i_kdesc_ready(kdesc_ready),
      .o_kdesc      (kdesc),
      .o_cnt_inc    (cnt_inc)
  );

  // Run settings
  string test_name;
  int unsigned seed;
  int unsigned count;
  int unsigned ready_pct;
  int unsigned valid_pct;
  int unsigned cmd_pct;
  int unsigned reset_every;

  // Scoreboard, one queue per source (parser 0, parser 1, commands)
  kdesc_t expected[3][$];
  kdesc_t seen[2][$];
  // Descriptors taken at a port that have not yet entered the pipeline, per parser input
  pdesc_t waiting[2][$];
  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned cmd_received = 0;
  int unsigned proto_expected = 0;
  int unsigned proto_counted = 0;
  int unsigned idle_cycles = 0;
  int unsigned cmd_waiting = 0;
  int unsigned first_cycle_checks = 0;
  logic last_side = 1'b1;
  logic in_reset_prev = 1'b1;
  logic [127:0] addr_pool[8];
  logic [15:0] port_pool[4];

  // Reference key and hashes
  function automatic kdesc_t model_packet(pdesc_t d);
    kdesc_t k;
    logic [127:0] src;
    logic [127:0] dst;
    logic swap;
    int h1;
    int h2;
    k = '0;
    src = d.ipv6 ? d.src_addr : {96'd0, d.src_addr[31:0]};
    dst = d.ipv6 ? d.dst_addr : {96'd0, d.dst_addr[31:0]};
    swap = (src > dst) || (src == dst && d.sport > d.dport);
    k.pkt = d;
    k.dir = swap;
    k.key.ipv6 = d.ipv6;
    k.key.addr_lo = swap ? dst : src;
    k.key.addr_hi = swap ? src : dst;
    k.key.port_lo = swap ? d.dport : d.sport;
    k.key.port_hi = swap ? d.sport : d.dport;
    k.key.proto = d.proto;
    k.key.vid = d.vid;
    if (d.err != PERR_NONE || (d.proto != PROTO_TCP && d.proto != PROTO_UDP)) begin
      k.kind = KIND_EXC;
      k.no_lookup = 1'b1;
    end else begin
      k.kind = KIND_PKT;
    end
    mly_hash(k.key, cfg.h1_key, cfg.h2_key, h1, h2);
    k.h1 = h1;
    k.h2 = h2;
    return k;
  endfunction

  function automatic kdesc_t model_command(icmd_t c);
    kdesc_t k;
    int h1;
    int h2;
    k = '0;
    k.kind = KIND_CMD;
    k.cmd = c;
    k.key = c.key;
    k.pkt.ts = c.ts;
    mly_hash(k.key, cfg.h1_key, cfg.h2_key, h1, h2);
    k.h1 = h1;
    k.h2 = h2;
    return k;
  endfunction

  // Stimulus
  function automatic logic [127:0] random_addr(logic ipv6);
    logic [127:0] a;
    if ($urandom_range(0, 3) == 0) begin
      a = addr_pool[$urandom_range(0, 7)];
    end else begin
      a = {$urandom, $urandom, $urandom, $urandom};
    end
    // IPv4 descriptors sometimes carry junk above the low word, which the key must drop
    if (!ipv6 && $urandom_range(0, 3) != 0) begin
      a[127:32] = '0;
    end
    return a;
  endfunction

  function automatic pdesc_t random_desc(logic side);
    pdesc_t d;
    d = '0;
    d.port = side;
    d.ts = {$urandom, $urandom};
    d.store_cell = PS_CELL_W'($urandom);
    d.frame_len = FLEN_W'($urandom);
    d.ipv6 = ($urandom_range(0, 1) == 1);
    d.src_addr = random_addr(d.ipv6);
    d.dst_addr = ($urandom_range(0, 7) == 0) ? d.src_addr : random_addr(d.ipv6);
    case ($urandom_range(
        0, 9
    ))
      0: d.proto = 8'd1;
      1: d.proto = 8'd58;
      2, 3, 4: d.proto = PROTO_UDP;
      default: d.proto = PROTO_TCP;
    endcase
    d.sport = ($urandom_range(0, 1) == 1) ? port_pool[$urandom_range(0, 3)] : 16'($urandom);
    d.dport = ($urandom_range(0, 3) == 0) ? d.sport : 16'($urandom);
    d.vlan_count = 2'($urandom_range(0, 2));
    d.vid = (d.vlan_count != 0) ? 12'($urandom) : 12'd0;
    d.err = ($urandom_range(0, 7) == 0) ? perr_e'($urandom_range(1, 16)) : PERR_NONE;
    d.seq = $urandom;
    d.ack = $urandom;
    d.flags = 8'($urandom);
    d.window = 16'($urandom);
    d.opts = tcp_opts_t'({$urandom, $urandom, $urandom});
    d.pl_len = 16'($urandom);
    return d;
  endfunction

  // Parser stamp: the cycle the descriptor was made, so it never decreases on one side
  logic [ARRIVAL_W-1:0] stamp_r = '0;
  always @(posedge clk) stamp_r <= stamp_r + 1'b1;

  function automatic pdesc_t stamped(pdesc_t d);
    d.arrival = stamp_r;
    return d;
  endfunction

  function automatic pdesc_t reverse_desc(pdesc_t d);
    pdesc_t r;
    r = d;
    r.port = !d.port;
    r.src_addr = d.dst_addr;
    r.dst_addr = d.src_addr;
    r.sport = d.dport;
    r.dport = d.sport;
    return r;
  endfunction

  function automatic icmd_t random_cmd();
    icmd_t  c;
    pdesc_t d;
    kdesc_t k;
    c = '0;
    c.op = cmd_op_e'($urandom_range(1, 8));
    c.src = cmd_src_e'($urandom_range(0, 3));
    c.tag = 8'($urandom);
    c.action = action_e'($urandom_range(0, 3));
    c.byte_limit = 24'($urandom);
    d = random_desc(1'b0);
    k = model_packet(d);
    c.key = k.key;
    c.loc_valid = $urandom_range(0, 1) == 1;
    c.bucket = bucket_t'($urandom);
    c.way = way_t'($urandom);
    c.ts = TS_W'({$urandom, $urandom});
    return c;
  endfunction

  // Pending inputs for the symmetry test, one flow and its reverse
  pdesc_t sym_queue[2][$];
  int unsigned to_send[3];

  function automatic logic want_valid(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  task automatic check_output();
    kdesc_t exp;
    int src;
    if (kdesc.kind == KIND_CMD) begin
      src = 2;
      cmd_received++;
    end else begin
      src = int'(kdesc.pkt.port);
    end
    if (expected[src].size() == 0) begin
      $error("output from source %0d with nothing expected", src);
      errors++;
      return;
    end
    exp = expected[src].pop_front();
    if (kdesc !== exp) begin
      $error(
          "source %0d mismatch: got key %h dir %0d h1 %h h2 %h kind %0d, expected key %h dir %0d h1 %h h2 %h kind %0d",
          src, kdesc.key, kdesc.dir, kdesc.h1, kdesc.h2, kdesc.kind, exp.key, exp.dir, exp.h1,
          exp.h2, exp.kind);
      errors++;
    end
    if (src < 2) begin
      seen[src].push_back(kdesc);
    end
    received++;
  endtask

  // Cycle process: checks on the values before the edge, then new stimulus. Merge decisions are
  // seen where a descriptor enters the pipeline (the unit's pop of an input queue) and are judged
  // against the descriptors this testbench knows to be waiting.
  always @(posedge clk) begin
    logic any_valid;
    logic any_taken;
    logic [1:0] entered;
    logic by_age;
    logic older;
    any_valid = (desc_valid != '0) || cmd_valid;
    any_taken = ((desc_valid & desc_ready) != '0) || (cmd_valid && cmd_ready);
    entered   = dut.pop;

    if (!rst_n) begin
      if (any_taken) begin
        $error("transfer accepted during reset");
        errors++;
      end
      cmd_waiting = 0;
      last_side   = 1'b1;
    end else begin
      // First cycle after reset
      if (in_reset_prev && any_valid) begin
        first_cycle_checks++;
        if (!any_taken) begin
          $error("no transfer in the first cycle after reset");
          errors++;
        end
      end

      // Older stamp first between the waiting heads, round-robin on equal stamps
      for (int side = 0; side < 2; side++) begin
        if (entered[side] && waiting[side].size() == 0) begin
          $error("direction %0d entered with nothing waiting", side);
          errors++;
          entered[side] = 1'b0;
        end
      end
      if (entered == 2'b11) begin
        $error("both directions entered in one cycle");
        errors++;
      end
      if (entered != '0) begin
        logic side;
        side   = entered[1];
        by_age = (waiting[!side].size() != 0) && (waiting[0][0].arrival != waiting[1][0].arrival);
        if (by_age) begin
          older = ($signed(16'(waiting[0][0].arrival - waiting[1][0].arrival)) < 0) ? 1'b0 : 1'b1;
          if (side != older) begin
            $error("direction %0d taken before the older direction %0d", side, older);
            errors++;
          end
        end else if (waiting[!side].size() != 0 && side == last_side) begin
          $error("direction %0d served twice while the other waited", last_side);
          errors++;
        end
        if (!by_age) last_side = side;
        void'(waiting[side].pop_front());
      end

      // Handshakes in
      for (int side = 0; side < 2; side++) begin
        if (desc_valid[side] && desc_ready[side]) begin
          expected[side].push_back(model_packet(desc[side]));
          waiting[side].push_back(desc[side]);
          if (desc[side].err == PERR_NONE && desc[side].proto != PROTO_TCP
              && desc[side].proto != PROTO_UDP) begin
            proto_expected++;
          end
          sent++;
        end
      end
      if (cmd_valid && cmd_ready) begin
        expected[2].push_back(model_command(cmd));
        sent++;
      end

      // Commands not starved
      if (cmd_valid && !cmd_ready && entered != '0) begin
        cmd_waiting++;
        if (cmd_waiting > 3) begin
          $error("command passed over %0d times", cmd_waiting);
          errors++;
        end
      end else if (cmd_ready || !cmd_valid) begin
        cmd_waiting = 0;
      end

      // Output
      if (kdesc_valid && kdesc_ready) begin
        check_output();
      end
      if (cnt_inc[CNT_RX_PROTO]) proto_counted++;

      // Watchdog
      if (kdesc_valid || expected[0].size() + expected[1].size() + expected[2].size() == 0) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
        if (idle_cycles > WATCHDOG) $fatal(1, "watchdog: no output for %0d cycles", idle_cycles);
      end
    end
    in_reset_prev = !rst_n;

    // New stimulus; a held item stays put, also across a reset
    for (int side = 0; side < 2; side++) begin
      if (!desc_valid[side] || (rst_n && desc_ready[side])) begin
        if (test_name == "symmetry") begin
          if (sym_queue[side].size() != 0 && want_valid(valid_pct)) begin
            desc[side] <= stamped(sym_queue[side].pop_front());
            desc_valid[side] <= 1'b1;
          end else begin
            desc_valid[side] <= 1'b0;
          end
        end else if (to_send[side] != 0 && want_valid(valid_pct)) begin
          desc[side] <= stamped(random_desc(side[0]));
          desc_valid[side] <= 1'b1;
          to_send[side]--;
        end else begin
          desc_valid[side] <= 1'b0;
        end
      end
    end
    if (!cmd_valid || (rst_n && cmd_ready)) begin
      if (to_send[2] != 0 && want_valid(cmd_pct)) begin
        cmd <= random_cmd();
        cmd_valid <= 1'b1;
        to_send[2]--;
      end else begin
        cmd_valid <= 1'b0;
      end
    end
    kdesc_ready <= want_valid(ready_pct);
  end

  // Reset in mid-traffic drops what is inside the unit
  task automatic pulse_reset(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int src = 0; src < 3; src++) expected[src].delete();
    for (int side = 0; side < 2; side++) begin
      seen[side].delete();
      waiting[side].delete();
    end
    rst_n <= 1'b1;
  endtask

  function automatic logic pending();
    return (to_send[0] + to_send[1] + to_send[2] != 0) || (desc_valid != '0) || cmd_valid
        || (sym_queue[0].size() + sym_queue[1].size() != 0);
  endfunction

  task automatic drain();
    int unsigned cycles = 0;
    while (pending() || expected[0].size() + expected[1].size() + expected[2].size() != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 200000) $fatal(1, "watchdog: run did not finish");
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 4000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("cmd=%d", cmd_pct)) cmd_pct = 20;
    if (!$value$plusargs("resets=%d", reset_every)) reset_every = 0;
    void'($urandom(seed));

    cfg = '0;
    cfg.h1_key = {$urandom, $urandom, $urandom, $urandom};
    cfg.h2_key = {$urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 8; i++) addr_pool[i] = {$urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 4; i++) port_pool[i] = 16'($urandom);
    desc_valid = '0;
    desc = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    kdesc_ready = 1'b0;
    to_send[0] = count;
    to_send[1] = count;
    to_send[2] = (cmd_pct != 0) ? count / 4 : 0;

    if (test_name == "symmetry") begin
      // Each flow goes in on one side and its reverse on the other
      for (int i = 0; i < count; i++) begin
        pdesc_t d;
        d = random_desc(1'b0);
        sym_queue[0].push_back(d);
        sym_queue[1].push_back(reverse_desc(d));
      end
      to_send = '{0, 0, 0};
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_every != 0) begin
      while (pending()) begin
        repeat ($urandom_range(reset_every / 2, reset_every)) @(posedge clk);
        pulse_reset($urandom_range(1, 4));
      end
    end
    drain();

    if (test_name == "symmetry") begin
      if (seen[0].size() != count || seen[1].size() != count) begin
        $error("symmetry: %0d and %0d outputs, expected %0d each", seen[0].size(), seen[1].size(),
               count);
        errors++;
      end else begin
        for (int i = 0; i < count; i++) begin
          logic same_ends;
          same_ends = (seen[0][i].key.addr_lo == seen[0][i].key.addr_hi)
              && (seen[0][i].key.port_lo == seen[0][i].key.port_hi);
          if (seen[0][i].key !== seen[1][i].key || seen[0][i].h1 !== seen[1][i].h1
              || seen[0][i].h2 !== seen[1][i].h2
              || (!same_ends && seen[0][i].dir == seen[1][i].dir)) begin
            $error("symmetry: flow %0d differs between directions", i);
            errors++;
          end
        end
      end
    end

    if (reset_every == 0 && test_name != "symmetry" && proto_counted != proto_expected) begin
      $error("other-protocol count %0d, expected %0d", proto_counted, proto_expected);
      errors++;
    end
    if (reset_every != 0 && first_cycle_checks == 0) begin
      $error("no transfer was offered in a first cycle after reset");
      errors++;
    end
    if (received == 0) begin
      $error("nothing received");
      errors++;
    end
    $display("sent %0d received %0d commands %0d first-cycle checks %0d errors %0d", sent,
             received, cmd_received, first_cycle_checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
