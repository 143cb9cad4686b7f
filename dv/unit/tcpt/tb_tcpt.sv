// Unit testbench of mly_tcpt: directed and random dispatches checked against tcpt_model
module tb_tcpt;
  import mly_pkg::*;
  import tcpt_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned STALL_CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic disp_valid = 1'b0;
  logic disp_ready;
  dispatch_t disp = '0;
  logic ret_valid;
  logic ret_ready = 1'b1;
  retire_t ret;
  logic od_valid;
  logic od_ready = 1'b1;
  odesc_t od;
  logic [NUM_QUEUES-1:0] queue_full = '0;
  logic [NUM_QUEUES-1:0] queue_pace = '0;
  logic rseg_valid;
  logic rseg_ready = 1'b1;
  rseg_t rseg;
  logic rret_valid = 1'b0;
  logic rret_ready;
  rret_t rret = '0;
  logic evt_valid;
  logic evt_ready = 1'b1;
  event_t evt;
  cnt_inc_t cnt_inc;
  logic skip_valid;
  logic [QUEUE_W-1:0] skip_queue;
  logic [SKIP_BYTES_W-1:0] skip_bytes;

  always #5 clk = !clk;

  // A join names only its cell, so the engine sees no flow ID on it; the model sees the full dispatch
  dispatch_t disp_dut;

  always_comb begin
    disp_dut = disp;
    if (disp.load == LOAD_JOIN && disp.desc.kind != KIND_EXC) disp_dut.flow_id = '0;
  end

  mly_tcpt #(
      .ENGINE(1)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_disp_valid(disp_valid),
      .o_disp_ready(disp_ready),
      .i_disp      (disp_dut),
      .o_ret_valid (ret_valid),
      .i_ret_ready (ret_ready),
      .o_ret       (ret),
      .o_od_valid  (od_valid),
      .i_od_ready  (od_ready),
      .o_od        (od),
      .i_queue_full(queue_full),
      .i_queue_pace(queue_pace),
      .o_rseg_valid(rseg_valid),
      .i_rseg_ready(rseg_ready),
      .o_rseg      (rseg),
      .i_rret_valid(rret_valid),
      .o_rret_ready(rret_ready),
      .i_rret      (rret),
      .o_evt_valid (evt_valid),
      .i_evt_ready (evt_ready),
      .o_evt       (evt),
      .o_cnt_inc   (cnt_inc),
      .o_skip_valid(skip_valid),
      .o_skip_queue(skip_queue),
      .o_skip_bytes(skip_bytes)
  );

  // Test state
  tcpt_model model;
  string test_name;
  int seed;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint last_progress = 0;
  longint seen_cnt[NUM_COUNTERS];
  int seen_od = 0;
  int seen_ev = 0;
  int idle_pct = 0;
  int od_stall_pct = 0;
  int ret_stall_pct = 0;
  int evt_stall_pct = 0;
  int qfull_pct = 0;
  int pace_pct = 0;
  bit got_od_pickup = 0;
  bit auto_reasm = 0;
  bit rseg_hold = 0;
  int next_store_cell = 0;
  dispatch_t disp_q[$];
  rret_t rret_q[$];
  rseg_t got_rseg[$];
  odesc_t seen_ods[$];
  retire_t seen_rets[$];
  int rseg_sent[CELLS_PER_ENGINE][2];
  longint first_disp_cycle[$];
  longint latency_min = 1000;
  longint latency_max = 0;
  bit measure_latency = 0;
  int seen_end[8];
  bit rate_on = 0;
  int rate_count = 0;
  longint rate_first = 0;
  longint rate_last = 0;
  longint want_cnt[cnt_e];
  // Gap records are counted by mly_out on the stream, so the test counts those the engine offers
  int unsigned seen_gaps;
  int want_gaps = -1;
  int want_end[end_reason_e];
  int seen_evtype[16];
  int want_evtype[evt_type_e];
  logic [7:0] seen_anomaly = '0;
  event_t seen_evs[$];
  int seen_skip_bytes = 0;

  typedef struct {
    bit is_rret;
    dispatch_t disp;
    rret_t rret;
  } pending_t;
  pending_t decide_q[$];
  // Same-cell decisions in consecutive cycles, by kind of the second item
  bit count_b2b = 0;
  int b2b_kind[3];
  longint last_decide_cycle = -10;
  int last_decide_cell = -1;

  typedef struct {
    int slot;
    flow_key_t key;
    logic [31:0] h2;
    bucket_t bucket;
    way_t way;
    logic [7:0] gen;
    bit udp;
  } tflow_t;

  // Checking
  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0d [%s]: %s", cycle, test_name, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void diff_rec(flow_rec_t a, flow_rec_t b);
    if (a.body.valid != b.body.valid) $display("  valid %0d exp %0d", a.body.valid, b.body.valid);
    if (a.body.gen != b.body.gen) $display("  gen %0d exp %0d", a.body.gen, b.body.gen);
    if (a.body.state != b.body.state) $display("  state %0d exp %0d", a.body.state, b.body.state);
    if (a.body.action != b.body.action)
      $display("  action %0d exp %0d", a.body.action, b.body.action);
    if (a.body.byte_limit != b.body.byte_limit)
      $display("  limit %0d exp %0d", a.body.byte_limit, b.body.byte_limit);
    if (a.body.init_dir != b.body.init_dir) $display("  init_dir differs");
    if (a.body.pickup != b.body.pickup) $display("  pickup differs");
    if (a.body.anomalies != b.body.anomalies)
      $display("  anomalies %h exp %h", a.body.anomalies, b.body.anomalies);
    if (a.body.last_seen != b.body.last_seen)
      $display("  last_seen %0d exp %0d", a.body.last_seen, b.body.last_seen);
    for (int d = 0; d < 2; d++) begin
      if (a.body.dirs[d] != b.body.dirs[d])
        $display(
            "  dir%0d isn %h/%h rcv %h/%h wrap %0d/%0d ack %h/%h win %h/%h ws %0d/%0d fin %0d/%0d pkts %0d/%0d sum %h/%h",
            d,
            a.body.dirs[d].isn,
            b.body.dirs[d].isn,
            a.body.dirs[d].rcv_nxt,
            b.body.dirs[d].rcv_nxt,
            a.body.dirs[d].wrap,
            b.body.dirs[d].wrap,
            a.body.dirs[d].hi_ack,
            b.body.dirs[d].hi_ack,
            a.body.dirs[d].window,
            b.body.dirs[d].window,
            a.body.dirs[d].wscale,
            b.body.dirs[d].wscale,
            a.body.dirs[d].fin,
            b.body.dirs[d].fin,
            a.body.dirs[d].pkts,
            b.body.dirs[d].pkts,
            a.body.dirs[d].rsum,
            b.body.dirs[d].rsum
        );
    end
  endfunction

  function automatic string od_str(odesc_t o);
    return $sformatf(
        "type %0d fid %h dir %0d off %0d len %0d flags %b err %0d src %0d cell %0d boff %0d free %0d ts %0d h2 %h",
        o.hdr.rtype,
        o.hdr.flow_id,
        o.hdr.dir,
        o.hdr.offset,
        o.hdr.len,
        o.hdr.flags,
        o.hdr.err,
        o.src,
        o.store_cell,
        o.byte_offset,
        o.free_frame,
        o.hdr.ts,
        o.h2_low
    );
  endfunction

  function automatic string ev_str(event_t e);
    return $sformatf(
        "type %0d tag %0d status %0d reason %0d fid %h anom %h pkts %0d/%0d bytes %0d/%0d",
        e.body.etype,
        e.body.tag,
        e.body.status,
        e.body.reason,
        e.body.flow_id,
        e.body.anomalies,
        e.body.pkts0,
        e.body.pkts1,
        e.body.bytes0,
        e.body.bytes1
    );
  endfunction

  // Monitor: inputs go to the model in acceptance order, outputs are compared in order
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      last_progress = cycle;
      decide_q.delete();
      if (disp_ready || rret_ready) fail("input accepted in reset");
      if (od_valid || ret_valid || evt_valid || rseg_valid) fail("output offered in reset");
    end else begin
      // The engine reads the queue flags when it decides an item, so the model takes it then
      if (dut.s1_adv) begin
        if (count_b2b && last_decide_cycle == cycle - 1 && last_decide_cell == int'(dut.s1_cell))
          b2b_kind[dut.s1_item_r.is_rret ? 2 : (dut.s1_item_r.disp.desc.kind == KIND_CMD ? 1 : 0)]++;
        last_decide_cycle = cycle;
        last_decide_cell = int'(dut.s1_cell);
        if (dut.s1_item_r.is_slot) begin
          // The flush of an end slot comes from inside the engine
          model.flush_held(int'(dut.u_ends.slot_r[dut.s1_item_r.slot].ecell),
                           dut.u_ends.slot_r[dut.s1_item_r.slot].id, queue_full);
        end else if (decide_q.size() == 0) fail("decided an item that was never accepted");
        else begin
          pending_t p;
          p = decide_q.pop_front();
          model.two_room = dut.two_room;
          if (p.is_rret) model.give_back(p.rret, queue_full);
          else model.dispatch(p.disp, queue_full);
        end
      end
      model.watch_flags(queue_full);
      if (disp_valid && disp_ready) begin
        decide_q.push_back('{is_rret: 1'b0, disp: disp, rret: '0});
        if (measure_latency) first_disp_cycle.push_back(cycle);
        if (rate_on) begin
          if (rate_count == 0) rate_first = cycle;
          rate_last = cycle;
          rate_count++;
        end
        last_progress = cycle;
      end
      if (rret_valid && rret_ready) begin
        decide_q.push_back('{is_rret: 1'b1, disp: '0, rret: rret});
        last_progress = cycle;
      end
      if (ret_valid && ret_ready) begin
        checks++;
        last_progress = cycle;
        seen_rets.push_back(ret);
        if (model.exp_ret.size() == 0) fail("unexpected retire");
        else begin
          retire_t x;
          int need_od;
          int need_ev;
          x = model.exp_ret.pop_front();
          need_od = model.ret_need_od.pop_front();
          need_ev = model.ret_need_ev.pop_front();
          if (seen_od < need_od)
            fail($sformatf("retire before its records (%0d of %0d)", seen_od, need_od));
          if (seen_ev < need_ev)
            fail($sformatf("retire before its events (%0d of %0d)", seen_ev, need_ev));
          if (ret != x) begin
            fail($sformatf(
                 "retire mismatch: cell %0d/%0d untracked %0d/%0d end %0d/%0d free %0d/%0d store %0d/%0d",
                 ret.ecell,
                 x.ecell,
                 ret.untracked,
                 x.untracked,
                 ret.end_flow,
                 x.end_flow,
                 ret.free_frame,
                 x.free_frame,
                 ret.store_cell,
                 x.store_cell
                 ));
            diff_rec(ret.rec, x.rec);
          end
        end
      end
      if (od_valid && od_ready && od.hdr.rtype == REC_GAP) seen_gaps++;
      if (od_valid && od_ready && od.src == OSRC_SEGMENT && od.hdr.flags.pickup) got_od_pickup = 1;
      if (od_valid && od_ready) begin
        checks++;
        seen_od++;
        last_progress = cycle;
        if (measure_latency && first_disp_cycle.size() > 0) begin
          longint lat;
          lat = cycle - first_disp_cycle.pop_front();
          if (lat < latency_min) latency_min = lat;
          if (lat > latency_max) latency_max = lat;
        end
        seen_ods.push_back(od);
        if (model.exp_od.size() == 0) fail($sformatf("unexpected record %s", od_str(od)));
        else begin
          odesc_t x;
          x = model.exp_od.pop_front();
          if (od != x)
            fail($sformatf("record mismatch\n   got %s\n   exp %s", od_str(od), od_str(x)));
        end
      end
      if (evt_valid && evt_ready) begin
        checks++;
        seen_ev++;
        last_progress = cycle;
        if (evt.body.etype == EVT_FLOW_END) seen_end[evt.body.reason]++;
        if (evt.body.etype == EVT_ANOMALY) seen_anomaly |= evt.body.anomalies;
        seen_evtype[evt.body.etype]++;
        seen_evs.push_back(evt);
        if (model.verbose) $display("event %s", ev_str(evt));
        if (model.exp_ev.size() == 0) fail($sformatf("unexpected event %s", ev_str(evt)));
        else begin
          event_t x;
          x = model.exp_ev.pop_front();
          if (evt != x)
            fail($sformatf("event mismatch\n   got %s\n   exp %s", ev_str(evt), ev_str(x)));
        end
      end
      if (rseg_valid && rseg_ready) begin
        checks++;
        last_progress = cycle;
        got_rseg.push_back(rseg);
        if (model.exp_rseg.size() == 0) fail("unexpected out-of-order segment");
        else begin
          rseg_t x;
          x = model.exp_rseg.pop_front();
          if (rseg != x)
            fail($sformatf(
                 "segment mismatch: cell %0d/%0d dir %0d/%0d rdir %0d/%0d rcv %h/%h wrap %0d/%0d isn %h/%h fid %h/%h",
                 rseg.ecell,
                 x.ecell,
                 rseg.dir,
                 x.dir,
                 rseg.rdir,
                 x.rdir,
                 rseg.rcv_nxt,
                 x.rcv_nxt,
                 rseg.wrap,
                 x.wrap,
                 rseg.isn,
                 x.isn,
                 rseg.flow_id,
                 x.flow_id
                 ));
        end
        if (auto_reasm) reasm_reply(rseg);
      end
      if (skip_valid) begin
        checks++;
        seen_skip_bytes += int'(skip_bytes);
        if (model.exp_skip_queue.size() == 0)
          fail($sformatf("unexpected skip report: queue %0d, %0d bytes", skip_queue, skip_bytes));
        else begin
          int q;
          int n;
          q = model.exp_skip_queue.pop_front();
          n = model.exp_skip_bytes.pop_front();
          if (int'(skip_queue) != q || int'(skip_bytes) != n)
            fail($sformatf("skip report: queue %0d, %0d bytes, expected queue %0d, %0d bytes",
                           skip_queue, skip_bytes, q, n));
        end
      end
      for (int i = 0; i < NUM_COUNTERS; i++) if (cnt_inc[i]) seen_cnt[i]++;
    end
    if (cycle - last_progress > STALL_CYCLES && (disp_q.size() > 0 || model.exp_ret.size() > 0))
      $fatal(1, "watchdog: no progress for %0d cycles in %s", STALL_CYCLES, test_name);
    if (cycle > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, WATCHDOG_CYCLES);
  end

  // Stand-in for the out-of-order path in random runs: retire each segment, sometimes hand back
  function automatic void reasm_reply(rseg_t s);
    rret_t r;
    logic  d;
    d = s.rdir;
    if (s.desc.pkt.pl_len == 0 && !s.desc.pkt.flags.fin) d = !s.rdir;
    rseg_sent[s.ecell][d]++;
    if (s.desc.pkt.pl_len != 0 && $urandom_range(0, 2) == 0) begin
      r = '0;
      r.kind = RRET_OUTPUT;
      r.ecell = s.ecell;
      r.dir = d;
      r.odesc.hdr.rtype = REC_DATA;
      r.odesc.hdr.flow_id = s.flow_id;
      r.odesc.hdr.dir = d;
      r.odesc.hdr.offset = {16'd0, s.wrap, s.desc.pkt.seq - s.isn - 32'd1};
      r.odesc.hdr.len = 32'(s.desc.pkt.pl_len);
      r.odesc.hdr.ts = s.desc.pkt.ts;
      r.odesc.h2_low = s.desc.h2[15:0];
      r.odesc.src = OSRC_SEGMENT;
      r.odesc.block = 20'($urandom());
      rret_q.push_back(r);
    end
    if ($urandom_range(0, 3) == 0) begin
      r = '0;
      r.kind = RRET_SUMMARY;
      r.ecell = s.ecell;
      r.odesc.hdr.flow_id = s.flow_id;
      r.dir = d;
      r.rcv_nxt = s.rcv_nxt;
      r.wrap = s.wrap;
      r.rsum.at_quota = 1'($urandom_range(0, 1));
      r.rsum.hole_end = s.desc.pkt.seq[HOLE_END_W-1:0];
      r.rsum.range_count = 4'($urandom_range(1, 8));
      r.rsum.blocks = 12'($urandom_range(1, 100));
      r.ooo_segment = 1'($urandom_range(0, 1));
      rret_q.push_back(r);
    end
    if ($urandom_range(0, 2) == 0) begin
      r = '0;
      r.kind = RRET_HANDBACK;
      r.ecell = s.ecell;
      r.odesc.hdr.flow_id = s.flow_id;
      r.dir = d;
      r.processed = 6'(rseg_sent[s.ecell][d] - ($urandom_range(0, 3) == 0 ? 1 : 0));
      r.rcv_nxt = s.desc.pkt.seq + s.desc.pkt.pl_len;
      r.wrap = s.wrap;
      rret_q.push_back(r);
    end
    r = '0;
    r.kind = RRET_RETIRE;
    r.ecell = s.ecell;
    r.dir = d;
    r.odesc.hdr.flow_id = s.flow_id;
    r.odesc.free_frame = 1'b1;
    r.odesc.store_cell = s.desc.pkt.store_cell;
    rret_q.push_back(r);
  endfunction

  // Drivers and back-pressure, changed on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      disp_valid <= 1'b0;
      rret_valid <= 1'b0;
    end else begin
      if (disp_valid && disp_ready_sampled) begin
        disp_valid <= 1'b0;
      end
      if (rret_valid && rret_ready_sampled) begin
        rret_valid <= 1'b0;
      end
    end
    od_ready   <= ($urandom_range(0, 99) >= od_stall_pct);
    ret_ready  <= ($urandom_range(0, 99) >= ret_stall_pct);
    evt_ready  <= ($urandom_range(0, 99) >= evt_stall_pct);
    rseg_ready <= ($urandom_range(0, 99) >= od_stall_pct) && !rseg_hold;
  end

  logic disp_ready_sampled;
  logic rret_ready_sampled;
  always @(posedge clk) begin
    disp_ready_sampled <= disp_valid && disp_ready;
    rret_ready_sampled <= rret_valid && rret_ready;
  end

  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if (!disp_valid && disp_q.size() > 0 && $urandom_range(0, 99) >= idle_pct) begin
        disp <= disp_q.pop_front();
        disp_valid <= 1'b1;
      end
      if (!rret_valid && rret_q.size() > 0 && $urandom_range(0, 99) >= idle_pct) begin
        rret <= rret_q.pop_front();
        rret_valid <= 1'b1;
      end
      if (qfull_pct > 0 && $urandom_range(0, 3) == 0) begin
        for (int q = 0; q < NUM_QUEUES; q++) queue_full[q] <= ($urandom_range(0, 99) < qfull_pct);
      end
      if (pace_pct > 0 && $urandom_range(0, 3) == 0) begin
        for (int q = 0; q < NUM_QUEUES; q++) queue_pace[q] <= ($urandom_range(0, 99) < pace_pct);
      end
    end
  end

  // Stimulus helpers

  // A frame carries the modes in force when it entered, as mly_parse takes them
  function automatic frame_mode_t entry_mode();
    frame_mode_t m;
    m.default_action = cfg.default_action;
    m.default_byte_limit = cfg.default_byte_limit;
    m.overlap_last_wins = cfg.overlap_last_wins;
    m.pickup_en = cfg.pickup_en;
    m.exc_malformed_en = cfg.exc_malformed_en;
    m.exc_other_en = cfg.exc_other_en;
    return m;
  endfunction

  function automatic tflow_t mk_flow(int cell_no, bit udp, int index);
    tflow_t f;
    f.slot = cell_no;
    f.udp = udp;
    f.key = '0;
    f.key.addr_lo = 128'h0a00_0001 + index;
    f.key.addr_hi = 128'h0a00_8001 + index;
    f.key.port_lo = 16'(1000 + index);
    f.key.port_hi = 16'd80;
    f.key.proto = udp ? PROTO_UDP : PROTO_TCP;
    f.h2 = 32'($urandom());
    f.bucket = 22'(index * 7 + 3);
    f.way = 2'(index);
    f.gen = 8'(index * 3);
    return f;
  endfunction

  function automatic flow_rec_t table_rec(tflow_t f);
    flow_rec_t r;
    r = '0;
    r.body.valid = 1'b1;
    r.body.gen = f.gen;
    r.body.key = f.key;
    r.body.state = FST_OPEN;
    return r;
  endfunction

  function automatic dispatch_t mk_pkt(tflow_t f, load_e load, bit dir, logic [31:0] seq,
                                       logic [31:0] ack, logic [7:0] flag_bits, int pl,
                                       logic [15:0] window, logic [63:0] ts);
    dispatch_t dp;
    dp = '0;
    dp.desc.kind = KIND_PKT;
    dp.desc.key = f.key;
    dp.desc.dir = dir;
    dp.desc.h1 = 32'(f.bucket);
    dp.desc.h2 = f.h2;
    dp.desc.pkt.ts = ts;
    dp.desc.pkt.mode = entry_mode();
    dp.desc.pkt.store_cell = PS_CELL_W'(next_store_cell);
    next_store_cell = (next_store_cell + 1) % PS_CELLS;
    dp.desc.pkt.proto = f.key.proto;
    dp.desc.pkt.pl_offset = f.udp ? 12'd42 : 12'd54;
    dp.desc.pkt.pl_len = 16'(pl);
    dp.desc.pkt.frame_len = FLEN_W'(pl + (f.udp ? 42 : 54));
    dp.desc.pkt.seq = seq;
    dp.desc.pkt.ack = ack;
    dp.desc.pkt.flags = flag_bits;
    dp.desc.pkt.window = window;
    dp.ecell = ECELL_W'(f.slot);
    dp.load = load;
    dp.flow_id.bucket = f.bucket;
    dp.flow_id.way = f.way;
    dp.flow_id.gen = f.gen;
    if (load == LOAD_NEW) dp.rec = table_rec(f);
    return dp;
  endfunction

  function automatic dispatch_t mk_cmd(tflow_t f, load_e load, cmd_op_e op, logic [7:0] tag,
                                       logic [63:0] ts);
    dispatch_t dp;
    dp = '0;
    dp.desc.kind = KIND_CMD;
    dp.desc.key = f.key;
    dp.desc.h2 = f.h2;
    dp.desc.pkt.ts = ts;
    dp.desc.cmd.ts = ts;
    dp.desc.cmd.op = op;
    dp.desc.cmd.src = (op == CMD_AGE) ? CSRC_AGE : CSRC_HOST;
    dp.desc.cmd.tag = tag;
    dp.desc.cmd.key = f.key;
    dp.ecell = ECELL_W'(f.slot);
    dp.load = load;
    dp.flow_id.bucket = f.bucket;
    dp.flow_id.way = f.way;
    dp.flow_id.gen = f.gen;
    if (load == LOAD_NEW) dp.rec = table_rec(f);
    return dp;
  endfunction

  function automatic ho_note_t done_note(bit init_dir, logic [31:0] isn_i, logic [31:0] isn_r,
                                         bit ws_ok, logic [3:0] ws_i, logic [3:0] ws_r);
    ho_note_t h;
    h = '0;
    h.state = HO_DONE;
    h.init_dir = init_dir;
    h.isn_init = isn_i;
    h.isn_resp = isn_r;
    h.ws_ok = ws_ok;
    h.ws_init = ws_i;
    h.ws_resp = ws_r;
    return h;
  endfunction

  localparam logic [7:0] F_ACK = 8'h10;
  localparam logic [7:0] F_PSH_ACK = 8'h18;
  localparam logic [7:0] F_FIN_ACK = 8'h11;
  localparam logic [7:0] F_RST = 8'h04;
  localparam logic [7:0] F_RST_ACK = 8'h14;
  localparam logic [7:0] F_SYN = 8'h02;

  task automatic send(dispatch_t dp);
    disp_q.push_back(dp);
  endtask

  // Every return item carries its flow ID; a directed test that leaves it out gets the cell's
  // current generation
  task automatic give(rret_t r);
    if (r.odesc.hdr.flow_id == '0) r.odesc.hdr.flow_id.gen = model.cells[r.ecell].body.gen;
    rret_q.push_back(r);
  endtask

  // Retires of every item seen on the segment port so far, as mly_reasm would send them
  task automatic retire_sent();
    rret_t r;
    foreach (got_rseg[i]) begin
      r = '0;
      r.kind = RRET_RETIRE;
      r.ecell = got_rseg[i].ecell;
      r.odesc.hdr.flow_id = got_rseg[i].flow_id;
      r.odesc.store_cell = got_rseg[i].desc.pkt.store_cell;
      r.odesc.free_frame = (got_rseg[i].op == ROP_SEGMENT);
      give(r);
    end
    got_rseg.delete();
    drain();
  endtask

  // Hand-counted counter value at this point of a test
  function automatic void expect_now(cnt_e c, longint n);
    if (seen_cnt[c] != n)
      fail($sformatf("count %s: %0d here, expected %0d", c.name(), seen_cnt[c], n));
  endfunction

  // Hand-computed record that must have been seen
  function automatic void want_record(rec_type_e rtype, logic [63:0] offset, logic [31:0] len);
    foreach (seen_ods[i])
    if (seen_ods[i].hdr.rtype == rtype && seen_ods[i].hdr.offset == offset && seen_ods[i].hdr.len == len)
      return;
    fail($sformatf("no record of type %0d at offset %h with %0d bytes", rtype, offset, len));
  endfunction

  // Waits until every queued input was taken and every expected output seen
  task automatic drain();
    int n;
    n = 0;
    while ((disp_q.size() > 0 || rret_q.size() > 0 || disp_valid || rret_valid ||
            decide_q.size() > 0 || model.exp_ret.size() > 0 || model.exp_od.size() > 0 || model.exp_ev.size() > 0 ||
            model.exp_rseg.size() > 0) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model.reset();
    disp_q.delete();
    rret_q.delete();
    seen_od = 0;
    seen_ev = 0;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void set_cfg_defaults();
    cfg = '0;
    cfg.dp_enable = 1'b1;
    cfg.queue_count = 5'd16;
    cfg.default_action = ACT_REASSEMBLE;
    cfg.default_byte_limit = 24'd1000;
    cfg.time_shift = 6'd4;
    cfg.idle_timeout = 32'd1000;
    cfg.closed_timeout = 32'd100;
    cfg.exc_malformed_en = 1'b1;
    cfg.exc_other_en = 1'b0;
  endfunction

  `include "tcpt_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "inorder";
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    model = new();
    model.verbose = $test$plusargs("verbose");
    set_cfg_defaults();
    model.cfg = cfg;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      seen_cnt[i]  = 0;
      seen_gaps = 0;
      model.cnt[i] = 0;
    end
    do_reset(4);
    run_test(test_name);
    drain();
    if (model.exp_skip_queue.size() != 0)
      fail($sformatf("%0d skip reports missing at end", model.exp_skip_queue.size()));
    if (model.exp_ret.size() != 0 || model.exp_od.size() != 0 || model.exp_ev.size() != 0 ||
        model.exp_rseg.size() != 0)
      fail($sformatf(
           "outputs missing at end: %0d retires, %0d records, %0d events, %0d segments",
           model.exp_ret.size(),
           model.exp_od.size(),
           model.exp_ev.size(),
           model.exp_rseg.size()
           ));
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (seen_cnt[i] != model.cnt[i])
        fail($sformatf("counter %s: %0d, expected %0d", cnt_e'(i), seen_cnt[i], model.cnt[i]));
    end
    // Hand-counted outcomes of the directed tests
    if (model.held.size() != 0) fail($sformatf("%0d flow ends still held at the end", model.held.size()));
    if (want_gaps >= 0 && seen_gaps != want_gaps)
      fail($sformatf("gap records offered: %0d, expected %0d", seen_gaps, want_gaps));
    foreach (want_cnt[c])
    if (seen_cnt[c] != want_cnt[c])
      fail($sformatf("directed count %s: %0d, expected %0d", c.name(), seen_cnt[c], want_cnt[c]));
    foreach (want_end[r])
    if (seen_end[r] != want_end[r])
      fail($sformatf("flow ends %s: %0d, expected %0d", r.name(), seen_end[r], want_end[r]));
    foreach (want_evtype[t])
    if (seen_evtype[t] != want_evtype[t])
      fail($sformatf("events %s: %0d, expected %0d", t.name(), seen_evtype[t], want_evtype[t]));
    if (checks == 0) fail("nothing was checked");
    if (measure_latency)
      $display("latency dispatch to record: %0d..%0d cycles", latency_min, latency_max);
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
