// Test programs of tb_tcpt, selected with +test=NAME

// Segments of one direction with overlaps and exact retransmissions
task automatic stream(tflow_t f, bit dir, ref logic [31:0] next_seq, input logic [31:0] ack,
                      input int count, input int max_len, ref logic [63:0] ts);
  for (int i = 0; i < count; i++) begin
    int len;
    int back;
    len  = $urandom_range(1, max_len);
    back = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 60) : 0;
    ts += 64'($urandom_range(10, 200));
    send(mk_pkt(f, LOAD_JOIN, dir, next_seq - back, ack, F_PSH_ACK, len + back, 16'hffff, ts));
    if ($urandom_range(0, 5) == 0) begin
      send(mk_pkt(f, LOAD_JOIN, dir, next_seq - back, ack, F_PSH_ACK, len + back, 16'hffff, ts));
    end
    next_seq += len;
  end
endtask

task automatic test_inorder();
  tflow_t a;
  tflow_t b;
  tflow_t u;
  logic [31:0] sa0;
  logic [31:0] sa1;
  logic [31:0] sb0;
  logic [31:0] sb1;
  logic [63:0] ts;
  idle_pct = 30;
  od_stall_pct = 30;
  ret_stall_pct = 20;
  ts = 64'd1000;
  a = mk_flow(3, 0, 1);
  b = mk_flow(10, 0, 2);
  u = mk_flow(20, 1, 3);
  sa0 = 32'd1001;
  sa1 = 32'd5001;
  send(mk_pkt(a, LOAD_NEW, 1'b1, sa0, sa1, F_ACK, 0, 16'd4000, ts));
  disp_q[$].desc.ho = done_note(1'b1, 32'd1000, 32'd5000, 1'b1, 4'd7, 4'd8);
  stream(a, 1'b1, sa0, sa1, 20, 300, ts);
  stream(a, 1'b0, sa1, sa0, 20, 300, ts);
  // Fixed trims: exact repeat, overlap with new bytes, and a segment ending at rcv_nxt
  send(mk_pkt(a, LOAD_JOIN, 1'b1, sa0 - 100, sa1, F_PSH_ACK, 100, 16'hffff, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, sa0 - 40, sa1, F_PSH_ACK, 90, 16'hffff, ts));
  sa0 += 50;
  send(mk_pkt(a, LOAD_JOIN, 1'b1, sa0 - 1, sa1, F_PSH_ACK, 1, 16'hffff, ts));
  sb0 = 32'h1234_5678;
  sb1 = 32'h8765_4321;
  send(mk_pkt(b, LOAD_NEW, 1'b0, sb0, sb1, F_PSH_ACK, 200, 16'd100, ts));
  sb0 += 200;
  stream(b, 1'b0, sb0, sb1, 10, 1400, ts);
  stream(b, 1'b1, sb1, sb0, 10, 1400, ts);
  send(mk_pkt(u, LOAD_NEW, 1'b1, 0, 0, 8'h00, 100, 16'd0, ts));
  for (int i = 0; i < 20; i++) begin
    send(mk_pkt(
         u, LOAD_JOIN, 1'($urandom_range(0, 1)), 0, 0, 8'h00, $urandom_range(0, 1400), 16'd0, ts));
  end
endtask

task automatic test_b2b();
  tflow_t a;
  tflow_t b;
  logic [31:0] s0;
  logic [31:0] s1;
  logic [31:0] t0;
  logic [63:0] ts;
  idle_pct = 0;
  ts = 64'd500;
  a = mk_flow(5, 0, 4);
  b = mk_flow(6, 0, 5);
  s0 = 32'd70001;
  s1 = 32'd90001;
  t0 = 32'd10;
  send(mk_pkt(a, LOAD_NEW, 1'b0, s0, s1, F_ACK, 0, 16'd1000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd70000, 32'd90000, 1'b0, 4'd0, 4'd0);
  send(mk_pkt(b, LOAD_NEW, 1'b0, t0, 0, F_PSH_ACK, 10, 16'd1000, ts));
  t0 += 10;
  drain();
  for (int phase = 0; phase < 2; phase++) begin
    rate_on = (phase == 0);
    for (int i = 0; i < 40; i++) begin
      bit dir;
      int len;
      dir = 1'($urandom_range(0, 1));
      len = $urandom_range(1, 200);
      ts += 1;
      if (dir) begin
        send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, s0, F_PSH_ACK, len, 16'd1000, ts));
        s1 += len;
      end else begin
        send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, s1, F_PSH_ACK, len, 16'd1000, ts));
        s0 += len;
      end
      if (i % 3 == 0) begin
        send(mk_pkt(b, LOAD_JOIN, 1'b0, t0, 0, F_PSH_ACK, 7, 16'd1000, ts));
        t0 += 7;
      end
    end
    if (phase == 0) begin
      wait (disp_q.size() == 0 && !disp_valid);
      rate_on = 0;
      // One dispatch per cycle while nothing pushes back
      $display("dispatch rate: %0d dispatches in %0d cycles", rate_count - 1,
               rate_last - rate_first);
      if (rate_count < 2 || (rate_count - 1) * 100 < (rate_last - rate_first) * 95)
        fail("dispatch rate below one per cycle");
    end
    drain();
    od_stall_pct  = 50;
    ret_stall_pct = 30;
  end
endtask

// Record picked up from the table with the given offsets
function automatic flow_rec_t made_rec(tflow_t f, logic [31:0] isn0, logic [31:0] rel0,
                                       logic [15:0] wrap0, logic [31:0] isn1);
  flow_rec_t r;
  r = table_rec(f);
  r.body.first_seen = 32'd10;
  r.body.last_seen = 32'd10;
  r.body.action = ACT_REASSEMBLE;
  r.body.dirs[0].isn = isn0;
  r.body.dirs[0].rcv_nxt = isn0 + 32'd1 + rel0;
  r.body.dirs[0].wrap = wrap0;
  r.body.dirs[0].window = 16'hffff;
  r.body.dirs[0].wscale = 4'd2;
  r.body.dirs[1].isn = isn1;
  r.body.dirs[1].rcv_nxt = isn1 + 32'd1;
  r.body.dirs[1].window = 16'hffff;
  r.body.dirs[1].wscale = 4'd2;
  r.body.dirs[0].started = 1'b1;
  r.body.dirs[1].started = 1'b1;
  return r;
endfunction

task automatic test_wrap();
  tflow_t a;
  tflow_t b;
  tflow_t c;
  logic [31:0] s0;
  logic [31:0] s1;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd100;
  idle_pct = 20;
  // Sequence space wraps through zero
  a = mk_flow(7, 0, 6);
  s0 = 32'hffff_ff00;
  s1 = 32'h0000_0100;
  send(mk_pkt(a, LOAD_NEW, 1'b0, s0 + 1, s1 + 1, F_ACK, 0, 16'd60000, ts));
  disp_q[$].desc.ho = done_note(1'b0, s0, s1, 1'b0, 4'd0, 4'd0);
  s0 += 1;
  s1 += 1;
  for (int i = 0; i < 6; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, s1, F_PSH_ACK, 100, 16'd60000, ts));
    s0 += 100;
  end
  send(mk_pkt(a, LOAD_JOIN, 1'b0, s0 - 150, s1, F_PSH_ACK, 200, 16'd60000, ts));
  s0 += 50;
  // Offset wraps past 2^32 once and past the top of the wrap count
  b = mk_flow(8, 0, 7);
  dp = mk_pkt(b, LOAD_RECORD, 1'b0, 32'h0, 32'h0, F_PSH_ACK, 0, 16'hffff, ts);
  dp.rec = made_rec(b, 32'h4000_0000, 32'hffff_ff80, 16'd1, 32'h10);
  s0 = dp.rec.body.dirs[0].rcv_nxt;
  dp.desc.pkt.seq = s0;
  dp.desc.pkt.pl_len = 16'd200;
  send(dp);
  s0 += 200;
  send(mk_pkt(b, LOAD_JOIN, 1'b0, s0, 32'h11, F_PSH_ACK, 300, 16'hffff, ts));
  c = mk_flow(9, 0, 8);
  dp = mk_pkt(c, LOAD_RECORD, 1'b0, 32'h0, 32'h0, F_PSH_ACK, 0, 16'hffff, ts);
  dp.rec = made_rec(c, 32'hffff_fff0, 32'hffff_fff0, 16'hffff, 32'h10);
  s0 = dp.rec.body.dirs[0].rcv_nxt;
  dp.desc.pkt.seq = s0;
  dp.desc.pkt.pl_len = 16'd100;
  send(dp);
  s0 += 100;
  send(mk_pkt(c, LOAD_JOIN, 1'b0, s0, 32'h11, F_PSH_ACK, 30, 16'hffff, ts));
  drain();
  // Offsets worked out by hand
  want_record(REC_DATA, 64'd500, 32'd100);
  want_record(REC_DATA, 64'd600, 32'd50);
  want_record(REC_DATA, 64'h1_ffff_ff80, 32'd200);
  want_record(REC_DATA, 64'h2_0000_0048, 32'd300);
  want_record(REC_DATA, 64'hffff_ffff_fff0, 32'd100);
  want_record(REC_DATA, 64'h0000_0000_0054, 32'd30);
endtask

// Fresh flow with a completed handshake and the responder's window set
task automatic open_flow(tflow_t f, logic [31:0] isn0, logic [31:0] isn1, bit ws_ok,
                         logic [3:0] scale, logic [15:0] window, logic [63:0] ts);
  send(mk_pkt(f, LOAD_NEW, 1'b0, isn0 + 1, isn1 + 1, F_ACK, 0, 16'd9000, ts));
  disp_q[$].desc.ho = done_note(1'b0, isn0, isn1, ws_ok, scale, scale);
  send(mk_pkt(f, LOAD_JOIN, 1'b1, isn1 + 1, isn0 + 1, F_ACK, 0, window, ts));
endtask

task automatic test_rst();
  tflow_t f[10];
  logic [63:0] ts;
  logic [31:0] r0;
  ts = 64'd2000;
  for (int i = 0; i < 10; i++) f[i] = mk_flow(30 + i, 0, 20 + i);
  r0 = 32'd1001;
  // Unscaled window of 1000 bytes
  open_flow(f[0], 32'd1000, 32'd7000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 1000, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 1001, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 - 1, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 1000, 32'd7001, F_FIN_ACK, 0, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 - 1, 32'd7001, F_FIN_ACK, 0, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 1000, 32'd7001, F_PSH_ACK, 10, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 999, 32'd7001, F_PSH_ACK, 10, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0, 32'd7001, F_PSH_ACK, 999, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 999, 32'd7001, F_RST_ACK, 0, 16'd9000, ts));
  send(mk_pkt(f[0], LOAD_JOIN, 1'b0, r0 + 999, 32'd7001, F_PSH_ACK, 5, 16'd9000, ts));
  drain();
  // The flow-end event of the RST waits for the retire of its end item
  retire_sent();
  // At rcv_nxt, with a zero window
  open_flow(f[1], 32'd1000, 32'd7000, 1'b0, 4'd0, 16'd0, ts);
  send(mk_pkt(f[1], LOAD_JOIN, 1'b0, r0 + 1, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[1], LOAD_JOIN, 1'b0, r0, 0, F_RST, 0, 16'd0, ts));
  // Inside the window
  open_flow(f[2], 32'd1000, 32'd7000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(f[2], LOAD_JOIN, 1'b0, r0 + 500, 0, F_RST, 0, 16'd0, ts));
  // Scaled window 1000 << 3 = 8000: last byte accepted, right edge not
  open_flow(f[3], 32'd1000, 32'd7000, 1'b1, 4'd3, 16'd1000, ts);
  send(mk_pkt(f[3], LOAD_JOIN, 1'b0, r0 + 8000, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[3], LOAD_JOIN, 1'b0, r0 + 7999, 0, F_RST, 0, 16'd0, ts));
  // From the responder, against the initiator's window, wrapping through zero
  open_flow(f[4], 32'hffff_fff0, 32'hffff_ff00, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(f[4], LOAD_JOIN, 1'b0, 32'hffff_fff1, 32'hffff_ff01, F_ACK, 0, 16'd300, ts));
  send(mk_pkt(f[4], LOAD_JOIN, 1'b1, 32'hffff_ff01 + 300, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[4], LOAD_JOIN, 1'b1, 32'hffff_ff01 + 299, 0, F_RST, 0, 16'd0, ts));
  // Picked-up flow: scale 14 assumed
  send(mk_pkt(f[5], LOAD_NEW, 1'b0, 32'd50000, 32'd60000, F_PSH_ACK, 10, 16'd1, ts));
  send(mk_pkt(f[5], LOAD_JOIN, 1'b1, 32'd60000 + 32'd16384, 0, F_RST, 0, 16'd0, ts));
  send(mk_pkt(f[5], LOAD_JOIN, 1'b1, 32'd60000 + 32'd16383, 0, F_RST, 0, 16'd0, ts));
  want_cnt[CNT_OOW_RST] = 7;
  want_cnt[CNT_OOW_FIN] = 2;
  want_cnt[CNT_OOW_DATA] = 1;
  want_end[END_RST] = 6;
endtask

task automatic test_fin();
  tflow_t a;
  tflow_t b;
  logic [63:0] ts;
  ts = 64'd16000;
  a  = mk_flow(11, 0, 30);
  b  = mk_flow(12, 0, 31);
  open_flow(a, 32'd100, 32'd200, 1'b0, 4'd0, 16'd5000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd101, 32'd201, F_PSH_ACK, 50, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd151, 32'd201, F_FIN_ACK | 8'h08, 25, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd201, 32'd177, F_PSH_ACK, 10, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd211, 32'd177, F_FIN_ACK, 0, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd151, 32'd201, F_FIN_ACK, 25, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd176, 32'd212, F_ACK, 0, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd1, ts + 64'd1000));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd2, ts + 64'd1617));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd3, ts));
  // Idle ageing of an open flow
  open_flow(b, 32'd900, 32'd800, 1'b0, 4'd0, 16'd5000, ts);
  send(mk_cmd(b, LOAD_JOIN, CMD_AGE, 8'd4, ts + 64'd16000));
  send(mk_cmd(b, LOAD_JOIN, CMD_AGE, 8'd5, ts + 64'd16017));
  want_end[END_FIN]  = 1;
  want_end[END_IDLE] = 1;
endtask

task automatic test_pickup();
  tflow_t a;
  tflow_t b;
  logic [31:0] s0;
  logic [31:0] s1;
  logic [63:0] ts;
  ts = 64'd300;
  a  = mk_flow(13, 0, 40);
  b  = mk_flow(14, 0, 41);
  s0 = 32'h8000_0000;
  s1 = 32'h0012_0000;
  send(mk_pkt(a, LOAD_NEW, 1'b1, s0, s1, F_PSH_ACK, 100, 16'd2000, ts));
  s0 += 100;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, s1, s0, F_PSH_ACK, 50, 16'd2000, ts));
  s1 += 50;
  stream(a, 1'b1, s0, s1, 8, 500, ts);
  stream(a, 1'b0, s1, s0, 8, 500, ts);
  // No ACK on the first packet: the reverse side starts at its first segment
  s0 = 32'd777;
  s1 = 32'd999_999;
  send(mk_pkt(b, LOAD_NEW, 1'b0, s0, 0, 8'h08, 40, 16'd2000, ts));
  s0 += 40;
  send(mk_pkt(b, LOAD_JOIN, 1'b0, s0, 0, 8'h08, 40, 16'd2000, ts));
  s0 += 40;
  send(mk_pkt(b, LOAD_JOIN, 1'b1, s1, s0, F_PSH_ACK, 60, 16'd2000, ts));
  s1 += 60;
  send(mk_pkt(b, LOAD_JOIN, 1'b1, s1 - 20, s0, F_PSH_ACK, 60, 16'd2000, ts));
  s1 += 40;
  stream(b, 1'b1, s1, s0, 5, 300, ts);
  // A record returned by mly_reasm carries the pickup mark too, which mly_reasm does not set
  drain();
  begin
    rret_t r;
    logic d;
    d = 1'b1 ^ model.cells[b.slot].body.init_dir;
    send(mk_pkt(b, LOAD_JOIN, 1'b1, s1 + 100, s0, F_PSH_ACK, 50, 16'd2000, ts));
    drain();
    r = '0;
    r.kind = RRET_OUTPUT;
    r.ecell = ECELL_W'(b.slot);
    r.dir = d;
    r.odesc.hdr.rtype = REC_DATA;
    r.odesc.hdr.dir = d;
    r.odesc.hdr.offset = 64'(s1 + 100 - model.cells[b.slot].body.dirs[d].isn - 32'd1);
    r.odesc.hdr.len = 32'd50;
    r.odesc.hdr.ts = ts;
    r.odesc.h2_low = b.h2[15:0];
    r.odesc.src = OSRC_SEGMENT;
    r.odesc.block = 20'd91;
    give(r);
    drain();
    if (!got_od_pickup) fail("returned record without flags.pickup");
    give(retire_of(got_rseg[0]));
    got_rseg.delete();
    drain();
  end
endtask

task automatic test_reuse();
  tflow_t a;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd4000;
  a  = mk_flow(15, 0, 50);
  open_flow(a, 32'd1000, 32'd2000, 1'b0, 4'd0, 16'd5000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd2001, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1101, 32'd2001, F_FIN_ACK, 0, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd2001, 32'd1102, F_FIN_ACK, 0, 16'd5000, ts));
  // Same handshake again is not a reuse
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1102, 32'd2002, F_ACK, 0, 16'd5000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd1000, 32'd2000, 1'b0, 4'd0, 4'd0);
  // New connection on the same ports with lower ISNs
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd501, 32'd301, F_PSH_ACK, 30, 16'd5000, ts));
  disp_q[$].desc.ho = done_note(1'b1, 32'd500, 32'd300, 1'b0, 4'd0, 4'd0);
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd531, 32'd301, F_PSH_ACK, 30, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd301, 32'd561, F_PSH_ACK, 30, 16'd5000, ts));
  drain();
  // Reuse seen on a record reload, with a pending gap to close first
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd331, 32'd561, F_PSH_ACK, 30, 16'd5000, ts));
  drain();
  queue_full = '0;
  dp = mk_pkt(a, LOAD_RECORD, 1'b0, 32'd9001, 32'd8001, F_ACK, 0, 16'd5000, ts);
  dp.rec = model.cells[a.slot];
  dp.desc.ho = done_note(1'b0, 32'd9000, 32'd8000, 1'b0, 4'd0, 4'd0);
  send(dp);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd9001, 32'd8001, F_PSH_ACK, 10, 16'd5000, ts));
  want_cnt[CNT_REUSED_PORTS] = 2;
  want_end[END_REUSED] = 2;
endtask

task automatic test_qfull();
  tflow_t a;
  tflow_t u;
  logic [63:0] ts;
  logic [31:0] s0;
  ts = 64'd7000;
  a  = mk_flow(16, 0, 60);
  u  = mk_flow(17, 1, 61);
  open_flow(a, 32'd10, 32'd20, 1'b0, 4'd0, 16'd50000, ts);
  s0 = 32'd11;
  for (int i = 0; i < 3; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd21, F_PSH_ACK, 100, 16'd5000, ts));
    s0 += 100;
  end
  drain();
  queue_full = '1;
  for (int i = 0; i < 3; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd21, F_PSH_ACK, 100, 16'd5000, ts));
    s0 += 100;
  end
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd21, s0, F_PSH_ACK, 70, 16'd5000, ts));
  send(mk_pkt(u, LOAD_NEW, 1'b0, 0, 0, 8'h00, 64, 16'd0, ts));
  send(mk_pkt(u, LOAD_JOIN, 1'b1, 0, 0, 8'h00, 64, 16'd0, ts));
  drain();
  queue_full = '0;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd91, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  send(mk_pkt(u, LOAD_JOIN, 1'b1, 0, 0, 8'h00, 64, 16'd0, ts));
  drain();
  // Ending with a pending gap while the queue is still full, then the age walk retries
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd91, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  send(mk_cmd(a, LOAD_JOIN, CMD_DELETE, 8'd9, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd91, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd10, ts));
  send(mk_cmd(u, LOAD_JOIN, CMD_DELETE, 8'd11, ts));
  drain();
  queue_full = '0;
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd12, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd13, ts));
  send(mk_cmd(u, LOAD_JOIN, CMD_AGE, 8'd14, ts));
  want_gaps = 5;
  want_end[END_HOST] = 2;
endtask

task automatic test_actions();
  tflow_t h;
  tflow_t y;
  tflow_t d;
  logic [63:0] ts;
  logic [31:0] s0;
  dispatch_t dp;
  ts = 64'd9000;
  h = mk_flow(18, 0, 70);
  y = mk_flow(19, 0, 71);
  d = mk_flow(21, 0, 72);
  cfg.default_action = ACT_HEADERS;
  model.cfg = cfg;
  send(mk_pkt(h, LOAD_NEW, 1'b0, 32'd100, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_pkt(h, LOAD_JOIN, 1'b0, 32'd200, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_pkt(h, LOAD_JOIN, 1'b0, 32'd900, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_pkt(h, LOAD_JOIN, 1'b1, 32'd500, 32'd300, F_ACK, 0, 16'd5000, ts));
  drain();
  cfg.default_action = ACT_BYPASS;
  cfg.default_byte_limit = 24'd250;
  model.cfg = cfg;
  s0 = 32'd40;
  send(mk_pkt(y, LOAD_NEW, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  for (int i = 0; i < 3; i++) begin
    send(mk_pkt(y, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
    s0 += 100;
  end
  send(mk_pkt(y, LOAD_JOIN, 1'b0, s0 + 100, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_pkt(y, LOAD_JOIN, 1'b1, 32'd500, s0, F_PSH_ACK, 300, 16'd5000, ts));
  drain();
  cfg.default_action = ACT_DROP;
  model.cfg = cfg;
  s0 = 32'd7;
  send(mk_pkt(d, LOAD_NEW, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0 + 50, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  drain();
  cfg.default_action = ACT_REASSEMBLE;
  model.cfg = cfg;
  // Changing the action of a live flow
  dp = mk_cmd(d, LOAD_JOIN, CMD_SET_ACTION, 8'd20, ts);
  dp.desc.cmd.action = ACT_REASSEMBLE;
  send(dp);
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  dp = mk_cmd(d, LOAD_JOIN, CMD_SET_ACTION, 8'd21, ts);
  dp.desc.cmd.action = ACT_HEADERS;
  send(dp);
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  dp = mk_cmd(d, LOAD_JOIN, CMD_SET_ACTION, 8'd22, ts);
  dp.desc.cmd.action = ACT_BYPASS;
  dp.desc.cmd.byte_limit = 24'd450;
  send(dp);
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
  s0 += 100;
  send(mk_pkt(d, LOAD_JOIN, 1'b0, s0, 32'd500, F_PSH_ACK, 100, 16'd5000, ts));
endtask

task automatic test_commands();
  tflow_t a;
  tflow_t n;
  tflow_t v;
  tflow_t w;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd12000;
  a  = mk_flow(22, 0, 80);
  n  = mk_flow(23, 0, 81);
  v  = mk_flow(24, 0, 82);
  w  = mk_flow(25, 1, 83);
  open_flow(a, 32'd5, 32'd6, 1'b0, 4'd0, 16'd5000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd6, 32'd7, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd1, ts));
  dp = mk_cmd(a, LOAD_JOIN, CMD_SET_ACTION, 8'd2, ts);
  dp.desc.cmd.action = ACT_BYPASS;
  dp.desc.cmd.byte_limit = 24'd120;
  send(dp);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd106, 32'd7, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd3, ts + 64'd100));
  send(mk_cmd(a, LOAD_JOIN, CMD_DELETE, 8'd4, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd206, 32'd7, F_PSH_ACK, 100, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd5, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd6, ts));
  // Insert creates the flow, both sides start at their first segments
  dp = mk_cmd(n, LOAD_NEW, CMD_INSERT, 8'd7, ts);
  dp.desc.cmd.action = ACT_REASSEMBLE;
  send(dp);
  send(mk_pkt(n, LOAD_JOIN, 1'b1, 32'd4000, 32'd0, 8'h08, 30, 16'd5000, ts));
  send(mk_pkt(n, LOAD_JOIN, 1'b0, 32'd6000, 32'd4030, F_PSH_ACK, 30, 16'd5000, ts));
  send(mk_pkt(n, LOAD_JOIN, 1'b1, 32'd4030, 32'd6030, F_PSH_ACK, 30, 16'd5000, ts));
  dp = mk_cmd(w, LOAD_NEW, CMD_INSERT, 8'd8, ts);
  dp.desc.cmd.action = ACT_HEADERS;
  send(dp);
  send(mk_pkt(w, LOAD_JOIN, 1'b1, 0, 0, 8'h00, 30, 16'd0, ts));
  // Victim and commands without a flow
  dp = mk_cmd(v, LOAD_UNTRACKED, CMD_VICTIM, 8'd9, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.rec = made_rec(v, 32'd1, 32'd77, 16'd0, 32'd2);
  dp.rec.body.dirs[0].pkts = 32'd5;
  dp.rec.body.dirs[1].bytes = 36'd1234;
  send(dp);
  send(mk_cmd(v, LOAD_UNTRACKED, CMD_QUERY, 8'd10, ts));
  send(mk_cmd(v, LOAD_UNTRACKED, CMD_AGE, 8'd11, ts));
  // Reload an open flow from its retired record and age it
  drain();
  dp = mk_cmd(n, LOAD_RECORD, CMD_AGE, 8'd12, ts + 64'd40000);
  dp.rec = model.cells[n.slot];
  send(dp);
endtask

task automatic test_exc();
  tflow_t f;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd15000;
  f  = mk_flow(26, 0, 90);
  for (int pass = 0; pass < 4; pass++) begin
    cfg.exc_malformed_en = pass[0];
    cfg.exc_other_en = pass[1];
    model.cfg = cfg;
    dp = mk_pkt(f, LOAD_UNTRACKED, 1'b1, 32'd1, 32'd2, F_PSH_ACK, 500, 16'd0, ts);
    dp.desc.kind = KIND_EXC;
    dp.desc.pkt.err = PERR_IP_CSUM;
    send(dp);
    dp = mk_pkt(f, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd2, 8'h00, 20, 16'd0, ts);
    dp.desc.kind = KIND_EXC;
    dp.desc.pkt.proto = 8'd47;
    send(dp);
    send(mk_pkt(f, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd0, F_SYN, 0, 16'd0, ts));
    send(mk_pkt(f, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd2, F_PSH_ACK, 10, 16'd0, ts));
    drain();
    queue_full = '1;
    dp = mk_pkt(f, LOAD_UNTRACKED, 1'b1, 32'd1, 32'd2, F_PSH_ACK, 500, 16'd0, ts);
    dp.desc.kind = KIND_EXC;
    dp.desc.pkt.err = PERR_FCS;
    send(dp);
    send(mk_pkt(f, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd2, F_PSH_ACK, 10, 16'd0, ts));
    drain();
    queue_full = '0;
  end
endtask

// Out-of-order path, with this testbench standing in for mly_reasm
task automatic test_reasm();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int sent0;
  ts = 64'd20000;
  a  = mk_flow(27, 0, 100);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  // Hole [1101, 1201), then segments of that direction follow it to the out-of-order path
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1301, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  // Pure ACKs of the reverse side: short of the hole, then past it
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1101, F_ACK, 0, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1150, F_ACK, 0, 16'd20000, ts));
  // Reverse direction data stays in order
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1101, F_PSH_ACK, 40, 16'd20000, ts));
  drain();
  // The engine trusts a summary only once everything sent ahead of it has retired
  retire_sent();
  // Summary: at quota, lowest hole ends at 1201
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1101;
  r.rsum.at_quota = 1'b1;
  r.rsum.hole_end = 16'd1201;
  r.rsum.range_count = 4'd1;
  r.rsum.blocks = 12'd3;
  r.ooo_segment = 1'b1;
  give(r);
  drain();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1401, 32'd3041, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3041, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1151, 32'd3041, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3041, F_PSH_ACK, 50, 16'd20000, ts));
  drain();
  retire_sent();
  // Released data, one record skipped for a full queue, then the gap ahead of the next
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd100;
  r.odesc.hdr.len = 32'd100;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_SEGMENT;
  r.odesc.block = 20'd77;
  give(r);
  drain();
  queue_full = '1;
  r.odesc.hdr.offset = 64'd200;
  r.odesc.block = 20'd78;
  give(r);
  drain();
  queue_full = '0;
  r.odesc.hdr.offset = 64'd300;
  r.odesc.block = 20'd79;
  give(r);
  drain();
  // Hand-back with a stale count is refused, with the right count it is taken
  sent0 = model.cells[a.slot].body.dirs[0].rsum.sent_count;
  r = '0;
  r.kind = RRET_HANDBACK;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1501;
  r.processed = 6'(sent0 - 1);
  give(r);
  drain();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1501, 32'd3041, F_PSH_ACK, 10, 16'd20000, ts));
  drain();
  sent0 = model.cells[a.slot].body.dirs[0].rsum.sent_count;
  r.processed = 6'(sent0);
  r.rcv_nxt = 32'd1511;
  give(r);
  drain();
  // Retires of everything sent, then in-order data is delivered directly again
  for (int i = 0; i < got_rseg.size(); i++) begin
    r = '0;
    r.kind = RRET_RETIRE;
    r.ecell = got_rseg[i].ecell;
    r.odesc.free_frame = 1'b1;
    r.odesc.store_cell = got_rseg[i].desc.pkt.store_cell;
    give(r);
  end
  got_rseg.delete();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1511, 32'd3041, F_PSH_ACK, 10, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1521, 32'd3041, F_PSH_ACK, 10, 16'd20000, ts));
  drain();
  expect_now(CNT_QUOTA_DROP, 3);
  // Only the summary that marks its segment counts
  expect_now(CNT_OOO_SEGMENTS, 1);
  expect_now(CNT_RETRANS_TRIM, 2);
  // Mixed traffic while returns arrive
  idle_pct   = 10;
  auto_reasm = 1;
  for (int i = 0; i < 30; i++) begin
    send(mk_pkt(
         a,
         LOAD_JOIN,
         1'b0,
         32'd1531 + 32'(i * 20 + (i % 4 == 3 ? 200 : 0)),
         32'd3041,
         F_PSH_ACK,
         20,
         16'd20000,
         ts
         ));
  end
endtask

// Random mix over several flows with back-pressure, full queues and returns
task automatic test_random(int rounds);
  tflow_t f[12];
  logic [31:0] s[12][2];
  logic [63:0] ts;
  dispatch_t dp;
  idle_pct = 15;
  od_stall_pct = 25;
  ret_stall_pct = 15;
  evt_stall_pct = 20;
  qfull_pct = 10;
  pace_pct = 20;
  auto_reasm = 1;
  ts = 64'd100000;
  for (int i = 0; i < 12; i++) begin
    f[i] = mk_flow(40 + i, i % 5 == 4, 200 + i);
    s[i][0] = $urandom();
    s[i][1] = $urandom();
    send(mk_pkt(f[i], LOAD_NEW, 1'b0, s[i][0], s[i][1], F_ACK, 0, 16'd65535, ts));
    disp_q[$].desc.ho = done_note(1'b0, s[i][0] - 1, s[i][1] - 1, i % 2, 4'd2, 4'd3);
  end
  for (int n = 0; n < rounds; n++) begin
    int i;
    int dir;
    int len;
    int kind;
    i = $urandom_range(0, 11);
    dir = $urandom_range(0, 1);
    len = $urandom_range(0, 1460);
    kind = $urandom_range(0, 99);
    ts += 64'($urandom_range(1, 50));
    if (kind < 60) begin
      send(mk_pkt(f[i], LOAD_JOIN, dir[0], s[i][dir], s[i][1-dir], F_PSH_ACK, len, 16'd65535, ts));
      s[i][dir] += len;
    end else if (kind < 70) begin
      send(mk_pkt(
           f[i],
           LOAD_JOIN,
           dir[0],
           s[i][dir] - 32'($urandom_range(
               0, 3000
           )),
           s[i][1-dir],
           F_PSH_ACK,
           len,
           16'd65535,
           ts
           ));
    end else if (kind < 78) begin
      send(mk_pkt(
           f[i],
           LOAD_JOIN,
           dir[0],
           s[i][dir] + 32'($urandom_range(
               1, 3000
           )),
           s[i][1-dir],
           F_PSH_ACK,
           len,
           16'd65535,
           ts
           ));
    end else if (kind < 88) begin
      send(mk_pkt(
           f[i],
           LOAD_JOIN,
           dir[0],
           s[i][dir],
           s[i][1-dir] + 32'($urandom_range(
               0, 500
           )),
           F_ACK,
           0,
           16'($urandom()),
           ts
           ));
    end else if (kind < 92) begin
      dp = mk_cmd(f[i], LOAD_JOIN, CMD_QUERY, 8'(n), ts);
      send(dp);
    end else if (kind < 95) begin
      dp = mk_cmd(f[i], LOAD_JOIN, CMD_SET_ACTION, 8'(n), ts);
      dp.desc.cmd.action = action_e'($urandom_range(0, 3));
      dp.desc.cmd.byte_limit = 24'($urandom_range(0, 100000));
      send(dp);
    end else if (kind < 97) begin
      send(
          mk_pkt(
          f[i], LOAD_JOIN, dir[0], s[i][dir] + 32'($urandom_range(0, 70000)), 0, F_RST, 0, 16'd0, ts
          ));
    end else begin
      send(mk_cmd(f[i], LOAD_JOIN, CMD_AGE, 8'(n), ts));
    end
  end
  for (int i = 0; i < 12; i++) send(mk_cmd(f[i], LOAD_JOIN, CMD_DELETE, 8'(i), ts));
endtask

task automatic test_reset();
  tflow_t a;
  logic [31:0] s0;
  logic [63:0] ts;
  int when;
  ts = 64'd900;
  a = mk_flow(60, 0, 300);
  s0 = 32'd555;
  idle_pct = 0;
  od_stall_pct = 30;
  send(mk_pkt(a, LOAD_NEW, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
  s0 += 10;
  for (int i = 0; i < 60; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
    s0 += 10;
  end
  when = $urandom_range(15, 40);
  repeat (when) @(posedge clk);
  // Reset in mid-traffic, then a dispatch in the first cycle after it
  @(negedge clk);
  do_reset(3);
  s0 = 32'd9000;
  send(mk_pkt(a, LOAD_NEW, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
  disp_q[$].rec.body.gen = 8'd77;
  s0 += 10;
  for (int i = 0; i < 20; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
    s0 += 10;
  end
endtask

task automatic test_latency();
  tflow_t a;
  logic [31:0] s0;
  logic [63:0] ts;
  ts = 64'd900;
  a  = mk_flow(61, 0, 301);
  s0 = 32'd555;
  send(mk_pkt(a, LOAD_NEW, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
  s0 += 10;
  drain();
  measure_latency = 1;
  for (int i = 0; i < 10; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b0, s0, 32'd1, F_PSH_ACK, 10, 16'd100, ts));
    s0 += 10;
    drain();
  end
endtask

// A data record with the FIN flag at this offset and length must have been seen
function automatic void want_fin_record(logic [63:0] offset, logic [31:0] len, bit fin);
  foreach (seen_ods[i])
  if (seen_ods[i].hdr.rtype == REC_DATA && seen_ods[i].hdr.offset == offset &&
      seen_ods[i].hdr.len == len) begin
    if (seen_ods[i].hdr.flags.fin != fin)
      fail($sformatf(
           "record at offset %0d: fin %0d, expected %0d", offset, seen_ods[i].hdr.flags.fin, fin));
    return;
  end
  fail($sformatf("no data record at offset %0d with %0d bytes", offset, len));
endfunction

// FIN at seq + len: trimmed overlaps, exact repeats, the right edge, and FINs toward mly_reasm
task automatic test_finwin();
  tflow_t a;
  tflow_t b;
  tflow_t c;
  tflow_t d;
  logic [63:0] ts;
  int fins;
  flow_rec_t state;
  ts = 64'd30000;
  a  = mk_flow(32, 0, 110);
  b  = mk_flow(33, 0, 111);
  c  = mk_flow(34, 0, 112);
  d  = mk_flow(35, 0, 113);
  // Window of 1000 bytes for direction 0 of every flow, rcv_nxt starts at 1001
  open_flow(a, 32'd1000, 32'd5000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd5001, F_PSH_ACK, 100, 16'd9000, ts));
  // Overlaps 50 delivered bytes and carries 50 new ones and the FIN at 1151
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1051, 32'd5001, F_FIN_ACK | 8'h08, 100, 16'd9000, ts));
  // The same segment again: nothing new, its FIN at 1151 is behind rcv_nxt 1152
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1051, 32'd5001, F_FIN_ACK | 8'h08, 100, 16'd9000, ts));
  // FIN alone at rcv_nxt - 1
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1151, 32'd5001, F_FIN_ACK, 0, 16'd9000, ts));
  drain();
  want_fin_record(64'd0, 32'd100, 1'b0);
  want_fin_record(64'd100, 32'd50, 1'b1);
  state = model.cells[a.slot];
  if (state.body.dirs[0].rcv_nxt != 32'd1152 || state.body.state != FST_HALF_CLOSED)
    fail("overlapping FIN not applied");
  expect_now(CNT_RETRANS_TRIM, 1);
  expect_now(CNT_OOW_FIN, 2);

  // All bytes delivered before, FIN exactly at rcv_nxt: taken without a record
  open_flow(b, 32'd1000, 32'd5000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd1001, 32'd5001, F_PSH_ACK, 60, 16'd9000, ts));
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd1041, 32'd5001, F_FIN_ACK, 20, 16'd9000, ts));
  send(mk_pkt(b, LOAD_JOIN, 1'b1, 32'd5001, 32'd1062, F_FIN_ACK, 0, 16'd9000, ts));
  send(mk_cmd(b, LOAD_JOIN, CMD_AGE, 8'd1, ts + 64'd4000));
  drain();
  expect_now(CNT_RETRANS_TRIM, 2);
  expect_now(CNT_OOW_FIN, 2);

  // FIN one past the right edge 2001: bytes delivered, FIN ignored, then taken alone
  open_flow(c, 32'd1000, 32'd5000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(c, LOAD_JOIN, 1'b0, 32'd991, 32'd5001, F_FIN_ACK, 1010, 16'd9000, ts));
  send(mk_pkt(c, LOAD_JOIN, 1'b0, 32'd2001, 32'd5001, F_FIN_ACK, 0, 16'd9000, ts));
  drain();
  want_fin_record(64'd0, 32'd1000, 1'b0);
  state = model.cells[c.slot];
  if (state.body.dirs[0].rcv_nxt != 32'd2002) fail("FIN after the edge not taken");
  expect_now(CNT_OOW_FIN, 3);

  // Ahead of rcv_nxt: FIN on the last byte of the window goes to mly_reasm, one past it is cleared
  got_rseg.delete();
  open_flow(d, 32'd1000, 32'd5000, 1'b0, 4'd0, 16'd1000, ts);
  send(mk_pkt(d, LOAD_JOIN, 1'b0, 32'd1501, 32'd5001, F_FIN_ACK, 499, 16'd9000, ts));
  send(mk_pkt(d, LOAD_JOIN, 1'b0, 32'd1501, 32'd5001, F_FIN_ACK, 500, 16'd9000, ts));
  drain();
  fins = 0;
  foreach (got_rseg[i]) fins += got_rseg[i].desc.pkt.flags.fin;
  if (got_rseg.size() != 2 || fins != 1)
    fail($sformatf(
         "%0d segments with %0d FINs toward mly_reasm, expected 2 with 1", got_rseg.size(), fins));
  expect_now(CNT_OOW_FIN, 4);
  for (int i = 0; i < got_rseg.size(); i++) begin
    rret_t r;
    r = '0;
    r.kind = RRET_RETIRE;
    r.ecell = got_rseg[i].ecell;
    r.odesc.free_frame = 1'b1;
    r.odesc.store_cell = got_rseg[i].desc.pkt.store_cell;
    give(r);
  end
  want_end[END_FIN] = 1;
  want_cnt[CNT_OOW_FIN] = 4;
  want_cnt[CNT_RETRANS_TRIM] = 2;
endtask

// Flow ends for a failed write-back, beside victims and live traffic
task automatic test_werr();
  tflow_t a;
  tflow_t v;
  tflow_t w;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd40000;
  evt_stall_pct = 40;
  ret_stall_pct = 30;
  a = mk_flow(36, 0, 120);
  v = mk_flow(37, 0, 121);
  w = mk_flow(38, 1, 122);
  open_flow(a, 32'd10, 32'd20, 1'b0, 4'd0, 16'd5000, ts);
  for (int i = 0; i < 3; i++) begin
    dp = mk_cmd(v, LOAD_UNTRACKED, (i == 1) ? CMD_VICTIM : CMD_WERR_END, 8'd0, ts);
    dp.desc.cmd.src = CSRC_CTXM;
    dp.rec = made_rec(v, 32'd100 * i, 32'd50 + i, 16'(i), 32'd7);
    dp.rec.body.gen = 8'(40 + i);
    dp.rec.body.anomalies = 8'(1 << i);
    dp.rec.body.dirs[0].pkts = 32'(10 + i);
    dp.rec.body.dirs[1].bytes = 36'(1000 * i);
    dp.flow_id.gen = dp.rec.body.gen;
    send(dp);
    send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd11 + 32'(i * 10), 32'd21, F_PSH_ACK, 10, 16'd5000, ts));
  end
  // A UDP record with a pending gap, while the queue is full
  queue_full = '1;
  dp = mk_cmd(w, LOAD_UNTRACKED, CMD_WERR_END, 8'd0, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.rec = table_rec(w);
  dp.rec.body.dirs[1].rsum.gap_pending = 1'b1;
  dp.rec.body.dirs[1].pkts = 32'd3;
  send(dp);
  drain();
  queue_full = '0;
  // The cell of a live flow is not touched by an end sent for its old record
  dp = mk_cmd(a, LOAD_UNTRACKED, CMD_WERR_END, 8'd0, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.rec = made_rec(a, 32'd10, 32'd5, 16'd0, 32'd20);
  send(dp);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd41, 32'd21, F_PSH_ACK, 10, 16'd5000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd5, ts));
  want_end[END_WRITE_ERR] = 4;
  want_end[END_REPLACED]  = 1;
  want_cnt[CNT_FLOW_END]  = 5;
endtask

// Return of an item sent to mly_reasm, freeing as a stand-in would
function automatic rret_t retire_of(rseg_t s);
  rret_t r;
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = s.ecell;
  r.dir = s.dir;
  r.odesc.free_frame = 1'b1;
  r.odesc.store_cell = s.desc.pkt.store_cell;
  return r;
endfunction

// A returned record waits while its queue asks for pacing, and the items around it do not
task automatic test_pace();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int waited;
  ts = 64'd54000;
  a  = mk_flow(43, 0, 150);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  queue_pace = '1;
  // A summary passes the paced queue
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1001;
  r.rsum.hole_end = 16'd1201;
  r.rsum.range_count = 4'd1;
  give(r);
  drain();
  if (rret_valid) fail("summary held by a paced queue");
  // A record waits as long as its queue is paced
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.dir = 1'b0;
  r.odesc.hdr.offset = 64'd200;
  r.odesc.hdr.len = 32'd100;
  r.odesc.hdr.ts = ts;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_SEGMENT;
  r.odesc.block = 20'd77;
  give(r);
  waited = 0;
  repeat (200) begin
    @(posedge clk);
    if (rret_valid) waited++;
    if (rret_valid && rret_ready) fail("record taken while its queue is paced");
  end
  if (waited < 150) fail($sformatf("record offered for %0d cycles only", waited));
  // Pacing of another queue does not hold it
  queue_pace = '1;
  queue_pace[(32'(a.h2[15:0]) * 32'(cfg.queue_count)) >> 16] = 1'b0;
  drain();
  if (rret_valid) fail("record held by the pacing of another queue");
  queue_pace = '0;
  give(retire_of(got_rseg[0]));
  got_rseg.delete();
  drain();
endtask

// Segments sent to mly_reasm count as out of order only through a summary that marks them,
// because the direction may have caught up before they arrive there
task automatic test_ooocount();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  ts = 64'd52000;
  a  = mk_flow(41, 0, 140);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 200, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1301, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1150, F_ACK, 0, 16'd20000, ts));
  drain();
  if (got_rseg.size() != 4) fail($sformatf("%0d items to mly_reasm, expected 4", got_rseg.size()));
  expect_now(CNT_OOO_SEGMENTS, 0);
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1001;
  r.rsum.hole_end = 16'd1201;
  r.rsum.range_count = 4'd1;
  r.ooo_segment = 1'b1;
  give(r);
  drain();
  expect_now(CNT_OOO_SEGMENTS, 1);
  // The filler caught up with rcv_nxt and counts not
  r.ooo_segment = 1'b0;
  r.rcv_nxt = 32'd1301;
  r.rsum.range_count = 4'd0;
  give(r);
  r.rcv_nxt = 32'd1401;
  r.ooo_segment = 1'b1;
  give(r);
  // The mark on a hand-back is not read
  r.kind = RRET_HANDBACK;
  r.processed = 6'd3;
  give(r);
  drain();
  expect_now(CNT_OOO_SEGMENTS, 2);
  for (int i = 0; i < got_rseg.size(); i++) give(retire_of(got_rseg[i]));
  got_rseg.delete();
  drain();
  want_cnt[CNT_OOO_SEGMENTS] = 2;
endtask

// ACKs on segments of the other direction while direction 0 has a hole
task automatic test_acknotice();
  tflow_t a;
  logic [63:0] ts;
  logic [31:0] s1;
  int notices;
  rret_t r;
  ts = 64'd50000;
  a  = mk_flow(39, 0, 130);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  // Hole [1101, 1201) in direction 0
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  give(retire_of(got_rseg[0]));
  got_rseg.delete();
  drain();
  s1 = 32'd3001;
  // In order, ACK short of the hole: no notice
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, 32'd1101, F_PSH_ACK, 40, 16'd20000, ts));
  s1 += 40;
  // In order, ACK past the hole start: record from the engine, notice to mly_reasm
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, 32'd1150, F_PSH_ACK, 40, 16'd20000, ts));
  s1 += 40;
  // Whole retransmission with the ACK: trimmed, notice, frame freed by its retire
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1 - 40, 32'd1160, F_PSH_ACK, 40, 16'd20000, ts));
  // FIN without payload in order with the ACK: notice, frame freed by its retire
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, 32'd1170, F_FIN_ACK, 0, 16'd20000, ts));
  s1 += 1;
  drain();
  notices = 0;
  foreach (got_rseg[i]) begin
    if (got_rseg[i].desc.pkt.pl_len != 0 || got_rseg[i].desc.pkt.flags.fin)
      fail("notice carries payload or FIN");
    notices++;
  end
  if (notices != 3) fail($sformatf("%0d notices, expected 3", notices));
  if (model.cells[a.slot].body.dirs[0].rsum.sent_count != 4)
    fail($sformatf(
         "sent_count of direction 0 is %0d, expected 4",
         model.cells[a.slot].body.dirs[0].rsum.sent_count
         ));
  want_fin_record(64'd40, 32'd40, 1'b0);
  // Notices count only through the summaries of mly_reasm, and none came back here
  expect_now(CNT_OOO_SEGMENTS, 0);
  // Only the first notice's frame is held by its record
  seen_rets.delete();
  for (int i = 0; i < got_rseg.size(); i++) give(retire_of(got_rseg[i]));
  drain();
  if (seen_rets.size() != 3 || seen_rets[0].free_frame || !seen_rets[1].free_frame ||
      !seen_rets[2].free_frame || seen_rets[1].store_cell != got_rseg[1].desc.pkt.store_cell)
    fail("retires of the notices free the wrong frames");
  got_rseg.delete();

  // Six in-order notices without returns all go out, each frame held by its record
  for (int i = 0; i < 6; i++) begin
    send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, 32'd1180 + 32'(i), F_PSH_ACK, 20, 16'd20000, ts));
    s1 += 20;
  end
  drain();
  if (got_rseg.size() != 6) fail($sformatf("%0d notices out, expected 6", got_rseg.size()));
  // With a full queue the record is skipped, so the frame goes with the retire and needs no slot
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1, 32'd1190, F_PSH_ACK, 20, 16'd20000, ts));
  s1 += 20;
  drain();
  queue_full = '0;
  if (got_rseg.size() != 7) fail($sformatf("%0d notices out, expected 7", got_rseg.size()));
  for (int i = 0; i < got_rseg.size(); i++) give(retire_of(got_rseg[i]));
  got_rseg.delete();
  drain();

  // Hole in direction 1 too: one segment carries data and ACK, counted in direction 1 only
  send(mk_pkt(a, LOAD_JOIN, 1'b1, s1 + 100, 32'd1195, F_PSH_ACK, 20, 16'd20000, ts));
  drain();
  if (got_rseg.size() != 1 || got_rseg[0].desc.pkt.pl_len != 20 || got_rseg[0].rdir != 1'b1)
    fail("data segment with ACK not sent once as data");
  if (model.cells[a.slot].body.dirs[1].rsum.sent_count != 1)
    fail("segment not counted in its own direction");
  give(retire_of(got_rseg[0]));
  got_rseg.delete();
  // Hand-back of direction 0 with every notice counted, then ACKs pass nothing on
  r = '0;
  r.kind = RRET_HANDBACK;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1301;
  r.processed = model.cells[a.slot].body.dirs[0].rsum.sent_count;
  give(r);
  drain();
  if (model.cells[a.slot].body.dirs[0].rsum.ooo_active) fail("hand-back refused");
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1301, s1, F_PSH_ACK, 10, 16'd20000, ts));
  drain();
  if (got_rseg.size() != 0) fail("segment sent to mly_reasm after the hand-back");
  want_cnt[CNT_OOO_SEGMENTS] = 0;
endtask

// Notices counted by frame: a retire of another flow that names a frame with a notice out, and
// dispatches held while one frame's count is at its top
task automatic test_noticeframe();
  tflow_t a;
  tflow_t b;
  logic [63:0] ts;
  logic [31:0] sa;
  logic [31:0] sb;
  dispatch_t dp;
  ts = 64'd52000;
  a  = mk_flow(45, 0, 160);
  b  = mk_flow(46, 0, 161);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  open_flow(b, 32'd5000, 32'd7000, 1'b0, 4'd0, 16'd20000, ts);
  // Holes in direction 0 of both flows
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1101, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd5101, 32'd7001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  retire_sent();
  sa = 32'd3001;
  sb = 32'd7001;

  // Notice of a with frame 900, then a pure ACK of b in a later use of the same frame
  dp = mk_pkt(a, LOAD_JOIN, 1'b1, sa, 32'd1050, F_PSH_ACK, 20, 16'd20000, ts);
  dp.desc.pkt.store_cell = PS_CELL_W'(900);
  send(dp);
  sa += 20;
  dp = mk_pkt(b, LOAD_JOIN, 1'b1, sb, 32'd5050, F_ACK, 0, 16'd20000, ts);
  dp.desc.pkt.store_cell = PS_CELL_W'(900);
  send(dp);
  drain();
  if (got_rseg.size() != 2) fail($sformatf("%0d items out, expected 2", got_rseg.size()));
  // The pure ACK's retire comes first and frees nothing, the notice's then frees the frame
  seen_rets.delete();
  give(retire_of(got_rseg[1]));
  drain();
  give(retire_of(got_rseg[0]));
  drain();
  if (seen_rets.size() != 2 || seen_rets[0].free_frame || !seen_rets[1].free_frame ||
      seen_rets[1].store_cell != PS_CELL_W'(900))
    fail("frame 900 not freed exactly once, by the later retire");
  got_rseg.delete();

  // One notice short of the top of frame 901 holds nothing up
  for (int i = 0; i < int'(mly_tcpt_pkg::NOTICE_MAX) - 1; i++) begin
    dp = mk_pkt(a, LOAD_JOIN, 1'b1, sa, 32'd1060, F_PSH_ACK, 20, 16'd20000, ts);
    dp.desc.pkt.store_cell = PS_CELL_W'(901);
    send(dp);
    sa += 20;
  end
  send(mk_pkt(b, LOAD_JOIN, 1'b1, sb, 32'd5001, F_PSH_ACK, 20, 16'd20000, ts));
  sb += 20;
  drain();
  if (got_rseg.size() != int'(mly_tcpt_pkg::NOTICE_MAX) - 1)
    fail($sformatf("%0d notices out, expected %0d", got_rseg.size(), mly_tcpt_pkg::NOTICE_MAX - 1));

  // The next one tops the frame: the dispatch after it waits for a retire of the frame, which the
  // return channel still takes
  dp = mk_pkt(a, LOAD_JOIN, 1'b1, sa, 32'd1070, F_PSH_ACK, 20, 16'd20000, ts);
  dp.desc.pkt.store_cell = PS_CELL_W'(901);
  send(dp);
  sa += 20;
  drain();
  if (got_rseg.size() != int'(mly_tcpt_pkg::NOTICE_MAX))
    fail($sformatf("%0d notices out, expected %0d", got_rseg.size(), mly_tcpt_pkg::NOTICE_MAX));
  send(mk_pkt(b, LOAD_JOIN, 1'b1, sb, 32'd5001, F_PSH_ACK, 20, 16'd20000, ts));
  sb += 20;
  repeat (100) @(posedge clk);
  if (!disp_valid) fail("dispatch taken while a frame's notice count was at its top");
  seen_rets.delete();
  give(retire_of(got_rseg[0]));
  drain();
  if (disp_valid) fail("dispatch still held after a notice of the frame retired");
  for (int i = 1; i < got_rseg.size(); i++) give(retire_of(got_rseg[i]));
  drain();
  if (seen_rets.size() != got_rseg.size() + 1)
    fail($sformatf("%0d retires, expected %0d", seen_rets.size(), got_rseg.size() + 1));
  foreach (seen_rets[i])
  if (seen_rets[i].store_cell == PS_CELL_W'(901) && seen_rets[i].free_frame)
    fail("a notice's retire freed the frame its record holds");
  got_rseg.delete();
endtask

// Back-to-back items of one cell, of every kind the decide stage takes from the last write
task automatic test_b2b_kinds();
  tflow_t a;
  tflow_t p;
  tflow_t u;
  logic [63:0] ts;
  rret_t r;
  dispatch_t dp;
  idle_pct = 0;
  ts = 64'd70000;
  a = mk_flow(40, 0, 140);
  p = mk_flow(41, 0, 141);
  u = mk_flow(42, 1, 142);
  count_b2b = 1;
  // Handshake flow: data both ways, a hole, an ACK past it, out-of-window items, a FIN
  open_flow(a, 32'd5000, 32'd9000, 1'b1, 4'd2, 16'd4000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd5001, 32'd9001, F_PSH_ACK, 100, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9001, 32'd5101, F_PSH_ACK, 60, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd5201, 32'd9061, F_PSH_ACK, 100, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd5301, 32'd9061, F_PSH_ACK, 100, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9061, 32'd5150, F_PSH_ACK, 40, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9001, 32'd5150, F_PSH_ACK, 30, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd90000, 32'd5150, F_PSH_ACK, 30, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd90000, 32'd5150, F_RST, 0, 16'd0, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_SET_ACTION, 8'd1, ts));
  disp_q[$].desc.cmd.action = ACT_BYPASS;
  disp_q[$].desc.cmd.byte_limit = 24'd120;
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9101, 32'd5150, F_PSH_ACK, 50, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9151, 32'd5150, F_PSH_ACK, 50, 16'd4000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd2, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd9201, 32'd5150, F_FIN_ACK, 0, 16'd4000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd0, ts + 64'd16));
  // Pickup flow whose second direction starts on the next item
  send(mk_pkt(p, LOAD_NEW, 1'b0, 32'd700, 32'd0, 8'h08, 20, 16'd100, ts));
  send(mk_pkt(p, LOAD_JOIN, 1'b1, 32'd300, 32'd720, F_PSH_ACK, 20, 16'd100, ts));
  send(mk_pkt(p, LOAD_JOIN, 1'b1, 32'd320, 32'd720, F_PSH_ACK, 20, 16'd100, ts));
  // UDP datagrams
  send(mk_pkt(u, LOAD_NEW, 1'b0, 0, 0, 8'h00, 30, 16'd0, ts));
  for (int i = 0; i < 4; i++) send(mk_pkt(u, LOAD_JOIN, 1'(i), 0, 0, 8'h00, 10 + i, 16'd0, ts));
  drain();
  // Return items of one cell back to back, then with dispatches of the same cell between them
  r = '0;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.kind = RRET_SUMMARY;
  r.rcv_nxt = 32'd5101;
  r.rsum.hole_end = 16'd5201;
  r.rsum.range_count = 4'd2;
  give(r);
  r.kind = RRET_OUTPUT;
  r.odesc.hdr.rtype = REC_GAP;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd100;
  r.odesc.hdr.len = 32'd100;
  r.odesc.h2_low = a.h2[15:0];
  give(r);
  r.kind = RRET_OUTPUT;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.offset = 64'd200;
  r.odesc.hdr.len = 32'd200;
  r.odesc.src = OSRC_SEGMENT;
  r.odesc.block = 20'd9;
  give(r);
  r.odesc = '0;
  r.kind = RRET_HANDBACK;
  r.rcv_nxt = 32'd5401;
  r.processed = model.cells[a.slot].body.dirs[0].rsum.sent_count;
  give(r);
  for (int i = 0; i < got_rseg.size(); i++) begin
    r = '0;
    r.kind = RRET_RETIRE;
    r.ecell = got_rseg[i].ecell;
    r.odesc.store_cell = got_rseg[i].desc.pkt.store_cell;
    r.odesc.free_frame = 1'b1;
    give(r);
    send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'(10 + i), ts));
  end
  got_rseg.delete();
  drain();
  // Port reuse followed at once by the new flow's data, then a delete and packets behind it
  dp = mk_pkt(a, LOAD_JOIN, 1'b0, 32'd20001, 32'd30001, F_ACK, 0, 16'd4000, ts);
  dp.desc.ho = done_note(1'b0, 32'd20000, 32'd30000, 1'b0, 4'd0, 4'd0);
  send(dp);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd20001, 32'd30001, F_PSH_ACK, 70, 16'd4000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd30001, 32'd20071, F_PSH_ACK, 70, 16'd4000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_DELETE, 8'd3, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd20071, 32'd30071, F_PSH_ACK, 70, 16'd4000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_QUERY, 8'd4, ts));
  drain();
  count_b2b = 0;
  $display("same-cell decisions in consecutive cycles: %0d segments, %0d commands, %0d returns",
           b2b_kind[0], b2b_kind[1], b2b_kind[2]);
  if (b2b_kind[0] < 15 || b2b_kind[1] < 4 || b2b_kind[2] < 4)
    fail("too few back-to-back decisions of one cell");
endtask

// Flows ended from the record in the dispatch send their pending gaps before the flow end
task automatic test_endgaps();
  tflow_t v;
  tflow_t w;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd80000;
  v = mk_flow(43, 0, 150);
  w = mk_flow(44, 0, 151);
  dp = mk_cmd(v, LOAD_UNTRACKED, CMD_VICTIM, 8'd0, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.rec = made_rec(v, 32'd1000, 32'd500, 16'd0, 32'd2000);
  dp.rec.body.dirs[0].rsum.gap_pending = 1'b1;
  dp.rec.body.dirs[0].rsum.gap_start = 32'd1301;
  dp.rec.body.dirs[1].rcv_nxt = 32'd2301;
  dp.rec.body.dirs[1].rsum.gap_pending = 1'b1;
  dp.rec.body.dirs[1].rsum.gap_start = 32'd2101;
  send(dp);
  dp = mk_cmd(w, LOAD_UNTRACKED, CMD_WERR_END, 8'd0, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.rec = made_rec(w, 32'd10, 32'd90, 16'd0, 32'd20);
  dp.rec.body.dirs[0].rsum.gap_pending = 1'b1;
  dp.rec.body.dirs[0].rsum.gap_start = 32'd51;
  dp.rec.body.anomalies[ANOM_GAP] = 1'b1;
  send(dp);
  drain();
  // Offsets worked out by hand
  want_record(REC_GAP, 64'd300, 32'd200);
  want_record(REC_GAP, 64'd100, 32'd200);
  want_record(REC_GAP, 64'd40, 32'd50);
  want_gaps = 3;
  want_end[END_REPLACED] = 1;
  want_end[END_WRITE_ERR] = 1;
  want_evtype[EVT_ANOMALY] = 1;
endtask

// A port reuse that meets a full queue while the old flow has a pending gap
task automatic test_reusefull();
  tflow_t a;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd90000;
  a = mk_flow(45, 0, 160);
  open_flow(a, 32'd100, 32'd200, 1'b0, 4'd0, 16'd5000, ts);
  drain();
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd101, 32'd201, F_PSH_ACK, 80, 16'd5000, ts));
  dp = mk_pkt(a, LOAD_JOIN, 1'b0, 32'd7001, 32'd8001, F_PSH_ACK, 40, 16'd5000, ts);
  dp.desc.ho = done_note(1'b0, 32'd7000, 32'd8000, 1'b0, 4'd0, 4'd0);
  send(dp);
  drain();
  queue_full = '0;
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd0, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd7041, 32'd8001, F_PSH_ACK, 40, 16'd5000, ts));
  drain();
  want_record(REC_GAP, 64'd0, 32'd80);
  want_gaps = 1;
  want_end[END_REUSED] = 1;
  want_cnt[CNT_REUSED_PORTS] = 0;
  want_cnt[CNT_UNTRACKED] = 2;
endtask

// Exception records of malformed frames read the flag of queue 0
task automatic test_excqueue();
  tflow_t f;
  logic [63:0] ts;
  dispatch_t dp;
  int exc;
  ts = 64'd95000;
  f = mk_flow(46, 0, 170);
  f.h2 = 32'h0000_8000;
  cfg.exc_malformed_en = 1'b1;
  cfg.exc_other_en = 1'b1;
  model.cfg = cfg;
  for (int pass = 0; pass < 2; pass++) begin
    queue_full = (pass == 0) ? 16'h0001 : 16'h0100;
    dp = mk_pkt(f, LOAD_UNTRACKED, 1'b1, 32'd1, 32'd2, F_PSH_ACK, 300, 16'd0, ts);
    dp.desc.kind = KIND_EXC;
    dp.desc.pkt.err = PERR_L4_CSUM;
    send(dp);
    dp = mk_pkt(f, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd2, 8'h00, 20, 16'd0, ts);
    dp.desc.kind = KIND_EXC;
    dp.desc.pkt.proto = 8'd47;
    send(dp);
    drain();
  end
  queue_full = '0;
  // Queue 0 full lets only the other-protocol record out, queue 8 full only the malformed one
  exc = 0;
  foreach (seen_ods[i]) begin
    if (seen_ods[i].hdr.rtype == REC_EXCEPTION) begin
      if (seen_ods[i].hdr.err != ((exc == 0) ? PERR_NONE : PERR_L4_CSUM))
        fail($sformatf("exception record %0d has error class %0d", exc, seen_ods[i].hdr.err));
      exc++;
    end
  end
  if (exc != 2) fail($sformatf("%0d exception records, expected 2", exc));
  want_cnt[CNT_QUEUE_SKIP] = 2;
endtask

// Anomaly events: one per flag when it is first raised
task automatic test_anomaly();
  tflow_t a;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd99000;
  a = mk_flow(47, 0, 180);
  open_flow(a, 32'd1000, 32'd2000, 1'b0, 4'd0, 16'd500, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd9000, 32'd2001, F_RST, 0, 16'd0, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd9001, 32'd2001, F_RST, 0, 16'd0, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd9000, 32'd2001, F_PSH_ACK, 10, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd900, 32'd2001, F_FIN_ACK, 0, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd9000, 32'd2001, F_PSH_ACK, 10, 16'd5000, ts));
  drain();
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd2001, F_PSH_ACK, 50, 16'd5000, ts));
  drain();
  queue_full = '0;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1051, 32'd2001, F_PSH_ACK, 50, 16'd5000, ts));
  dp = mk_pkt(a, LOAD_JOIN, 1'b0, 32'd4001, 32'd6001, F_ACK, 0, 16'd5000, ts);
  dp.desc.ho = done_note(1'b0, 32'd4000, 32'd6000, 1'b0, 4'd0, 4'd0);
  send(dp);
  drain();
  if (seen_anomaly != 8'b1010_0111)
    fail($sformatf("anomaly events raised %b, expected 10100111", seen_anomaly));
  want_evtype[EVT_ANOMALY] = 5;
  want_gaps = 1;
endtask

// The end reason of an ending flow and the directions not started have fields of their own
task automatic test_endreason();
  tflow_t a;
  tflow_t n;
  logic [63:0] ts;
  dispatch_t dp;
  ts = 64'd120000;
  a = mk_flow(48, 0, 190);
  n = mk_flow(49, 0, 191);
  open_flow(a, 32'd100, 32'd200, 1'b0, 4'd0, 16'd5000, ts);
  send(mk_cmd(a, LOAD_JOIN, CMD_SET_ACTION, 8'd1, ts));
  disp_q[$].desc.cmd.action = ACT_BYPASS;
  disp_q[$].desc.cmd.byte_limit = 24'd3000;
  drain();
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd101, 32'd201, F_PSH_ACK, 80, 16'd5000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd181, 32'd201, F_RST, 0, 16'd0, ts));
  drain();
  if (seen_rets[$].rec.body.state != FST_ENDING || seen_rets[$].rec.body.end_reason != END_RST ||
      seen_rets[$].rec.body.byte_limit != 24'd3000)
    fail("ending flow lost its reason or its byte limit");
  queue_full = '0;
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd0, ts));
  // An inserted flow has neither direction started until it sends
  dp = mk_cmd(n, LOAD_NEW, CMD_INSERT, 8'd5, ts);
  dp.desc.cmd.action = ACT_REASSEMBLE;
  send(dp);
  send(mk_pkt(n, LOAD_JOIN, 1'b1, 32'd4444, 32'd0, 8'h08, 10, 16'd7, ts));
  drain();
  if (seen_rets[$].rec.body.dirs[0].started || !seen_rets[$].rec.body.dirs[1].started ||
      seen_rets[$].rec.body.dirs[0].wscale != 4'd14)
    fail("direction start markers wrong after the first packet of an inserted flow");
  want_end[END_RST] = 1;
endtask

// The frame of a returned record skipped for a full queue is freed by its segment's retire
task automatic test_skipfree();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int found;
  ts = 64'd130000;
  a = mk_flow(50, 0, 200);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1101, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.len = 32'd100;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_STORE;
  r.odesc.store_cell = PS_CELL_W'(900);
  r.odesc.byte_offset = 12'd54;
  r.odesc.free_frame = 1'b1;
  queue_full = '1;
  give(r);
  drain();
  queue_full = '0;
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.store_cell = PS_CELL_W'(900);
  give(r);
  give(r);
  drain();
  found = 0;
  foreach (seen_rets[i]) begin
    if (seen_rets[i].store_cell == PS_CELL_W'(900)) begin
      if (seen_rets[i].free_frame != (found == 0)) fail("skipped frame freed wrongly");
      found++;
    end
  end
  if (found != 2) fail($sformatf("%0d retires of the skipped frame, expected 2", found));
  // A notice whose frame a record holds: a retire of the same frame that frees nothing comes first
  seen_rets.delete();
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1050, F_PSH_ACK, 20, 16'd20000, ts));
  drain();
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.store_cell = got_rseg[$].desc.pkt.store_cell;
  give(r);
  r.odesc.free_frame = 1'b1;
  give(r);
  drain();
  foreach (seen_rets[i]) begin
    if (seen_rets[i].store_cell == r.odesc.store_cell && seen_rets[i].free_frame)
      fail("a notice frame held by a data record was freed by its retire");
  end
  want_cnt[CNT_QUEUE_SKIP] = 1;
endtask

// Items of the out-of-order channel: fresh marks, positions, age, eviction and ends, return fields
task automatic test_reasmops();
  tflow_t a;
  tflow_t b;
  logic [63:0] ts;
  rret_t r;
  int ops[4];
  int fresh;
  ts = 64'd140000;
  a = mk_flow(51, 0, 210);
  b = mk_flow(52, 0, 211);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1101, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1301, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd0, ts + 64'd32));
  send(mk_cmd(a, LOAD_JOIN, CMD_EVICT, 8'd0, ts + 64'd32));
  disp_q[$].desc.cmd.src = CSRC_SBUF;
  drain();
  // Summary with a FIN taken by mly_reasm, an anomaly and the reassembly record pointer
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1402;
  r.fin = 1'b1;
  r.anomalies = 8'(1 << ANOM_CONFLICT);
  r.rrec_valid = 1'b1;
  r.rrec_block = 20'd55;
  give(r);
  // A refused hand-back still brings its anomaly flags and pointer
  r.kind = RRET_HANDBACK;
  r.processed = 6'd63;
  r.anomalies = 8'(1 << ANOM_QUOTA);
  r.rrec_block = 20'd56;
  give(r);
  drain();
  if (model.cells[a.slot].body.state != FST_HALF_CLOSED) fail("FIN of the summary not taken");
  // An RST ends the flow, which holds a reassembly record
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1402, F_RST, 0, 16'd0, ts));
  // A delete of a flow with a hole
  open_flow(b, 32'd500, 32'd600, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(b, LOAD_JOIN, 1'b1, 32'd650, 32'd501, F_PSH_ACK, 10, 16'd20000, ts));
  send(mk_cmd(b, LOAD_JOIN, CMD_DELETE, 8'd7, ts));
  drain();
  ops = '{0, 0, 0, 0};
  fresh = 0;
  foreach (got_rseg[i]) begin
    ops[got_rseg[i].op]++;
    fresh += got_rseg[i].fresh;
    if (got_rseg[i].op == ROP_SEGMENT && got_rseg[i].reverse.rcv_nxt !=
        ((got_rseg[i].flow_id.gen == a.gen) ? 32'd3001 : 32'd501))
      fail("reverse position of a segment");
  end
  if (ops[ROP_SEGMENT] != 3 || ops[ROP_AGE] != 1 || ops[ROP_EVICT] != 1 || ops[ROP_END] != 2)
    fail($sformatf("items to mly_reasm by kind %0d %0d %0d %0d", ops[0], ops[1], ops[2], ops[3]));
  if (fresh != 2) fail($sformatf("%0d fresh segments, expected 2", fresh));
  // Their retires come back from mly_reasm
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
  want_end[END_RST] = 1;
  want_end[END_HOST] = 1;
endtask

// Return items are still taken while mly_reasm takes no segments and the segment queue is full
task automatic test_rsegfull();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int n;
  ts = 64'd150000;
  a = mk_flow(53, 0, 220);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  drain();
  rseg_hold = 1;
  for (int i = 0; i < 8; i++)
    send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1101 + 32'(i * 100), 32'd3001, F_PSH_ACK, 50, 16'd20000, ts));
  repeat (60) @(posedge clk);
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1001;
  r.rsum.range_count = 4'd1;
  for (int i = 0; i < 3; i++) give(r);
  n = 0;
  while ((rret_q.size() > 0 || rret_valid) && n < 300) begin
    @(posedge clk);
    n++;
  end
  if (n >= 300) fail("return items not taken while the segment queue is held full");
  rseg_hold = 0;
  drain();
endtask

// Six returned records skipped for a full queue before any of their retires: every frame is freed
task automatic test_skipmany();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int freed;
  ts = 64'd150000;
  a = mk_flow(53, 0, 220);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  queue_full = '1;
  for (int i = 0; i < 6; i++) begin
    r = '0;
    r.kind = RRET_OUTPUT;
    r.ecell = ECELL_W'(a.slot);
    r.dir = 1'b0;
    r.odesc.hdr.rtype = REC_DATA;
    r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
    r.odesc.hdr.offset = 64'(200 + i * 100);
    r.odesc.hdr.len = 32'd100;
    r.odesc.h2_low = a.h2[15:0];
    r.odesc.src = OSRC_STORE;
    r.odesc.store_cell = PS_CELL_W'(910 + i);
    r.odesc.byte_offset = 12'd54;
    r.odesc.free_frame = 1'b1;
    give(r);
  end
  drain();
  queue_full = '0;
  for (int i = 0; i < 6; i++) begin
    r = '0;
    r.kind = RRET_RETIRE;
    r.ecell = ECELL_W'(a.slot);
    r.odesc.store_cell = PS_CELL_W'(910 + i);
    give(r);
  end
  drain();
  freed = 0;
  foreach (seen_rets[i]) begin
    if (seen_rets[i].store_cell >= PS_CELL_W'(910) && seen_rets[i].store_cell < PS_CELL_W'(916) &&
        seen_rets[i].free_frame)
      freed++;
  end
  if (freed != 6) fail($sformatf("%0d of 6 skipped frames freed", freed));
  if (seen_skip_bytes != 600) fail($sformatf("%0d skipped bytes reported, expected 600", seen_skip_bytes));
endtask

// Skip reports: payload of in-order and returned data records only, saturated at 65,535 bytes
task automatic test_skipreport();
  tflow_t a;
  tflow_t h;
  logic [63:0] ts;
  logic [31:0] seq;
  rret_t r;
  ts = 64'd160000;
  a = mk_flow(54, 0, 230);
  h = mk_flow(55, 0, 231);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  drain();
  cfg.default_action = ACT_HEADERS;
  model.cfg = cfg;
  open_flow(h, 32'd5000, 32'd7000, 1'b0, 4'd0, 16'd20000, ts);
  drain();
  queue_full = '1;
  // In-order data, a pure ACK, a header record and a returned record of 100,000 bytes
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 700, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1701, F_ACK, 0, 16'd20000, ts));
  send(mk_pkt(h, LOAD_JOIN, 1'b0, 32'd5001, 32'd7001, F_PSH_ACK, 300, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1701, 32'd3001, F_PSH_ACK, 1400, 16'd20000, ts));
  drain();
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd2100;
  r.odesc.hdr.len = 32'd100000;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_SEGMENT;
  give(r);
  drain();
  queue_full = '0;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd3101, 32'd3001, F_PSH_ACK, 10, 16'd20000, ts));
  drain();
  if (seen_skip_bytes != 700 + 1400 + 65535)
    fail($sformatf("%0d skipped bytes reported, expected %0d", seen_skip_bytes, 700 + 1400 + 65535));
  want_cnt[CNT_QUEUE_SKIP] = 4;
endtask

// Port reuse of a flow with a direction at mly_reasm: the old flow's end item, returns of the old
// flow after it, and a new flow whose first segment is ahead
task automatic test_reuseend();
  tflow_t a;
  tflow_t b;
  logic [63:0] ts;
  rret_t r;
  rseg_t old_seg;
  rseg_t end_seg;
  int freed;
  ts = 64'd170000;
  a = mk_flow(56, 0, 240);
  b = mk_flow(57, 0, 241);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  open_flow(b, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  // A hole in direction 0 of flow a
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  old_seg = got_rseg[$];
  // New connection: a pure ACK that would free its frame at once
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd601, 32'd401, F_ACK, 0, 16'd20000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd600, 32'd400, 1'b0, 4'd0, 4'd0);
  drain();
  end_seg = got_rseg[$];
  if (got_rseg.size() != 2 || end_seg.op != ROP_END || end_seg.flow_id.gen != a.gen ||
      end_seg.rcv_nxt != 32'd1001)
    fail("no end item of the old flow after the reuse");
  // What mly_reasm returns for the old flow: a record, a summary and the two retires
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd200;
  r.odesc.hdr.len = 32'd100;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_STORE;
  r.odesc.store_cell = old_seg.desc.pkt.store_cell;
  r.odesc.free_frame = 1'b1;
  give(r);
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.rcv_nxt = 32'd1301;
  give(r);
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.store_cell = old_seg.desc.pkt.store_cell;
  give(r);
  r.odesc.store_cell = end_seg.desc.pkt.store_cell;
  give(r);
  drain();
  // The new flow goes on from its own rcv_nxt
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd601, 32'd401, F_PSH_ACK, 50, 16'd20000, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd651, 32'd401, F_PSH_ACK, 50, 16'd20000, ts));
  drain();
  if (seen_rets[$].rec.body.dirs[0].rcv_nxt != 32'd701)
    fail("the new flow's rcv_nxt moved with the old flow's returns");
  freed = 0;
  foreach (seen_rets[i])
  if (seen_rets[i].store_cell == end_seg.desc.pkt.store_cell && seen_rets[i].free_frame) freed++;
  if (freed != 1) fail("the frame of the reuse packet was not freed by the end item's retire");
  // Flow b: two segments with a hole wait in the segment queue, then a reuse whose first segment
  // is ahead finds no room for a second item, so its bytes are dropped
  rseg_hold = 1;
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd1401, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  repeat (20) @(posedge clk);
  send(mk_pkt(b, LOAD_JOIN, 1'b0, 32'd611, 32'd401, F_PSH_ACK, 20, 16'd20000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd600, 32'd400, 1'b0, 4'd0, 4'd0);
  repeat (20) @(posedge clk);
  rseg_hold = 0;
  drain();
  if (got_rseg[$].op != ROP_END || got_rseg[$].ecell != ECELL_W'(b.slot))
    fail("no end item of flow b after its reuse");
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(b.slot);
  r.odesc.hdr.flow_id = {b.bucket, b.way, b.gen};
  for (int i = 3; i >= 1; i--) begin
    r.odesc.store_cell = got_rseg[$-(i-1)].desc.pkt.store_cell;
    give(r);
  end
  drain();
  want_cnt[CNT_REUSED_PORTS] = 2;
  want_cnt[CNT_OOO_DROP] = 1;
  want_end[END_REUSED] = 2;
endtask

// Blocks of segment records skipped for a full queue: returned by free-only descriptors, at most
// two per queue while its flag stays high
task automatic test_segfree();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int blocks[$];
  ts = 64'd160000;
  a = mk_flow(54, 0, 230);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.len = 32'd40;
  r.odesc.h2_low = a.h2[15:0];
  r.odesc.src = OSRC_SEGMENT;
  // First piece of block 70 is queued, its last piece is skipped
  r.odesc.hdr.offset = 64'd100;
  r.odesc.block = 20'd70;
  r.odesc.byte_offset = 12'd100;
  give(r);
  drain();
  queue_full = '1;
  r.odesc.free_frame = 1'b1;
  for (int i = 0; i < 4; i++) begin
    r.odesc.hdr.offset = 64'(140 + i * 40);
    r.odesc.block = 20'(70 + i);
    give(r);
  end
  drain();
  queue_full = '0;
  repeat (2) @(posedge clk);
  queue_full = '1;
  r.odesc.hdr.offset = 64'd300;
  r.odesc.block = 20'd74;
  give(r);
  drain();
  queue_full = '0;
  foreach (seen_ods[i]) begin
    if (seen_ods[i].src == OSRC_FREE) begin
      blocks.push_back(int'(seen_ods[i].block));
      if (!seen_ods[i].free_frame || seen_ods[i].hdr.len != '0 ||
          seen_ods[i].h2_low != a.h2[15:0])
        fail("free-only descriptor fields");
    end
  end
  if (blocks != '{70, 71, 74})
    fail($sformatf("blocks returned by free-only descriptors: %p, expected 70 71 74", blocks));
  if (seen_skip_bytes != 200) fail($sformatf("%0d skipped bytes reported, expected 200", seen_skip_bytes));
endtask

// Final gap of a victim, sent without H2 as mly_ctxm sends it: the gap goes to the queue of the
// key's own H2, from the reference hash, and is lost only when that queue is full
task automatic test_victimqueue();
  tflow_t v;
  logic [63:0] ts;
  dispatch_t dp;
  int h1;
  int h2;
  int queue;
  int found;
  ts = 64'd170000;
  cfg.h2_key = 128'h0f1e2d3c_4b5a6978_8796a5b4_c3d2e1f0;
  model.cfg = cfg;
  for (int index = 240; index < 300; index++) begin
    v = mk_flow(55, 0, index);
    tcpt_model_pkg::mly_hash(v.key, cfg.h1_key, cfg.h2_key, h1, h2);
    queue = (int'(h2[15:0]) * 16) >> 16;
    if (queue != 0 && queue != ((int'(v.h2[15:0]) * 16) >> 16)) break;
  end
  if (queue == 0) fail("no key found whose queue differs from queue 0");
  for (int round = 0; round < 2; round++) begin
    dp = mk_cmd(v, LOAD_UNTRACKED, round == 0 ? CMD_VICTIM : CMD_WERR_END, 8'd0, ts);
    dp.desc.cmd.src = CSRC_CTXM;
    dp.desc.h2 = '0;
    dp.rec = made_rec(v, 32'd1000, 32'd500, 16'd0, 32'd2000);
    dp.rec.body.dirs[0].rsum.gap_pending = 1'b1;
    dp.rec.body.dirs[0].rsum.gap_start = 32'd1301;
    // Queue 0 full: the gap goes out. Own queue full: it goes out in the room above the mark.
    queue_full = '0;
    queue_full[round == 0 ? 0 : queue] = 1'b1;
    send(dp);
    drain();
  end
  queue_full = '0;
  found = 0;
  foreach (seen_ods[i]) begin
    if (seen_ods[i].hdr.rtype == REC_GAP) begin
      found++;
      if (seen_ods[i].h2_low != h2[15:0])
        fail($sformatf("gap of the victim for H2 %h, expected %h", seen_ods[i].h2_low, h2[15:0]));
    end
  end
  if (found != 2) fail($sformatf("%0d final gaps, expected 2", found));
  want_cnt[CNT_QUEUE_SKIP] = 0;
  want_end[END_REPLACED] = 1;
  want_end[END_WRITE_ERR] = 1;
endtask

// Victim ends with two final gaps each while their queue stays full: the first sends its gaps in
// the room above the mark, the second finds that room used and loses them, and after one cycle
// with the flag low the third sends its gaps again
task automatic test_victimfull();
  tflow_t v[3];
  logic [63:0] ts;
  dispatch_t dp;
  int h1;
  int h2;
  int queue;
  int index;
  ts = 64'd190000;
  index = 300;
  for (int i = 0; i < 3; i++) begin
    do begin
      v[i] = mk_flow(59 + i, 0, index++);
      tcpt_model_pkg::mly_hash(v[i].key, cfg.h1_key, cfg.h2_key, h1, h2);
    end while (i > 0 && ((int'(h2[15:0]) * 16) >> 16) != queue);
    queue = (int'(h2[15:0]) * 16) >> 16;
  end
  queue_full = '1;
  for (int i = 0; i < 3; i++) begin
    if (i == 2) begin
      queue_full = '0;
      repeat (2) @(posedge clk);
      queue_full = '1;
      repeat (2) @(posedge clk);
    end
    dp = mk_cmd(v[i], LOAD_UNTRACKED, CMD_VICTIM, 8'd0, ts);
    dp.desc.cmd.src = CSRC_CTXM;
    dp.rec = made_rec(v[i], 32'd1000, 32'd500, 16'd0, 32'd2000);
    dp.rec.body.dirs[0].rsum.gap_pending = 1'b1;
    dp.rec.body.dirs[0].rsum.gap_start = 32'd1301;
    dp.rec.body.dirs[1].rcv_nxt = 32'd2301;
    dp.rec.body.dirs[1].rsum.gap_pending = 1'b1;
    dp.rec.body.dirs[1].rsum.gap_start = 32'd2101;
    send(dp);
    drain();
  end
  queue_full = '0;
  drain();
  // The second victim's gaps waited in an end slot and went out once the flag was low
  want_record(REC_GAP, 64'd300, 32'd200);
  want_record(REC_GAP, 64'd100, 32'd200);
  want_gaps = 6;
  want_end[END_REPLACED] = 3;
endtask

// A victim that holds buffered data arrives on a tracked load in the cell of the flow that replaces
// it: it ends at once, its end item carries the H2 of its own key, and a record that mly_reasm
// returns for it after the new flow started is judged by the flag of its own queue
task automatic test_victimooo();
  tflow_t v;
  tflow_t n;
  logic [63:0] ts;
  dispatch_t dp;
  rret_t r;
  rseg_t ended;
  int h1;
  int h2;
  int queue;
  int index;
  int skips;
  ts = 64'd210000;
  index = 400;
  do begin
    v = mk_flow(63, 0, index++);
    tcpt_model_pkg::mly_hash(v.key, cfg.h1_key, cfg.h2_key, h1, h2);
    queue = (int'(h2[15:0]) * 16) >> 16;
    n = mk_flow(63, 0, index++);
  end while (queue == ((int'(n.h2[15:0]) * 16) >> 16));
  n.bucket = v.bucket;
  n.way = v.way;
  n.gen = v.gen + 8'd1;
  dp = mk_cmd(v, LOAD_RECORD, CMD_VICTIM, 8'd0, ts);
  dp.desc.cmd.src = CSRC_CTXM;
  dp.desc.h2 = '0;
  dp.rec = made_rec(v, 32'd1000, 32'd500, 16'd0, 32'd2000);
  dp.rec.body.rrec_valid = 1'b1;
  dp.rec.body.rrec_block = BLOCK_W'(77);
  dp.rec.body.dirs[0].rsum.ooo_active = 1'b1;
  dp.rec.body.dirs[1].rcv_nxt = 32'd2301;
  dp.rec.body.dirs[1].rsum.gap_pending = 1'b1;
  dp.rec.body.dirs[1].rsum.gap_start = 32'd2101;
  send(dp);
  drain();
  ended = got_rseg[$];
  if (got_rseg.size() != 1 || ended.op != ROP_END || ended.flow_id.gen != v.gen ||
      ended.desc.h2[15:0] != h2[15:0])
    fail("no end item with the victim's own H2");
  // The replacing flow takes the cell, then a record of the victim comes back while only the
  // victim's queue is full
  open_flow(n, 32'd5000, 32'd6000, 1'b0, 4'd0, 16'd20000, ts);
  drain();
  skips = seen_cnt[CNT_QUEUE_SKIP];
  queue_full = '0;
  queue_full[queue] = 1'b1;
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(v.slot);
  r.odesc.hdr.rtype = REC_GAP;
  r.odesc.hdr.flow_id = {v.bucket, v.way, v.gen};
  r.odesc.hdr.offset = 64'd500;
  r.odesc.hdr.len = 32'd100;
  r.odesc.h2_low = h2[15:0];
  give(r);
  drain();
  if (seen_cnt[CNT_QUEUE_SKIP] != skips + 1)
    fail("the victim's record was not judged by the flag of its own queue");
  queue_full = '0;
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(v.slot);
  r.odesc.hdr.flow_id = {v.bucket, v.way, v.gen};
  give(r);
  drain();
  want_record(REC_GAP, 64'd100, 32'd200);
  want_end[END_REPLACED] = 1;
endtask

// Payload at rcv_nxt while the receiver's window is closed is out of window, and the same bytes go
// through once the window opens
task automatic test_zerowin();
  tflow_t a;
  logic [63:0] ts;
  ts = 64'd220000;
  a = mk_flow(60, 0, 420);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd0, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  expect_now(CNT_OOW_DATA, 1);
  send(mk_pkt(a, LOAD_JOIN, 1'b1, 32'd3001, 32'd1001, F_ACK, 0, 16'd8, ts));
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  want_record(REC_DATA, 64'd0, 32'd100);
  want_cnt[CNT_OOW_DATA] = 1;
  want_cnt[CNT_RETRANS_TRIM] = 0;
endtask

// A port reuse that meets a full queue while the old flow has a hole: the old flow waits to end,
// and its end item leaves with the retry
task automatic test_reuseooofull();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  rseg_t hole;
  rseg_t ended;
  ts = 64'd200000;
  a = mk_flow(62, 0, 320);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  hole = got_rseg[$];
  queue_full = '1;
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd611, 32'd401, F_PSH_ACK, 20, 16'd20000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd600, 32'd400, 1'b0, 4'd0, 4'd0);
  drain();
  if (got_rseg.size() != 1) fail("the old flow's end item left while its queue was full");
  queue_full = '0;
  send(mk_cmd(a, LOAD_JOIN, CMD_AGE, 8'd0, ts));
  drain();
  ended = got_rseg[$];
  if (got_rseg.size() != 2 || ended.op != ROP_END || ended.flow_id.gen != a.gen)
    fail("no end item of the old flow after the retry");
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.store_cell = hole.desc.pkt.store_cell;
  r.odesc.free_frame = 1'b1;
  give(r);
  r.odesc.store_cell = ended.desc.pkt.store_cell;
  r.odesc.free_frame = 1'b0;
  give(r);
  drain();
  want_end[END_REUSED] = 1;
  want_cnt[CNT_UNTRACKED] = 1;
  want_cnt[CNT_REUSED_PORTS] = 0;
endtask

// A port reuse whose first segment is ahead sends it behind the old flow's end item, and the
// first retire of the cell after it stands for no dispatch
task automatic test_reusetwo();
  tflow_t c;
  logic [63:0] ts;
  rret_t r;
  rseg_t items[$];
  int first_ret;
  ts = 64'd180000;
  c = mk_flow(58, 0, 250);
  open_flow(c, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(c, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  send(mk_pkt(c, LOAD_JOIN, 1'b0, 32'd611, 32'd401, F_PSH_ACK, 20, 16'd20000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd600, 32'd400, 1'b0, 4'd0, 4'd0);
  drain();
  foreach (got_rseg[i]) if (got_rseg[i].ecell == ECELL_W'(c.slot)) items.push_back(got_rseg[i]);
  if (items.size() != 3 || items[1].op != ROP_END || items[1].flow_id.gen != c.gen ||
      items[2].op != ROP_SEGMENT || items[2].flow_id.gen != c.gen + 8'd1 || !items[2].fresh ||
      items[2].rcv_nxt != 32'd601 || items[2].desc.pkt.seq != 32'd611)
    fail("the reuse did not send the end item and the new flow's segment behind it");
  // Retires of the hole segment, the end item and the new segment, in that order
  first_ret = seen_rets.size();
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(c.slot);
  for (int i = 0; i < 3; i++) begin
    r.odesc.hdr.flow_id = items[i].flow_id;
    r.odesc.store_cell = items[i].desc.pkt.store_cell;
    r.odesc.free_frame = (i != 1);
    give(r);
  end
  drain();
  if (seen_rets.size() != first_ret + 3) fail("three retires expected");
  else if (!seen_rets[first_ret].untracked || seen_rets[first_ret + 1].untracked ||
           seen_rets[first_ret + 2].untracked)
    fail("only the first retire after the reuse must stand for no dispatch");
  else if (!seen_rets[first_ret].free_frame || !seen_rets[first_ret + 2].free_frame)
    fail("frames of the returned segments not freed");
  want_cnt[CNT_REUSED_PORTS] = 1;
  want_cnt[CNT_OOO_DROP] = 0;
  want_end[END_REUSED] = 1;
endtask

// Eviction commands from the segment buffer: one ROP_EVICT for a live flow with its record pointer
// and the command's time, nothing for a flow that has ended or has no context
task automatic test_evictitem();
  tflow_t a;
  tflow_t b;
  logic [63:0] ts;
  rret_t r;
  rseg_t items[$];
  int events_before;
  ts = 64'd190000;
  a = mk_flow(59, 0, 260);
  b = mk_flow(60, 0, 261);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1001;
  r.rsum.range_count = 4'd1;
  r.rsum.hole_end = 16'd1201;
  r.rrec_valid = 1'b1;
  r.rrec_block = 20'd4242;
  give(r);
  drain();
  events_before = seen_evs.size();
  send(mk_cmd(a, LOAD_JOIN, CMD_EVICT, 8'd0, ts + 64'd500));
  disp_q[$].desc.cmd.src = CSRC_SBUF;
  // The same command for a flow without a context, and for an ended flow
  send(mk_cmd(b, LOAD_UNTRACKED, CMD_EVICT, 8'd0, ts + 64'd500));
  disp_q[$].desc.cmd.src = CSRC_SBUF;
  open_flow(b, 32'd500, 32'd600, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_cmd(b, LOAD_JOIN, CMD_DELETE, 8'd1, ts));
  drain();
  send(mk_cmd(b, LOAD_JOIN, CMD_EVICT, 8'd0, ts + 64'd500));
  disp_q[$].desc.cmd.src = CSRC_SBUF;
  drain();
  foreach (got_rseg[i]) if (got_rseg[i].op == ROP_EVICT) items.push_back(got_rseg[i]);
  if (items.size() != 1) fail($sformatf("%0d eviction items, expected 1", items.size()));
  else if (items[0].ecell != ECELL_W'(a.slot) || items[0].flow_id.gen != a.gen ||
           !items[0].rrec_valid || items[0].rrec_block != 20'd4242 ||
           items[0].desc.pkt.ts != ts + 64'd500 || items[0].rcv_nxt != 32'd1001 ||
           items[0].reverse.rcv_nxt != 32'd3001)
    fail("fields of the eviction item");
  foreach (seen_evs[i])
  if (i >= events_before && seen_evs[i].body.etype != EVT_FLOW_END && seen_evs[i].body.etype != EVT_CMD_DONE)
    fail("an eviction command sent an event");
  // Its retire and the hole segment's come back from mly_reasm
  r = '0;
  r.kind = RRET_RETIRE;
  r.ecell = ECELL_W'(a.slot);
  foreach (got_rseg[i]) begin
    if (got_rseg[i].ecell == ECELL_W'(a.slot)) begin
      r.odesc.store_cell = got_rseg[i].desc.pkt.store_cell;
      r.odesc.free_frame = (got_rseg[i].op == ROP_SEGMENT);
      give(r);
    end
  end
  drain();
  want_end[END_HOST] = 1;
endtask

// An at-quota summary that comes back while a hole filler is still out at mly_reasm is out of
// date, so the data behind the filler goes to mly_reasm. Once everything has retired the same
// summary is exact and the engine drops such data itself.
task automatic test_quotastale();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  ts = 64'd230000;
  a  = mk_flow(20, 0, 430);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  // A range at 1201 above the hole at 1001, its retire, then the filler
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  retire_sent();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 200, 16'd20000, ts));
  drain();
  // Summary of the range while the filler is still out
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.rcv_nxt = 32'd1001;
  r.processed = 6'd1;
  r.rsum.at_quota = 1'b1;
  r.rsum.hole_end = 16'd1201;
  r.rsum.range_count = 4'd1;
  r.rsum.blocks = 12'd3;
  give(r);
  drain();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1301, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  expect_now(CNT_QUOTA_DROP, 0);
  if (got_rseg.size() != 2 || got_rseg[1].desc.pkt.seq != 32'd1301)
    fail("data behind a filler still out at mly_reasm was not sent there");
  // Everything retired, and a summary that says the flow is still at its quota
  retire_sent();
  r.processed = 6'd3;
  give(r);
  drain();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1401, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  expect_now(CNT_QUOTA_DROP, 1);
  if (got_rseg.size() != 0) fail("data at quota sent to mly_reasm with nothing out there");
endtask

// A flow that ends through mly_reasm sends its flow-end event with the retire of the end item,
// behind the gap that mly_reasm returned, and the gap flag goes into that event and into an
// anomaly event ahead of it
task automatic test_endheld();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  int found;
  ts = 64'd240000;
  a  = mk_flow(21, 0, 440);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_RST, 0, 16'd0, ts));
  drain();
  if (seen_end[END_RST] != 0) fail("flow-end event sent ahead of the end item");
  // mly_reasm abandons the hole and releases the range
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.dir = 1'b0;
  r.odesc.hdr.rtype = REC_GAP;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd0;
  r.odesc.hdr.len = 32'd200;
  r.odesc.h2_low = a.h2[15:0];
  give(r);
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.offset = 64'd200;
  r.odesc.hdr.len = 32'd100;
  r.odesc.src = OSRC_SEGMENT;
  r.odesc.block = 20'd91;
  r.odesc.free_frame = 1'b1;
  give(r);
  drain();
  if (seen_end[END_RST] != 0) fail("flow-end event sent before the end item retired");
  retire_sent();
  found = 0;
  foreach (seen_evs[i]) begin
    if (seen_evs[i].body.etype == EVT_FLOW_END && seen_evs[i].body.reason == END_RST) begin
      found++;
      if (!seen_evs[i].body.anomalies[ANOM_GAP]) fail("flow-end event without the gap flag");
      if (i == 0 || seen_evs[i-1].body.etype != EVT_ANOMALY ||
          seen_evs[i-1].body.anomalies != 8'(1 << ANOM_GAP))
        fail("no anomaly event for the gap ahead of the flow-end event");
    end
  end
  if (found != 1) fail($sformatf("%0d flow-end events of the reset flow, expected 1", found));
  want_record(REC_GAP, 64'd0, 32'd200);
  want_end[END_RST] = 1;
endtask

// Victim ends at a queue that stays full: past the forced room their final gaps wait in end slots
// with the flow-end events, and go out exactly once when the queue has room again
task automatic test_victimkeep();
  tflow_t v[3];
  logic [63:0] ts;
  dispatch_t dp;
  int h1;
  int h2;
  int queue;
  int index;
  int ends;
  ts = 64'd250000;
  index = 450;
  for (int i = 0; i < 3; i++) begin
    do begin
      v[i] = mk_flow(22 + i, 0, index++);
      tcpt_model_pkg::mly_hash(v[i].key, cfg.h1_key, cfg.h2_key, h1, h2);
    end while (i > 0 && ((int'(h2[15:0]) * 16) >> 16) != queue);
    queue = (int'(h2[15:0]) * 16) >> 16;
  end
  queue_full = '1;
  for (int i = 0; i < 3; i++) begin
    dp = mk_cmd(v[i], LOAD_UNTRACKED, CMD_VICTIM, 8'd0, ts);
    dp.desc.cmd.src = CSRC_CTXM;
    dp.rec = made_rec(v[i], 32'd1000, 32'd500, 16'd0, 32'd2000);
    dp.rec.body.dirs[0].rsum.gap_pending = 1'b1;
    dp.rec.body.dirs[0].rsum.gap_start = 32'd1301;
    dp.rec.body.dirs[1].rcv_nxt = 32'd2301;
    dp.rec.body.dirs[1].rsum.gap_pending = 1'b1;
    dp.rec.body.dirs[1].rsum.gap_start = 32'd2101;
    send(dp);
    drain();
  end
  if (seen_gaps != 2) fail($sformatf("%0d gaps while the queue is full, expected 2", seen_gaps));
  if (seen_end[END_REPLACED] != 1) fail("flow-end event of a victim ahead of its kept gaps");
  repeat (200) @(posedge clk);
  queue_full = '0;
  drain();
  // Kept slots are flushed one after another, so give the last one time to come out
  for (int n = 0; n < 200; n++) begin
    ends = 0;
    foreach (seen_evs[i]) ends += int'(seen_evs[i].body.etype == EVT_FLOW_END);
    if (ends >= 3) break;
    @(posedge clk);
  end
  drain();
  ends = 0;
  foreach (seen_evs[i]) begin
    if (seen_evs[i].body.etype == EVT_FLOW_END) begin
      ends++;
      if (!seen_evs[i].body.anomalies[ANOM_GAP]) fail("flow-end event of a victim without the gap flag");
    end
  end
  if (ends != 3) fail($sformatf("%0d flow-end events, expected 3", ends));
  want_gaps = 6;
  want_cnt[CNT_QUEUE_SKIP] = 0;
  want_end[END_REPLACED] = 3;
endtask

// After a port reuse, a record of the old flow that finds its queue full becomes a gap kept with
// the old flow's end, which goes out ahead of that flow's next record
task automatic test_reusekeep();
  tflow_t a;
  logic [63:0] ts;
  rret_t r;
  rseg_t old_seg;
  rseg_t end_seg;
  int found;
  ts = 64'd260000;
  a = mk_flow(25, 0, 460);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  old_seg = got_rseg[$];
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd601, 32'd401, F_ACK, 0, 16'd20000, ts));
  disp_q[$].desc.ho = done_note(1'b0, 32'd600, 32'd400, 1'b0, 4'd0, 4'd0);
  drain();
  end_seg = got_rseg[$];
  if (end_seg.op != ROP_END) fail("no end item of the old flow after the reuse");
  // mly_reasm's gap and records of the old flow: the gap meets a full queue
  r = '0;
  r.kind = RRET_OUTPUT;
  r.ecell = ECELL_W'(a.slot);
  r.odesc.hdr.rtype = REC_GAP;
  r.odesc.hdr.flow_id = {a.bucket, a.way, a.gen};
  r.odesc.hdr.offset = 64'd0;
  r.odesc.hdr.len = 32'd200;
  r.odesc.h2_low = a.h2[15:0];
  queue_full = '1;
  give(r);
  drain();
  queue_full = '0;
  r.odesc.hdr.rtype = REC_DATA;
  r.odesc.hdr.offset = 64'd200;
  r.odesc.hdr.len = 32'd100;
  r.odesc.src = OSRC_STORE;
  r.odesc.store_cell = old_seg.desc.pkt.store_cell;
  r.odesc.free_frame = 1'b1;
  give(r);
  drain();
  want_record(REC_GAP, 64'd0, 32'd200);
  want_record(REC_DATA, 64'd200, 32'd100);
  if (seen_end[END_REUSED] != 0) fail("flow-end event of the old flow ahead of its end item");
  retire_sent();
  found = 0;
  foreach (seen_evs[i])
  if (seen_evs[i].body.etype == EVT_FLOW_END && seen_evs[i].body.reason == END_REUSED) begin
    found++;
    if (!seen_evs[i].body.anomalies[ANOM_GAP]) fail("flow-end event of the old flow without the gap flag");
  end
  if (found != 1) fail($sformatf("%0d flow-end events of the old flow, expected 1", found));
  want_end[END_REUSED] = 1;
endtask

// MODE and DEFAULT_BYTE_LIMIT written between a frame's entry and its handling: the frames
// already inside keep the modes they entered under
task automatic test_modeentry();
  tflow_t a;
  tflow_t n;
  tflow_t u;
  logic [63:0] ts;
  dispatch_t entered[$];
  dispatch_t dp;
  bit exc_seen;
  ts = 64'd170000;
  a  = mk_flow(56, 0, 240);
  n  = mk_flow(57, 0, 241);
  u  = mk_flow(58, 0, 242);
  open_flow(a, 32'd1000, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1001, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  // Hole [1101, 1201) under first-wins
  send(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1201, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();

  // Entered under last-wins, bypass after 300 bytes and exception records for untracked packets
  cfg.overlap_last_wins = 1'b1;
  cfg.default_action = ACT_BYPASS;
  cfg.default_byte_limit = 24'd300;
  cfg.exc_other_en = 1'b1;
  entered.push_back(mk_pkt(a, LOAD_JOIN, 1'b0, 32'd1251, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  entered.push_back(mk_pkt(n, LOAD_NEW, 1'b0, 32'd501, 32'd901, F_PSH_ACK, 100, 16'd20000, ts));
  entered[$].desc.ho = done_note(1'b0, 32'd500, 32'd900, 1'b0, 4'd0, 4'd0);
  entered.push_back(mk_pkt(u, LOAD_UNTRACKED, 1'b0, 32'd1, 32'd2, F_PSH_ACK, 10, 16'd0, ts));

  // Written back before the engine takes any of them
  cfg.overlap_last_wins = 1'b0;
  cfg.default_action = ACT_REASSEMBLE;
  cfg.default_byte_limit = 24'd1000;
  cfg.exc_other_en = 1'b0;
  model.cfg = cfg;
  foreach (entered[i]) send(entered[i]);
  drain();

  if (got_rseg.size() != 2 || !got_rseg[1].desc.pkt.mode.overlap_last_wins)
    fail("the segment that entered under last-wins did not reach the out-of-order path with it");
  foreach (seen_rets[i])
  if (int'(seen_rets[i].ecell) == n.slot &&
      (seen_rets[i].rec.body.action != ACT_BYPASS || seen_rets[i].rec.body.byte_limit != 24'd300))
    fail("the new flow did not take the action it entered under");
  exc_seen = 0;
  foreach (seen_ods[i]) if (seen_ods[i].hdr.rtype == REC_EXCEPTION) exc_seen = 1;
  if (!exc_seen) fail("no exception record for the untracked packet that entered with it enabled");
  retire_sent();
endtask

// One direction at quota with its lowest range at hole_end: segments from rcv_nxt up to hole_end go
// to mly_reasm, the one at hole_end and one past it are dropped
task automatic quota_edge(tflow_t f, logic [31:0] rcv, logic [31:0] hole, logic [31:0] below,
                          logic [63:0] ts, ref int drops);
  rret_t r;
  logic [31:0] in_hole[2];

  // Range at hole_end, then the summary that puts the direction at quota
  open_flow(f, rcv - 32'd1, 32'd3000, 1'b0, 4'd0, 16'd20000, ts);
  send(mk_pkt(f, LOAD_JOIN, 1'b0, hole, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  retire_sent();
  r = '0;
  r.kind = RRET_SUMMARY;
  r.ecell = ECELL_W'(f.slot);
  r.dir = 1'b0;
  r.rcv_nxt = rcv;
  r.rsum.at_quota = 1'b1;
  r.rsum.hole_end = hole[HOLE_END_W-1:0];
  r.rsum.range_count = 4'd1;
  r.rsum.blocks = 12'd3;
  give(r);
  drain();

  // Inside the hole
  in_hole = '{rcv, below};
  foreach (in_hole[i]) begin
    send(mk_pkt(f, LOAD_JOIN, 1'b0, in_hole[i], 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
    drain();
    expect_now(CNT_QUOTA_DROP, drops);
    if (got_rseg.size() != 1 || got_rseg[0].desc.pkt.seq != in_hole[i])
      fail($sformatf("segment at %h below hole_end %h was not sent to mly_reasm", in_hole[i], hole));
    retire_sent();
  end

  // At and past hole_end
  send(mk_pkt(f, LOAD_JOIN, 1'b0, hole, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  send(mk_pkt(f, LOAD_JOIN, 1'b0, hole + 32'd200, 32'd3001, F_PSH_ACK, 100, 16'd20000, ts));
  drain();
  drops += 2;
  expect_now(CNT_QUOTA_DROP, drops);
  if (got_rseg.size() != 0)
    fail($sformatf("segment at or past hole_end %h sent to mly_reasm at quota", hole));
endtask

// hole_end is kept as its low 16 bits, so the quota rule must carry into the upper half of
// rcv_nxt when the hole spans a multiple of 65536
task automatic test_quotawrap();
  int drops;
  drops = 0;

  // Low bits of hole_end below those of rcv_nxt
  quota_edge(mk_flow(22, 0, 450), 32'h1234_ff00, 32'h1235_0100, 32'h1235_0000, 64'd250000, drops);

  // The same across the top of the sequence space
  quota_edge(mk_flow(23, 0, 451), 32'hffff_ff80, 32'h0000_0080, 32'h0000_0000, 64'd251000, drops);

  // No carry, with hole_end close to 64 slices above rcv_nxt
  quota_edge(mk_flow(24, 0, 452), 32'h1235_0010, 32'h1235_3f00, 32'h1235_3e00, 64'd252000, drops);
  want_cnt[CNT_QUOTA_DROP] = drops;
endtask

task automatic run_test(string name);
  case (name)
    "inorder": fork test_inorder(); join
    "b2b": fork test_b2b(); join
    "wrap": fork test_wrap(); join
    "rst": fork test_rst(); join
    "fin": fork test_fin(); join
    "pickup": fork test_pickup(); join
    "reuse": fork test_reuse(); join
    "qfull": fork test_qfull(); join
    "actions": fork test_actions(); join
    "commands": fork test_commands(); join
    "exc": fork test_exc(); join
    "reasm": fork test_reasm(); join
    "random": fork test_random(3000); join
    "finwin": fork test_finwin(); join
    "werr": fork test_werr(); join
    "acknotice": fork test_acknotice(); join
    "noticeframe": fork test_noticeframe(); join
    "ooocount": fork test_ooocount(); join
    "pace": fork test_pace(); join
    "b2b_kinds": fork test_b2b_kinds(); join
    "endgaps": fork test_endgaps(); join
    "reusefull": fork test_reusefull(); join
    "excqueue": fork test_excqueue(); join
    "anomaly": fork test_anomaly(); join
    "endreason": fork test_endreason(); join
    "skipfree": fork test_skipfree(); join
    "reasmops": fork test_reasmops(); join
    "rsegfull": fork test_rsegfull(); join
    "skipmany": fork test_skipmany(); join
    "skipreport": fork test_skipreport(); join
    "reuseend": fork test_reuseend(); join
    "segfree": fork test_segfree(); join
    "victimqueue": fork test_victimqueue(); join
    "victimfull": fork test_victimfull(); join
    "reuseooofull": fork test_reuseooofull(); join
    "victimooo": fork test_victimooo(); join
    "zerowin": fork test_zerowin(); join
    "quotastale": fork test_quotastale(); join
    "quotawrap": fork test_quotawrap(); join
    "endheld": fork test_endheld(); join
    "victimkeep": fork test_victimkeep(); join
    "reusekeep": fork test_reusekeep(); join
    "reusetwo": fork test_reusetwo(); join
    "evictitem": fork test_evictitem(); join
    "modeentry": fork test_modeentry(); join
    "reset": fork test_reset(); join
    "latency": fork test_latency(); join
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
