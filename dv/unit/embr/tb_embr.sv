// Unit testbench of mly_embr
module tb_embr;
  import mly_pkg::*;

  localparam int unsigned SETS = HO_ENTRIES / HO_WAYS;
  localparam int unsigned WATCHDOG = 2000;
  localparam int unsigned SWEEP_IDLE = 2 * SETS + 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic in_valid;
  logic in_ready;
  kdesc_t in_desc;
  logic out_valid;
  logic out_ready;
  kdesc_t out_desc;
  logic [16:0] occupancy;
  cnt_inc_t cnt_inc;

  always #1 clk = !clk;

  mly_embr dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_kdesc_valid(in_valid),
      .o_kdesc_ready(in_ready),
      .i_kdesc      (in_desc),
      .o_kdesc_valid(out_valid),
      .i_kdesc_ready(out_ready),
      .o_kdesc      (out_desc),
      .o_occupancy  (occupancy),
      .o_cnt_inc    (cnt_inc)
  );

  // Reference table: per set, entries newest first
  typedef struct {
    logic [63:0] sig;
    logic synack;
    logic init_dir;
    logic [31:0] isn_init;
    logic [31:0] isn_resp;
    logic [3:0] ws_init;
    logic [3:0] ws_resp;
    logic ws_ok;
    logic sack_ok;
    logic ts_ok;
    logic [15:0] mss;
    logic [31:0] stamp;
  } mentry_t;

  typedef mentry_t mset_t[$];
  mset_t table_model[int];

  // Counts: 0 evict SYN, 1 evict SYN-ACK, 2 expired, 3 promoted
  int unsigned model_count[4];
  int unsigned dut_count[4];
  logic [31:0] model_now;

  // Stimulus: an item waits gap cycles before it is offered
  typedef struct {
    kdesc_t desc;
    int unsigned gap;
  } stim_t;

  stim_t stim[$];
  kdesc_t expected[$];
  kdesc_t outputs[$];
  string test_name;
  logic [31:0] timeout_arg;
  int unsigned seed;
  int unsigned count;
  int unsigned ready_pct;
  int unsigned valid_pct;
  int unsigned reset_every;
  int unsigned errors = 0;
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned idle_cycles = 0;
  int unsigned gap_left = 0;
  int unsigned held_after_reset = 0;
  logic in_reset_prev = 1'b1;
  logic ready_seen = 1'b0;

  function automatic int unsigned model_occupancy();
    int unsigned n = 0;
    foreach (table_model[s]) n += table_model[s].size();
    return n;
  endfunction

  function automatic logic [31:0] timeout_of(logic synack);
    logic [4:0] shift = '0;
    logic [31:0] t;
    int unsigned occ = model_occupancy();
    for (int i = 0; i < 4; i++) begin
      if (occ >= cfg.ho_steps[i].threshold) shift = cfg.ho_steps[i].shift;
    end
    t = cfg.ho_timeout >> shift;
    if (synack && t < cfg.ho_synack_floor) t = cfg.ho_synack_floor;
    // The specification limits timeouts to 2^31 - 1 record-time units
    if (t > 32'h7fff_ffff) t = 32'h7fff_ffff;
    return t;
  endfunction

  function automatic logic expired(mentry_t e, logic [31:0] now);
    logic [31:0] age;
    age = now - e.stamp;
    return age > timeout_of(e.synack);
  endfunction

  function automatic void reclaim(int set, logic [31:0] now);
    mset_t kept;
    logic [31:0] t_syn;
    logic [31:0] t_synack;
    if (!table_model.exists(set)) return;
    t_syn = timeout_of(1'b0);
    t_synack = timeout_of(1'b1);
    foreach (table_model[set][i]) begin
      logic [31:0] age;
      age = now - table_model[set][i].stamp;
      if (age > (table_model[set][i].synack ? t_synack : t_syn)) begin
        model_count[2]++;
      end else begin
        kept.push_back(table_model[set][i]);
      end
    end
    table_model[set] = kept;
  endfunction

  function automatic ho_note_t note_of(mentry_t e, ho_state_e state);
    ho_note_t n;
    n = '0;
    n.state = state;
    n.init_dir = e.init_dir;
    n.isn_init = e.isn_init;
    n.isn_resp = e.isn_resp;
    n.ws_init = e.ws_init;
    n.ws_resp = e.ws_resp;
    n.ws_ok = e.ws_ok;
    n.sack_ok = e.sack_ok;
    n.ts_ok = e.ts_ok;
    n.mss = e.mss;
    return n;
  endfunction

  // Reference behaviour of one accepted descriptor
  function automatic kdesc_t model_step(kdesc_t d);
    kdesc_t r;
    int set;
    logic [63:0] sig;
    logic [31:0] now;
    int hit;
    tcp_flags_t f;
    mentry_t e;
    r = d;
    if (d.kind == KIND_CMD) return r;
    model_now = 32'(d.pkt.ts >> cfg.time_shift);
    if (d.kind != KIND_PKT) return r;
    if (d.pkt.proto == PROTO_UDP) begin
      r.may_insert = 1'b1;
      return r;
    end
    if (d.pkt.proto != PROTO_TCP) return r;

    now = model_now;
    set = int'(d.h2[15:2]);
    sig = {d.h1, d.h2};
    f   = d.pkt.flags;
    reclaim(set, now);
    if (!table_model.exists(set)) table_model[set] = {};
    hit = -1;
    foreach (table_model[set][i]) if (table_model[set][i].sig == sig) hit = i;

    if (f.syn && !f.ack) begin
      mentry_t n;
      n = '{default: '0};
      n.sig = sig;
      n.init_dir = d.dir;
      n.isn_init = d.pkt.seq;
      n.ws_init = d.pkt.opts.ws_valid ? d.pkt.opts.ws : 4'd0;
      n.ws_ok = d.pkt.opts.ws_valid;
      n.sack_ok = d.pkt.opts.sack_ok;
      n.ts_ok = d.pkt.opts.ts_valid;
      n.mss = d.pkt.opts.mss_valid ? d.pkt.opts.mss : 16'd0;
      n.stamp = now;
      if (hit >= 0) begin
        e = table_model[set][hit];
        table_model[set].delete(hit);
        if (e.init_dir == d.dir && e.isn_init == d.pkt.seq) begin
          e.stamp = now;
          n = e;
        end
      end else if (table_model[set].size() == HO_WAYS) begin
        int victim = -1;
        for (int i = HO_WAYS - 1; i >= 0 && victim < 0; i--) begin
          if (!table_model[set][i].synack) victim = i;
        end
        if (victim < 0) begin
          victim = HO_WAYS - 1;
          model_count[1]++;
        end else begin
          model_count[0]++;
        end
        table_model[set].delete(victim);
      end
      table_model[set].push_front(n);
      r.ho = note_of(n, n.synack ? HO_SYNACK : HO_SYN);
    end else if (f.syn && f.ack) begin
      if (hit >= 0) begin
        e = table_model[set][hit];
        if (e.init_dir != d.dir && d.pkt.ack == e.isn_init + 32'd1) begin
          logic [15:0] resp_mss;
          resp_mss = d.pkt.opts.mss_valid ? d.pkt.opts.mss : 16'd0;
          e.synack = 1'b1;
          e.isn_resp = d.pkt.seq;
          e.ws_resp = d.pkt.opts.ws_valid ? d.pkt.opts.ws : 4'd0;
          e.ws_ok = e.ws_ok && d.pkt.opts.ws_valid;
          e.sack_ok = e.sack_ok && d.pkt.opts.sack_ok;
          e.ts_ok = e.ts_ok && d.pkt.opts.ts_valid;
          if (e.mss == 0) e.mss = resp_mss;
          else if (resp_mss != 0 && resp_mss < e.mss) e.mss = resp_mss;
          e.stamp = now;
          table_model[set].delete(hit);
          table_model[set].push_front(e);
        end
        r.ho = note_of(e, e.synack ? HO_SYNACK : HO_SYN);
      end
    end else if (hit >= 0) begin
      e = table_model[set][hit];
      if (e.synack && f.ack && !f.rst && e.init_dir == d.dir && d.pkt.ack == e.isn_resp + 32'd1)
      begin
        r.ho = note_of(e, HO_DONE);
        table_model[set].delete(hit);
        model_count[3]++;
      end else begin
        r.ho = note_of(e, e.synack ? HO_SYNACK : HO_SYN);
      end
    end
    r.no_lookup  = f.syn;
    r.may_insert = !f.syn && (r.ho.state == HO_DONE || (d.pkt.mode.pickup_en && !f.rst));
    return r;
  endfunction

  // Descriptor builders
  function automatic kdesc_t tcp_desc(logic [31:0] h1, logic [31:0] h2, logic dir,
                                      logic [7:0] flags, logic [31:0] seq, logic [31:0] ack,
                                      logic [63:0] ts);
    kdesc_t d;
    d = '0;
    d.kind = KIND_PKT;
    d.h1 = h1;
    d.h2 = h2;
    d.dir = dir;
    d.key = '{default: '0};
    d.key.proto = PROTO_TCP;
    d.key.port_lo = 16'($urandom);
    d.pkt.proto = PROTO_TCP;
    d.pkt.ts = ts;
    d.pkt.mode.pickup_en = cfg.pickup_en;
    d.pkt.flags = flags;
    d.pkt.seq = seq;
    d.pkt.ack = ack;
    d.pkt.store_cell = PS_CELL_W'($urandom);
    d.pkt.pl_len = 16'($urandom_range(0, 1460));
    d.pkt.opts.mss_valid = $urandom_range(0, 3) != 0;
    d.pkt.opts.mss = 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(500, 9000));
    d.pkt.opts.ws_valid = $urandom_range(0, 1) == 1;
    d.pkt.opts.ws = 4'($urandom_range(0, 14));
    d.pkt.opts.sack_ok = $urandom_range(0, 1) == 1;
    d.pkt.opts.ts_valid = $urandom_range(0, 1) == 1;
    d.pkt.opts.tsval = $urandom;
    return d;
  endfunction

  localparam logic [7:0] F_SYN = 8'h02;
  localparam logic [7:0] F_SYNACK = 8'h12;
  localparam logic [7:0] F_ACK = 8'h10;
  localparam logic [7:0] F_PSHACK = 8'h18;
  localparam logic [7:0] F_RST = 8'h04;
  localparam logic [7:0] F_FINACK = 8'h11;

  function automatic logic [31:0] h2_for_set(int set);
    return {16'($urandom), 14'(set), 2'($urandom)};
  endfunction

  function automatic void push(kdesc_t d, int unsigned gap);
    stim_t s;
    s.desc = d;
    s.gap  = gap;
    stim.push_back(s);
  endfunction

  // Flows of the random and directed tests
  typedef struct {
    logic [31:0] h1;
    logic [31:0] h2;
    logic dir;
    logic [31:0] isn_i;
    logic [31:0] isn_r;
    int phase;
  } flow_t;

  logic [63:0] ts_now;
  localparam int unsigned TS_STEP = 8;

  function automatic kdesc_t flow_pkt(flow_t f, int kind);
    case (kind)
      0: return tcp_desc(f.h1, f.h2, f.dir, F_SYN, f.isn_i, $urandom, ts_now);
      1: return tcp_desc(f.h1, f.h2, !f.dir, F_SYNACK, f.isn_r, f.isn_i + 1, ts_now);
      2: return tcp_desc(f.h1, f.h2, f.dir, F_ACK, f.isn_i + 1, f.isn_r + 1, ts_now);
      default:
      return tcp_desc(f.h1, f.h2, $urandom_range(0, 1) == 1, F_PSHACK, $urandom, $urandom, ts_now);
    endcase
  endfunction

  function automatic flow_t new_flow(int set);
    flow_t f;
    f.h1 = $urandom;
    f.h2 = h2_for_set(set);
    f.dir = $urandom_range(0, 1) == 1;
    f.isn_i = $urandom;
    f.isn_r = $urandom;
    f.phase = 0;
    return f;
  endfunction

  // Random traffic over a few sets so that sets meet back to back
  task automatic gen_random(int unsigned n, int unsigned sets);
    flow_t flows[64];
    int base_set = $urandom_range(0, SETS - 64);
    for (int i = 0; i < 64; i++) flows[i] = new_flow(base_set + $urandom_range(0, sets - 1));
    for (int unsigned k = 0; k < n; k++) begin
      int i = $urandom_range(0, 63);
      int pick = $urandom_range(0, 99);
      kdesc_t d;
      ts_now += 64'($urandom_range(0, 3) * TS_STEP);
      if (pick < 5) begin
        d = tcp_desc(
            $urandom,
            h2_for_set(
                base_set + $urandom_range(0, sets - 1)
            ),
            1'b0,
            F_SYN,
            $urandom,
            0,
            ts_now
        );
      end else if (pick < 8) begin
        d = tcp_desc($urandom, $urandom, 1'b1, F_PSHACK, $urandom, $urandom, ts_now);
        d.pkt.proto = PROTO_UDP;
        d.key.proto = PROTO_UDP;
      end else if (pick < 10) begin
        d = tcp_desc($urandom, $urandom, 1'b1, F_SYN, $urandom, $urandom, ts_now);
        d.kind = KIND_EXC;
        d.no_lookup = 1'b1;
        d.pkt.err = PERR_L4_CSUM;
      end else if (pick < 12) begin
        d = '0;
        d.kind = KIND_CMD;
        d.cmd.op = CMD_AGE;
        d.cmd.tag = 8'($urandom);
        d.h1 = $urandom;
        d.h2 = h2_for_set(base_set);
      end else begin
        int step = flows[i].phase;
        if ($urandom_range(0, 9) == 0) step = $urandom_range(0, 3);
        d = flow_pkt(flows[i], step);
        case ($urandom_range(
            0, 19
        ))
          0: d.pkt.ack = d.pkt.ack + 1;
          1: d.pkt.flags.rst = 1'b1;
          2: d.pkt.seq = $urandom;
          3: d.dir = !d.dir;
          default: ;
        endcase
        if (step == flows[i].phase) flows[i].phase++;
        if (flows[i].phase > 4 || $urandom_range(0, 50) == 0) begin
          flows[i] = new_flow(base_set + $urandom_range(0, sets - 1));
        end
      end
      push(d, 0);
    end
  endtask

  // SYN flood on a few sets with legitimate handshakes in between
  flow_t legit[$];
  int legit_synack[int];
  task automatic gen_flood(int unsigned rounds);
    int sets[4];
    for (int s = 0; s < 4; s++) sets[s] = $urandom_range(0, SETS - 1);
    for (int unsigned k = 0; k < rounds; k++) begin
      flow_t f[3];
      for (int j = 0; j < 3; j++) begin
        f[j] = new_flow(sets[$urandom_range(0, 3)]);
        legit.push_back(f[j]);
        push(flow_pkt(f[j], 0), 0);
        for (int n = 0; n < 2; n++) begin
          push(tcp_desc(
               $urandom, h2_for_set(sets[$urandom_range(0, 3)]), 1'b0, F_SYN, $urandom, 0, ts_now),
               0);
        end
      end
      for (int j = 0; j < 3; j++) begin
        push(flow_pkt(f[j], 1), 0);
        for (int n = 0; n < 6; n++) begin
          push(tcp_desc(
               $urandom, h2_for_set(sets[$urandom_range(0, 3)]), 1'b0, F_SYN, $urandom, 0, ts_now),
               0);
        end
      end
      for (int j = 0; j < 3; j++) begin
        push(flow_pkt(f[j], 2), 0);
        push(flow_pkt(f[j], 3), 0);
      end
      ts_now += 64'(TS_STEP);
    end
  endtask

  // Background SYN-ACK-seen entries in their own sets
  task automatic add_background(int unsigned n, int first_set);
    for (int unsigned i = 0; i < n; i++) begin
      flow_t f = new_flow(first_set + int'(i));
      push(flow_pkt(f, 0), 0);
      push(flow_pkt(f, 1), 0);
    end
  endtask

  // Past every timeout, so that the final sweep does not depend on the order of the sets
  task automatic expire_all();
    ts_now += 64'(cfg.ho_timeout + cfg.ho_synack_floor + 10) * TS_STEP;
    push(flow_pkt(new_flow(3), 3), 40);
  endtask

  // Annotation that the last data segment of a flow must carry
  typedef struct {
    logic [63:0] sig;
    ho_state_e   state;
  } probe_t;

  probe_t probes[$];

  function automatic void expect_note(flow_t f, ho_state_e state);
    probe_t p;
    p.sig   = {f.h1, f.h2};
    p.state = state;
    probes.push_back(p);
  endfunction

  // Occupancy steps: probes expire exactly at the step in force
  task automatic gen_steps();
    int unsigned background = 0;
    int unsigned levels[4] = '{3, 13, 23, 33};
    for (int level = 0; level < 4; level++) begin
      flow_t older;
      flow_t younger;
      logic [31:0] limit;
      add_background(levels[level] - background, 1000 + int'(background));
      background = levels[level];
      older = new_flow(200 + level);
      younger = new_flow(300 + level);
      limit = cfg.ho_timeout >> ((level == 0) ? 0 : cfg.ho_steps[level-1].shift);
      push(flow_pkt(older, 0), 40);
      ts_now += 64'(2 * TS_STEP);
      push(flow_pkt(younger, 0), 0);
      ts_now += 64'(limit - 1) * TS_STEP;
      push(flow_pkt(older, 3), 40);
      push(flow_pkt(younger, 3), 0);
      expect_note(older, HO_NONE);
      expect_note(younger, HO_SYN);
      ts_now += 64'(TS_STEP);
    end
    expire_all();
  endtask

  // SYN-ACK floor: a SYN-ACK-seen entry outlives the shrunken timeout, a SYN-only one does not
  task automatic gen_floor();
    flow_t a;
    flow_t b;
    flow_t background[24];
    for (int i = 0; i < 24; i++) begin
      background[i] = new_flow(2000 + i);
      push(flow_pkt(background[i], 0), 0);
      push(flow_pkt(background[i], 1), 0);
    end
    a = new_flow(500);
    b = new_flow(500);
    push(flow_pkt(a, 0), 40);
    push(flow_pkt(b, 0), 0);
    push(flow_pkt(a, 1), 0);
    ts_now += 64'((cfg.ho_timeout >> cfg.ho_steps[0].shift) + 2) * TS_STEP;
    push(flow_pkt(b, 3), 40);
    push(flow_pkt(a, 2), 0);
    legit.push_back(a);
    expect_note(b, HO_NONE);

    // Past the floor the entry goes, while a refreshed background keeps the step in force
    a = new_flow(501);
    push(flow_pkt(a, 0), 40);
    push(flow_pkt(a, 1), 0);
    ts_now += 64'(cfg.ho_synack_floor - 500) * TS_STEP;
    for (int i = 0; i < 24; i++) push(flow_pkt(background[i], 1), 0);
    ts_now += 64'(502) * TS_STEP;
    push(flow_pkt(a, 2), 40);
    legit.push_back(a);
    expire_all();
  endtask

  // Retransmitted SYN, a SYN with a new ISN, a wrong SYN-ACK and the handshake after them
  task automatic gen_retransmit();
    for (int n = 0; n < 20; n++) begin
      flow_t f = new_flow(700 + n % 3);
      push(flow_pkt(f, 0), 0);
      ts_now += 64'(TS_STEP);
      push(flow_pkt(f, 0), $urandom_range(0, 4));
      if (n % 2 == 1) begin
        f.isn_i = $urandom;
        push(flow_pkt(f, 0), 0);
      end
      begin
        kdesc_t wrong = flow_pkt(f, 1);
        wrong.pkt.ack = wrong.pkt.ack + 5;
        push(wrong, $urandom_range(0, 2));
      end
      push(flow_pkt(f, 1), 0);
      push(flow_pkt(f, 1), $urandom_range(0, 2));
      push(flow_pkt(f, 3), 0);
      push(flow_pkt(f, 2), $urandom_range(0, 3));
      push(flow_pkt(f, 2), 0);
      legit.push_back(f);
    end
  endtask

  // Sweep: entries left to expire in many sets, reclaimed while the input is idle
  task automatic gen_sweep();
    for (int n = 0; n < 300; n++) begin
      flow_t f = new_flow($urandom_range(0, SETS - 1));
      push(flow_pkt(f, 0), 0);
      if (n % 3 == 0) push(flow_pkt(f, 1), 0);
    end
    ts_now += 64'(cfg.ho_timeout + 10) * TS_STEP;
    push(flow_pkt(new_flow(3), 3), 0);
  endtask

  // Cycle process: checks on the values before the edge, then new stimulus
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready) begin
        $error("input ready during reset");
        errors++;
      end
      ready_seen = 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        expected.push_back(model_step(in_desc));
        sent++;
        if (!ready_seen && in_reset_prev == 1'b0) held_after_reset++;
      end
      if (in_ready) ready_seen = 1'b1;
      if (out_valid && out_ready) begin
        kdesc_t e;
        received++;
        outputs.push_back(out_desc);
        if (expected.size() == 0) begin
          $error("output with nothing expected");
          errors++;
        end else begin
          e = expected.pop_front();
          if (out_desc !== e) begin
            $error(
                "mismatch at output %0d: h2 %h flags %h got ho %p no_lookup %0d may_insert %0d, expected ho %p no_lookup %0d may_insert %0d",
                received, e.h2, e.pkt.flags, out_desc.ho, out_desc.no_lookup, out_desc.may_insert,
                e.ho, e.no_lookup, e.may_insert);
            errors++;
          end
        end
      end
      if (cnt_inc[CNT_HO_EVICT_SYN]) dut_count[0]++;
      if (cnt_inc[CNT_HO_EVICT_SYNACK]) dut_count[1]++;
      if (cnt_inc[CNT_HO_EXPIRED]) dut_count[2]++;
      if (cnt_inc[CNT_HO_PROMOTED]) dut_count[3]++;

      if (out_valid || expected.size() == 0) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
        if (idle_cycles > WATCHDOG) $fatal(1, "watchdog: no output for %0d cycles", idle_cycles);
      end
    end
    in_reset_prev = !rst_n;

    // A held descriptor stays offered, also through a reset
    if (!in_valid || (rst_n && in_ready)) begin
      in_valid <= 1'b0;
      if (gap_left != 0) begin
        gap_left--;
      end else if (stim.size() != 0 && $urandom_range(0, 99) < valid_pct) begin
        if (stim[0].gap != 0) begin
          gap_left = stim[0].gap - 1;
          stim[0].gap = 0;
        end else begin
          in_desc  <= stim.pop_front().desc;
          in_valid <= 1'b1;
        end
      end
    end
    out_ready <= $urandom_range(0, 99) < ready_pct;
  end

  task automatic pulse_reset(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    expected.delete();
    table_model.delete();
    model_count = '{0, 0, 0, 0};
    dut_count   = '{0, 0, 0, 0};
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    int unsigned cycles = 0;
    while (!in_ready) begin
      @(posedge clk);
      cycles++;
      if (cycles > SETS + 100) $fatal(1, "watchdog: input not ready after initialization");
    end
  endtask

  task automatic drain();
    int unsigned cycles = 0;
    while (stim.size() != 0 || in_valid || expected.size() != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 2000000) $fatal(1, "watchdog: run did not finish");
    end
  endtask

  task automatic check(logic cond, string what);
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 6000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("resets=%d", reset_every)) reset_every = 0;
    void'($urandom(seed));

    cfg = '0;
    cfg.time_shift = 6'd3;
    cfg.pickup_en = $urandom_range(0, 1) == 1;
    // A timeout of 2^31 or more must act as 2^31 - 1, not expire every entry
    if (!$value$plusargs("ho_timeout=%h", timeout_arg)) timeout_arg = 32'd200;
    cfg.ho_timeout = timeout_arg;
    cfg.ho_synack_floor = 32'd0;
    in_valid = 1'b0;
    in_desc = '0;
    out_ready = 1'b0;
    ts_now = 64'd1000 * TS_STEP;

    case (test_name)
      "steps": begin
        cfg.ho_timeout = 32'd4000;
        cfg.ho_synack_floor = 32'd100000;
        cfg.ho_steps[0] = '{threshold: 16'd10, shift: 5'd1};
        cfg.ho_steps[1] = '{threshold: 16'd20, shift: 5'd2};
        cfg.ho_steps[2] = '{threshold: 16'd30, shift: 5'd3};
        cfg.ho_steps[3] = '{threshold: 16'd30, shift: 5'd3};
        gen_steps();
      end
      "floor": begin
        cfg.ho_timeout = 32'd4000;
        cfg.ho_synack_floor = 32'd1500;
        cfg.ho_steps[0] = '{threshold: 16'd16, shift: 5'd4};
        cfg.ho_steps[1] = '{threshold: 16'd16, shift: 5'd4};
        cfg.ho_steps[2] = '{threshold: 16'd16, shift: 5'd4};
        cfg.ho_steps[3] = '{threshold: 16'd16, shift: 5'd4};
        gen_floor();
      end
      "flood": begin
        cfg.ho_timeout = 32'd100000;
        cfg.pickup_en  = 1'b1;
        gen_flood(count / 40);
      end
      "retransmit": begin
        if (!$test$plusargs("ho_timeout")) cfg.ho_timeout = 32'd100000;
        gen_retransmit();
      end
      "sweep": begin
        cfg.ho_timeout = 32'd1000;
        gen_sweep();
      end
      default: gen_random(count, 4);
    endcase
    // PICKUP_EN written after every frame entered, which must not change their handling
    if ($test$plusargs("modeflip")) cfg.pickup_en = !cfg.pickup_en;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_every != 0) begin
      while (stim.size() > count / 4) begin
        wait_ready();
        repeat ($urandom_range(reset_every / 2, reset_every)) @(posedge clk);
        pulse_reset($urandom_range(1, 3));
      end
    end
    drain();

    // Let the sweep pass over every set, then compare with the reference after its own sweep
    repeat (SWEEP_IDLE) @(posedge clk);
    foreach (table_model[s]) reclaim(s, model_now);
    check(occupancy == 17'(model_occupancy()), $sformatf(
          "occupancy %0d, expected %0d", occupancy, model_occupancy()));
    check(dut_count[0] == model_count[0], $sformatf(
          "SYN evictions %0d, expected %0d", dut_count[0], model_count[0]));
    check(dut_count[1] == model_count[1], $sformatf(
          "SYN-ACK evictions %0d, expected %0d", dut_count[1], model_count[1]));
    check(dut_count[2] == model_count[2], $sformatf(
          "expired %0d, expected %0d", dut_count[2], model_count[2]));
    check(dut_count[3] == model_count[3], $sformatf(
          "promoted %0d, expected %0d", dut_count[3], model_count[3]));
    check(received != 0, "nothing received");

    // Handshakes that reached SYN-ACK complete, whatever else the set saw
    if (test_name == "flood" || test_name == "retransmit" || test_name == "floor") begin
      int unsigned reached;
      int unsigned done;
      int unsigned picked;
      reached = 0;
      done = 0;
      picked = 0;
      foreach (legit[i]) begin
        logic synack_seen;
        logic done_seen;
        synack_seen = 1'b0;
        done_seen   = 1'b0;
        foreach (outputs[j]) begin
          if ({outputs[j].h1, outputs[j].h2} == {legit[i].h1, legit[i].h2}) begin
            if (outputs[j].pkt.flags == F_SYNACK && outputs[j].ho.state == HO_SYNACK)
              synack_seen = 1'b1;
            if (outputs[j].ho.state == HO_DONE) done_seen = 1'b1;
          end
        end
        if (synack_seen) reached++;
        if (synack_seen && done_seen) done++;

        // An evicted handshake is picked up from its first segment after the SYN-ACK
        if (!synack_seen && test_name == "flood") begin
          foreach (outputs[j]) begin
            if ({outputs[j].h1, outputs[j].h2} == {legit[i].h1, legit[i].h2}
                && !outputs[j].pkt.flags.syn) begin
              picked++;
              check(outputs[j].ho.state == HO_NONE && outputs[j].may_insert,
                    "evicted handshake not offered for pickup");
            end
          end
        end
      end
      $display(
          "legitimate handshakes: %0d of %0d reached SYN-ACK, %0d of those completed, %0d segments of evicted ones offered for pickup",
          reached, legit.size(), done, picked);
      if (test_name == "flood") check(picked != 0, "no evicted handshake was seen");
      if (test_name == "floor") begin
        check(reached == 2 && done == 1, "SYN-ACK floor not applied");
      end else begin
        check(reached != 0 && done == reached, "a handshake that reached SYN-ACK was lost");
      end
    end
    foreach (probes[i]) begin
      ho_state_e   state;
      int unsigned found;
      found = 0;
      state = HO_NONE;
      foreach (outputs[j]) begin
        if ({outputs[j].h1, outputs[j].h2} == probes[i].sig && outputs[j].pkt.flags == F_PSHACK)
        begin
          state = outputs[j].ho.state;
          found++;
        end
      end
      check(found == 1 && state == probes[i].state, $sformatf(
            "probe %0d: state %0d, expected %0d", i, state, probes[i].state));
    end
    if (reset_every != 0) check(held_after_reset != 0, "no transfer in a first ready cycle");

    $display(
        "sent %0d received %0d occupancy %0d evict %0d/%0d expired %0d promoted %0d errors %0d",
        sent, received, occupancy, dut_count[0], dut_count[1], dut_count[2], dut_count[3], errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
