// Out-of-order path unit testbench: engine models, a reference model of every return item and an
// exact-cover check of each flow direction, with directed and random tests selected by +test=NAME
module tb_reasm;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned FLOWS = 40;
  localparam int unsigned FRAMES = PS_CELLS;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned TB_BUFFERS = 16;
  localparam int unsigned HOLD_LIMIT = 400;
  localparam int unsigned WINDOW = mly_reasm_pkg::WINDOW;
  localparam int WIN = WINDOW;
  localparam int unsigned MAX_RANGES = mly_pkg::MAX_RANGES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic [NUM_ENGINES-1:0] rseg_valid;
  logic [NUM_ENGINES-1:0] rseg_ready;
  rseg_t [NUM_ENGINES-1:0] rseg;
  logic [NUM_ENGINES-1:0] rret_valid;
  logic [NUM_ENGINES-1:0] rret_ready;
  rret_t [NUM_ENGINES-1:0] rret;
  logic drain_valid;
  logic drain_ready;
  logic [IFT_W-1:0] drain_slot;
  logic drain_done_valid;
  logic drain_done_ready;
  logic [IFT_W-1:0] drain_done_slot;
  logic drain_done_lost;
  cnt_inc_t cnt_inc;

  cfg_t cfg;
  logic [11:0] hold_cells_in;
  logic [23:0] hold_cycles_in;

  mly_reasm #(
      .BUFFERS(TB_BUFFERS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_hold_cells      (hold_cells_in),
      .i_hold_cycles     (hold_cycles_in),
      .i_rseg_valid      (rseg_valid),
      .o_rseg_ready      (rseg_ready),
      .i_rseg            (rseg),
      .o_rret_valid      (rret_valid),
      .i_rret_ready      (rret_ready),
      .o_rret            (rret),
      .i_drain_valid     (drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain_slot      (drain_slot),
      .o_drain_done_valid(drain_done_valid),
      .i_drain_done_ready(drain_done_ready),
      .o_drain_done_slot (drain_done_slot),
      .o_drain_done_lost (drain_done_lost),
      .o_cnt_inc         (cnt_inc)
  );

  // Options
  string test = "random";
  int unsigned seed = 1;
  int unsigned count = 4000;
  int unsigned ready_pct = 70;
  bit no_fresh = 0;
  int unsigned ack_pct = 20;
  int unsigned cmd_pct = 2;
  int unsigned errors = 0;

  // Engine view of each flow direction, as the flow record holds it
  logic [31:0] eng_isn[FLOWS][2];
  logic [31:0] eng_rcv[FLOWS][2];
  logic [15:0] eng_wrap[FLOWS][2];
  bit eng_ooo[FLOWS][2];
  logic [5:0] eng_sent[FLOWS][2];
  logic [GEN_W-1:0] gen[FLOWS];

  // Reference model: the true rcv_nxt, its stream offset, the buffered ranges and the resources
  typedef struct {
    logic [31:0] start;
    logic [31:0] stop;
    bit fin;
    bit bank;
    int unsigned cells;
    int unsigned frame;
    int unsigned byte_offset;
  } mrange_t;

  logic [31:0] mod_rcv[FLOWS][2];
  longint unsigned mod_off[FLOWS][2];
  bit mod_known[FLOWS][2];
  logic [5:0] mod_proc[FLOWS][2];
  mrange_t mod_ranges[FLOWS][2][$];
  logic [31:0] mod_since[FLOWS][2];
  int unsigned expired = 0;
  int unsigned expired_counts = 0;
  int unsigned bufs_used = 0;
  int unsigned held_cells[2];
  bit fresh_seen[NUM_ENGINES];

  // Cover check: next stream offset that a record must start at
  longint unsigned covered[FLOWS][2];

  // Frames and the segments in them
  bit frame_busy[FRAMES];
  int unsigned frame_flow[FRAMES];
  bit frame_dir[FRAMES];
  int unsigned frame_len[FRAMES];
  int unsigned frame_pl[FRAMES];
  longint unsigned frame_off[FRAMES];
  int unsigned next_frame = 0;

  // Expected return items per engine, and items each flow has outstanding
  rret_t exp_q[NUM_ENGINES][$];
  int unsigned outstanding[FLOWS];
  int unsigned sent_items = 0;
  int unsigned returned = 0;
  int unsigned gaps_seen = 0;
  int unsigned gap_counts = 0;
  int unsigned handbacks_taken = 0;
  int unsigned handbacks_refused = 0;
  int unsigned inserts = 0;
  int unsigned releases = 0;
  int unsigned range_drops = 0;
  int unsigned quota_drops = 0;
  int unsigned range_counts = 0;
  int unsigned quota_counts = 0;
  bit flushing = 0;
  longint unsigned last_progress = 0;
  bit drain_busy[FLOWS];
  int unsigned drains = 0;
  int unsigned resets = 0;
  int unsigned holds = 0;
  bit paused = 1'b0;
  int unsigned hold_cells = 4000;
  int unsigned active_flows = 8;
  int unsigned engines_used = NUM_ENGINES;

  function automatic int unsigned engine_of(int unsigned flow);
    return flow % NUM_ENGINES;
  endfunction

  function automatic logic [ECELL_W-1:0] cell_of(int unsigned flow);
    return ECELL_W'(flow / NUM_ENGINES);
  endfunction

  function automatic flow_id_t id_of(int unsigned flow);
    flow_id_t id;
    id.bucket = bucket_t'(flow * 37 + 5);
    id.way = way_t'(flow);
    id.gen = gen[flow];
    return id;
  endfunction

  function automatic int signed rel32(logic [31:0] a, logic [31:0] b);
    return int'(signed'(a - b));
  endfunction

  // A new flow in the slot, starting both directions at a random sequence number
  function automatic void start_flow(int unsigned flow, bit near_wrap);
    gen[flow] = gen[flow] + 1'b1;
    for (int d = 0; d < 2; d++) begin
      eng_isn[flow][d]   = near_wrap ? 32'hffff_f000 - $urandom_range(0, 4096) : $urandom;
      eng_rcv[flow][d]   = eng_isn[flow][d] + 32'd1;
      eng_wrap[flow][d]  = '0;
      eng_ooo[flow][d]   = 1'b0;
      eng_sent[flow][d]  = '0;
      mod_rcv[flow][d]   = eng_rcv[flow][d];
      mod_off[flow][d]   = 0;
      mod_known[flow][d] = 1'b0;
      mod_proc[flow][d]  = '0;
      mod_ranges[flow][d].delete();
      covered[flow][d] = 0;
      // Start close to the end of an offset wrap, so the wrap count moves
      if (near_wrap) begin
        eng_isn[flow][d] = eng_rcv[flow][d] + 32'h0000_2000 - 32'd1;
        mod_off[flow][d] = 64'h0000_0000_ffff_e000;
        covered[flow][d] = mod_off[flow][d];
      end
    end
  endfunction

  function automatic int unsigned take_frame();
    int unsigned frame;
    for (int tries = 0; tries < FRAMES; tries++) begin
      frame = next_frame;
      next_frame = (next_frame + 1) % FRAMES;
      if (!frame_busy[frame]) begin
        frame_busy[frame] = 1'b1;
        return frame;
      end
    end
    $fatal(1, "tb_reasm: no free frame");
    return 0;
  endfunction

  function automatic rret_t exp_item(rret_kind_e kind, int unsigned flow, bit dir);
    rret_t item;
    item = '0;
    item.kind = kind;
    item.ecell = cell_of(flow);
    item.dir = dir;
    return item;
  endfunction

  // One record after an optional gap that ends where it starts
  function automatic void expect_record(int unsigned flow, bit dir, int unsigned gap,
                                        longint unsigned offset, int unsigned len, bit fin,
                                        int unsigned frame, int unsigned byte_offset);
    rret_t item;
    if (gap != 0) begin
      item = exp_item(RRET_OUTPUT, flow, dir);
      item.odesc.hdr.rtype = REC_GAP;
      item.odesc.hdr.offset = offset - gap;
      item.odesc.hdr.len = gap;
      exp_q[engine_of(flow)].push_back(item);
    end
    item = exp_item(RRET_OUTPUT, flow, dir);
    item.odesc.hdr.rtype = REC_DATA;
    item.odesc.hdr.offset = offset;
    item.odesc.hdr.len = len;
    item.odesc.hdr.flags.fin = fin;
    if (len != 0) begin
      item.odesc.src = OSRC_STORE;
      item.odesc.store_cell = PS_CELL_W'(frame);
      item.odesc.byte_offset = FLEN_W'(byte_offset);
      item.odesc.free_frame = 1'b1;
    end
    exp_q[engine_of(flow)].push_back(item);
  endfunction

  // Reference decision of one item: a data segment, an acknowledgment (counted as a pure ACK or
  // not, as the part that goes ahead of a data segment) or an abandon of every hole
  function automatic void model_item(int unsigned flow, int unsigned kind, bit cdir, bit counted,
                                     bit retire, bit fresh, logic [31:0] seq, int unsigned len,
                                     bit fin, logic [31:0] ack, int unsigned frame, int unsigned pl,
                                     bit bank, int unsigned cells, logic [31:0] now);
    int unsigned engine;
    bit known;
    logic [5:0] proc;
    logic [31:0] r;
    int unsigned n;
    int unsigned st[MAX_RANGES];
    int unsigned sp[MAX_RANGES];
    bit fin_t[MAX_RANGES];
    int unsigned en[MAX_RANGES];
    int signed s;
    int signed e;
    int unsigned a;
    int unsigned b;
    int unsigned skip;
    bit fin_ok;
    bit window_drop;
    bit piece;
    int unsigned c;
    int unsigned d_end;
    bit can_insert;
    bit gap_through;
    bit lead;
    int unsigned lead_end;
    bit lead_fin;
    bit rel[MAX_RANGES];
    int unsigned released;
    int unsigned rel_frames[MAX_RANGES];
    int unsigned advance;
    bit adv_fin;
    bit inserted;
    bit allocate;
    bit range_drop;
    bit quota_drop;
    bit any_gap;
    bit frame_used;
    int unsigned prev;
    longint unsigned ackc;
    int signed ack_rel;
    rret_t item;
    mrange_t fresh_range;
    int unsigned new_n;

    engine = engine_of(flow);
    known  = kind == 0 || mod_known[flow][cdir];
    if (fresh) begin
      if (eng_rcv[flow][cdir] != mod_rcv[flow][cdir]) begin
        $error("tb_reasm: flow %0d dir %0d fresh with rcv_nxt %h, model has %h", flow, cdir,
               eng_rcv[flow][cdir], mod_rcv[flow][cdir]);
        errors++;
      end
      proc = 6'd1;
    end else if (mod_known[flow][cdir]) begin
      proc = mod_proc[flow][cdir] + 6'(counted);
    end else begin
      proc = 6'd1;
    end
    if (!known) begin
      if (retire) begin
        item = exp_item(RRET_RETIRE, flow, cdir);
        item.odesc.free_frame = counted;
        item.odesc.store_cell = PS_CELL_W'(frame);
        exp_q[engine].push_back(item);
      end
      return;
    end

    r = mod_rcv[flow][cdir];
    n = mod_ranges[flow][cdir].size();
    for (int i = 0; i < n; i++) begin
      st[i] = mod_ranges[flow][cdir][i].start - r;
      sp[i] = mod_ranges[flow][cdir][i].stop - r;
    end
    for (int i = 0; i < MAX_RANGES; i++) begin
      rel[i] = 1'b0;
    end
    lead = 1'b0;
    lead_end = 0;
    lead_fin = 1'b0;
    inserted = 1'b0;
    allocate = 1'b0;
    range_drop = 1'b0;
    quota_drop = 1'b0;
    window_drop = 1'b0;
    piece = 1'b0;
    c = 0;
    a = 0;
    skip = 0;

    if (kind == 0) begin
      s = rel32(seq, r);
      e = s + int'(len);
      a = (s < 0) ? 0 : ((s > WIN) ? WIN : s);
      b = (e < 0) ? 0 : ((e > WIN) ? WIN : e);
      skip = (s < 0) ? -s : 0;
      fin_ok = fin && e >= 0 && e <= WIN;
      window_drop = e > WIN;
      // Lowest byte of the segment that no range holds
      for (int k = 0; k <= n && !piece; k++) begin
        int unsigned x;
        bit held;
        x = (k == 0) ? a : sp[k-1];
        held = 1'b0;
        for (int j = 0; j < n; j++) begin
          held = held || (st[j] <= x && x < sp[j]);
        end
        if (x >= a && x < b && !held) begin
          piece = 1'b1;
          c = x;
        end
      end
      d_end = b;
      for (int j = 0; j < n; j++) begin
        if (piece && st[j] > c && st[j] < d_end) begin
          d_end = st[j];
        end
      end
      can_insert = held_cells[bank] + cells <= hold_cells && (n > 0 || bufs_used < TB_BUFFERS);
      gap_through = n == 0 && !can_insert;
      lead = piece ? (c == 0 || gap_through) : (fin_ok && a == 0 && b == 0);
      lead_end = piece ? d_end : 0;
      lead_fin = lead && fin_ok && lead_end == b && !(n > 0 && st[0] == lead_end);
      if (lead) begin
        rel[0] = n > 0 && st[0] == lead_end + lead_fin;
      end
      if (piece && !lead) begin
        if (can_insert && n < MAX_RANGES) begin
          inserted = 1'b1;
          allocate = n == 0;
        end else if (can_insert) begin
          range_drop = 1'b1;
        end else begin
          quota_drop = 1'b1;
        end
      end
    end else if (kind == 4) begin
      // Age check: the lowest hole goes when it has waited past the timeout
      logic [31:0] wait_time;
      wait_time = seq - mod_since[flow][cdir];
      ackc = (n > 0 && !wait_time[31] && wait_time > cfg.hole_timeout) ? 1 : 0;
      if (n > 0) begin
        rel[0] = ackc > 0;
      end
    end else begin
      ack_rel = rel32(ack, r);
      ackc = (kind == 2) ? WINDOW + 1 : ((ack_rel < 0) ? 0 : ((ack_rel > WIN) ? WINDOW + 1 :
                                                                 ack_rel));
      if (n > 0) begin
        rel[0] = ackc > 0;
      end
    end
    // A FIN at the start of the next range is not taken
    for (int i = 0; i < n; i++) begin
      fin_t[i] = mod_ranges[flow][cdir][i].fin && !(i + 1 < n && st[i+1] == sp[i]);
      en[i] = sp[i] + fin_t[i];
    end
    for (int i = 1; i < n; i++) begin
      rel[i] = rel[i-1] && (st[i] == en[i-1] || (kind != 0 && ackc > sp[i-1]));
    end
    if (kind == 4 && rel[0]) begin
      expired++;
    end

    // Records
    any_gap = 1'b0;
    if (lead) begin
      expect_record(flow, cdir, c, mod_off[flow][cdir] + c, lead_end - c, lead_fin, frame,
                    pl + skip + (c - a));
      any_gap = c != 0;
    end
    advance = lead ? lead_end + lead_fin : 0;
    adv_fin = lead_fin;
    prev = lead_end + lead_fin;
    released = 0;
    for (int i = 0; i < n; i++) begin
      if (rel[i]) begin
        expect_record(flow, cdir, st[i] - prev, mod_off[flow][cdir] + st[i], sp[i] - st[i],
                      fin_t[i], mod_ranges[flow][cdir][i].frame,
                      mod_ranges[flow][cdir][i].byte_offset);
        any_gap = any_gap || st[i] != prev;
        advance = en[i];
        adv_fin = fin_t[i];
        held_cells[mod_ranges[flow][cdir][i].bank] -= mod_ranges[flow][cdir][i].cells;
        rel_frames[released] = mod_ranges[flow][cdir][i].frame;
        released++;
      end
      prev = en[i];
    end
    for (int i = 0; i < released; i++) begin
      void'(mod_ranges[flow][cdir].pop_front());
      releases++;
    end
    if (allocate || (kind == 4 && released != 0)) begin
      mod_since[flow][cdir] = now;
    end
    if (inserted) begin
      int unsigned at;
      fresh_range.start = r + c;
      fresh_range.stop = r + d_end;
      fresh_range.fin = fin_ok && d_end == b;
      fresh_range.bank = bank;
      fresh_range.cells = cells;
      fresh_range.frame = frame;
      fresh_range.byte_offset = pl + skip + (c - a);
      at = 0;
      for (int j = 0; j < n; j++) begin
        at += (st[j] < c);
      end
      mod_ranges[flow][cdir].insert(at, fresh_range);
      held_cells[bank] += cells;
      inserts++;
    end
    range_drops += range_drop;
    quota_drops += quota_drop || window_drop;
    new_n = mod_ranges[flow][cdir].size();
    if (n == 0 && new_n != 0) begin
      bufs_used++;
    end
    if (n != 0 && new_n == 0) begin
      bufs_used--;
    end
    frame_used = (lead && lead_end > c) || inserted;

    mod_rcv[flow][cdir] = r + advance;
    mod_off[flow][cdir] += advance;
    mod_known[flow][cdir] = 1'b1;
    mod_proc[flow][cdir]  = proc;

    // Status items and retires
    if (counted || advance != 0 || inserted) begin
      item = exp_item(RRET_SUMMARY, flow, cdir);
      item.rcv_nxt = mod_rcv[flow][cdir];
      item.wrap = mod_off[flow][cdir][47:32];
      item.processed = proc;
      item.rsum.range_count = 4'(new_n);
      item.rsum.hole_end = (new_n != 0) ? mod_ranges[flow][cdir][0].start : '0;
      item.fin = adv_fin;
      item.anomalies[ANOM_GAP] = any_gap;
      item.anomalies[ANOM_QUOTA] = range_drop || quota_drop || window_drop;
      exp_q[engine].push_back(item);
      fresh_seen[engine] = fresh_seen[engine] || fresh;
      if (new_n == 0 && fresh_seen[engine]) begin
        item.kind = RRET_HANDBACK;
        exp_q[engine].push_back(item);
      end
    end
    // The retire of each released range's segment, then the item's own unless it was buffered
    for (int i = 0; i < released; i++) begin
      item = exp_item(RRET_RETIRE, flow, cdir);
      item.odesc.store_cell = PS_CELL_W'(rel_frames[i]);
      exp_q[engine].push_back(item);
    end
    if (retire && !inserted) begin
      item = exp_item(RRET_RETIRE, flow, cdir);
      item.odesc.free_frame = counted && !frame_used;
      item.odesc.store_cell = PS_CELL_W'(frame);
      exp_q[engine].push_back(item);
    end
  endfunction

  // Engine decision for one new segment or pure ACK of a flow: returns 1 and fills the item when it
  // goes to the unit
  function automatic bit engine_item(int unsigned flow, bit flush, output rseg_t item);
    bit d;
    bit data;
    bit fin;
    int unsigned len;
    int unsigned pl;
    int unsigned frame;
    int unsigned kind;
    int unsigned cells;
    bit bank;
    int signed rel;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [31:0] r;
    bit fresh;
    rpos_t other;

    item = '0;
    if (!flush && $urandom_range(0, 99) < cmd_pct) begin
      // Age, eviction or end of the flow: one part per direction, the retire with the second
      int unsigned op;
      op = $urandom_range(0, 3);
      item.op = (op < 2) ? ROP_AGE : ((op == 2) ? ROP_EVICT : ROP_END);
      item.ecell = cell_of(flow);
      item.flow_id = id_of(flow);
      item.desc.kind = KIND_CMD;
      item.desc.h2 = 32'(flow * 977);
      item.desc.pkt.ts = 64'(cycle);
      for (int part = 0; part < 2; part++) begin
        model_item(flow, (item.op == ROP_AGE) ? 4 : 2, part[0], 1'b0, part == 1, 1'b0, 32'(cycle),
                   0, 1'b0, '0, 0, 0, 1'b0, 0, 32'(cycle));
      end
      outstanding[flow]++;
      sent_items++;
      return 1'b1;
    end
    d = 1'($urandom_range(0, 1));
    kind = $urandom_range(0, 99);
    data = kind >= 10 && !flush;
    // One buffered direction only, so the order of the unit's own abandons is known
    if (test == "hold" && data) begin
      d = 1'b0;
    end
    if (flush) begin
      // An acknowledgment far ahead abandons every hole of the other direction
      d = mod_ranges[flow][0].size() != 0;
    end
    r   = mod_rcv[flow][d];
    len = $urandom_range(1, 1460);
    fin = data && $urandom_range(0, 99) < 3;
    if (test == "b2b" && $urandom_range(0, 1)) begin
      seq = r + 32'($urandom_range(1, 64));
    end else if (kind < 45) begin
      seq = r - 32'($urandom_range(0, 100));
    end else if (kind < 80) begin
      seq = r + 32'($urandom_range(1, 6000));
    end else begin
      seq = r - 32'(len) - 32'($urandom_range(0, 2000));
    end
    if ($urandom_range(0, 99) < 3) begin
      seq = r + 32'($urandom_range(WINDOW - 1000, WINDOW + 1000));
    end
    if (!data) begin
      len = 0;
    end
    if (flush) begin
      ack = mod_rcv[flow][!d] + 32'(WINDOW + 5000);
    end else if ($urandom_range(0, 99) < ack_pct) begin
      ack = mod_rcv[flow][!d] + 32'($urandom_range(1, 5000));
    end else begin
      ack = mod_rcv[flow][!d] - 32'($urandom_range(0, 500));
    end
    pl = $urandom_range(54, 90);
    bank = 1'($urandom_range(0, 1));
    cells = (pl + len + 4 + 63) / 64;

    if (data) begin
      rel = rel32(seq, eng_rcv[flow][d]);
      if (!eng_ooo[flow][d] && rel <= 0) begin
        // Settled by the engine: in order or all behind, the cover moves with the model
        if (covered[flow][d] != mod_off[flow][d]) begin
          $error("tb_reasm: flow %0d dir %0d in order at offset %0d, records reached %0d", flow, d,
                 mod_off[flow][d], covered[flow][d]);
          errors++;
        end
        if (rel + int'(len) > 0 || (fin && rel + int'(len) == 0)) begin
          mod_off[flow][d] += longint'(rel + int'(len)) + fin;
          mod_rcv[flow][d]  = seq + 32'(len) + fin;
          eng_rcv[flow][d]  = mod_rcv[flow][d];
          eng_wrap[flow][d] = mod_off[flow][d][47:32];
          covered[flow][d]  = mod_off[flow][d];
        end
        return 1'b0;
      end
      fresh = !eng_ooo[flow][d];
      eng_ooo[flow][d] = 1'b1;
      eng_sent[flow][d] = eng_sent[flow][d] + 1'b1;
    end else begin
      if (!eng_ooo[flow][!d]) begin
        return 1'b0;
      end
      fresh = 1'b0;
      eng_sent[flow][!d] = eng_sent[flow][!d] + 1'b1;
    end

    frame = take_frame();
    frame_flow[frame] = flow;
    frame_dir[frame] = d;
    frame_len[frame] = len;
    frame_pl[frame] = pl;
    frame_off[frame] = mod_off[flow][d] + longint'(rel32(seq, mod_rcv[flow][d]));

    item.op = ROP_SEGMENT;
    item.ecell = cell_of(flow);
    item.flow_id = id_of(flow);
    item.dir = d;
    item.rdir = d;
    item.fresh = no_fresh ? 1'b0 : fresh;
    item.desc.kind = KIND_PKT;
    item.desc.h2 = 32'(flow * 977);
    item.desc.key.proto = PROTO_TCP;
    item.desc.pkt.port = bank;
    item.desc.pkt.frame_len = FLEN_W'(pl + len + 4);
    item.desc.pkt.seq = seq;
    item.desc.pkt.ack = ack;
    item.desc.pkt.flags.ack = 1'b1;
    item.desc.pkt.flags.fin = fin;
    item.desc.pkt.pl_len = 16'(len);
    item.desc.pkt.pl_offset = FLEN_W'(pl);
    item.desc.pkt.store_cell = PS_CELL_W'(frame);
    item.desc.pkt.ts = 64'(cycle);
    item.rcv_nxt = eng_rcv[flow][d];
    item.wrap = eng_wrap[flow][d];
    item.isn = eng_isn[flow][d];
    other.rcv_nxt = eng_rcv[flow][!d];
    other.wrap = eng_wrap[flow][!d];
    other.isn = eng_isn[flow][!d];
    item.reverse = other;
    if (data) begin
      model_item(flow, 1, !d, 1'b0, 1'b0, 1'b0, seq, 0, 1'b0, ack, frame, pl, bank, cells,
                 32'(cycle));
      model_item(flow, 0, d, 1'b1, 1'b1, no_fresh ? 1'b0 : fresh, seq, len, fin, ack, frame, pl,
                 bank, cells, 32'(cycle));
    end else begin
      model_item(flow, 1, !d, 1'b1, 1'b1, 1'b0, seq, 0, 1'b0, ack, frame, pl, bank, cells,
                 32'(cycle));
    end
    outstanding[flow]++;
    sent_items++;
    return 1'b1;
  endfunction

  // Engine drivers
  int unsigned to_send;
  bit reset_now;

  always @(posedge clk) begin
    if (reset_now) begin
      rseg_valid <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (rseg_valid[engine] && !rseg_ready[engine]) begin
          continue;
        end
        rseg_valid[engine] <= 1'b0;
        if (flushing) begin
          rseg_t item;
          for (int flow = engine; flow < FLOWS; flow += NUM_ENGINES) begin
            if ((mod_ranges[flow][0].size() != 0 || mod_ranges[flow][1].size() != 0) && engine_item(
                    flow, 1'b1, item
                )) begin
              rseg[engine] <= item;
              rseg_valid[engine] <= 1'b1;
              break;
            end
          end
        end else if (to_send != 0 && !paused && $urandom_range(0, 99) < 80) begin
          rseg_t item;
          int unsigned flow;
          flow = engine + NUM_ENGINES * $urandom_range(0, active_flows / NUM_ENGINES - 1);
          if (test == "b2b") begin
            flow = engine;
          end
          if (engine < engines_used && !drain_busy[flow] && engine_item(flow, 1'b0, item)) begin
            rseg[engine] <= item;
            rseg_valid[engine] <= 1'b1;
            to_send--;
          end
        end
      end
    end
  end

  // Return items: compared with the model and applied as the engine applies them
  always @(posedge clk) begin
    rret_ready <= '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      rret_ready[engine] <= $urandom_range(0, 99) < ready_pct;
    end
  end

  function automatic void check_item(int unsigned engine, rret_t got);
    rret_t want;
    int unsigned flow;
    bit ok;
    if (exp_q[engine].size() == 0) begin
      $error("tb_reasm: engine %0d unexpected return item %s", engine, got.kind.name());
      errors++;
      return;
    end
    want = exp_q[engine].pop_front();
    flow = engine + NUM_ENGINES * int'(got.ecell);
    ok   = got.kind == want.kind && got.ecell == want.ecell && got.dir == want.dir;
    case (want.kind)
      RRET_OUTPUT: begin
        ok = ok && got.odesc.hdr.rtype == want.odesc.hdr.rtype &&
            got.odesc.hdr.offset == want.odesc.hdr.offset &&
            got.odesc.hdr.len == want.odesc.hdr.len &&
            got.odesc.hdr.flags.fin == want.odesc.hdr.flags.fin &&
            got.odesc.hdr.flow_id == id_of(flow) && got.odesc.hdr.dir == want.dir &&
            got.odesc.src == want.odesc.src && got.odesc.free_frame == want.odesc.free_frame &&
            got.odesc.h2_low == 16'(flow * 977);
        if (want.odesc.src == OSRC_STORE) begin
          ok = ok && got.odesc.store_cell == want.odesc.store_cell &&
              got.odesc.byte_offset == want.odesc.byte_offset;
        end
      end
      RRET_SUMMARY, RRET_HANDBACK: begin
        ok = ok && got.rcv_nxt == want.rcv_nxt && got.wrap == want.wrap &&
            got.processed == want.processed && got.fin == want.fin &&
            got.anomalies == want.anomalies &&
            got.rsum.range_count == want.rsum.range_count &&
            (want.rsum.range_count == 0 || got.rsum.hole_end == want.rsum.hole_end);
      end
      default: begin
        ok = ok && got.odesc.free_frame == want.odesc.free_frame &&
            got.odesc.store_cell == want.odesc.store_cell;
      end
    endcase
    if (!ok) begin
      $display("  ranges %0d/%0d hole_end %h/%h anomalies %b/%b fin %0d/%0d", got.rsum.range_count,
               want.rsum.range_count, got.rsum.hole_end, want.rsum.hole_end, got.anomalies,
               want.anomalies, got.fin, want.fin);
      $error(
          "tb_reasm: engine %0d cycle %0d got %s cell %0d dir %0d off %0d len %0d rcv %h wrap %0d proc %0d free %0d, want %s dir %0d off %0d len %0d rcv %h wrap %0d proc %0d free %0d",
          engine, cycle, got.kind.name(), got.ecell, got.dir, got.odesc.hdr.offset,
          got.odesc.hdr.len, got.rcv_nxt, got.wrap, got.processed, got.odesc.free_frame,
          want.kind.name(), want.dir, want.odesc.hdr.offset, want.odesc.hdr.len, want.rcv_nxt,
          want.wrap, want.processed, want.odesc.free_frame);
      errors++;
    end
  endfunction

  // Cover and byte check of one output record, independent of the predicted sequence
  function automatic void check_cover(int unsigned flow, odesc_t od);
    bit d;
    int unsigned frame;
    int unsigned skip;
    d = od.hdr.dir;
    if (od.hdr.offset != covered[flow][d]) begin
      $error("tb_reasm: flow %0d dir %0d record at offset %0d, stream covered to %0d", flow, d,
             od.hdr.offset, covered[flow][d]);
      errors++;
    end
    if (od.hdr.rtype == REC_DATA && od.src == OSRC_STORE) begin
      frame = od.store_cell;
      skip  = int'(od.byte_offset) - frame_pl[frame];
      if (!frame_busy[frame] || frame_flow[frame] != flow || frame_dir[frame] != d ||
          int'(od.byte_offset) < frame_pl[frame] || skip + od.hdr.len > frame_len[frame] ||
          frame_off[frame] + skip != od.hdr.offset) begin
        $error("tb_reasm: flow %0d dir %0d record of frame %0d does not hold stream bytes %0d+%0d",
               flow, d, frame, od.hdr.offset, od.hdr.len);
        errors++;
      end
    end
    covered[flow][d] = od.hdr.offset + od.hdr.len + od.hdr.flags.fin;
  endfunction

  function automatic void free_frame(int unsigned frame);
    if (!frame_busy[frame]) begin
      $error("tb_reasm: frame %0d freed twice", frame);
      errors++;
    end
    frame_busy[frame] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && (rseg_ready != '0 || rret_valid != '0 || drain_ready || drain_done_valid)) begin
      $error("tb_reasm: a port is active during reset");
      errors++;
    end
    if (rst_n && !reset_now) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (rret_valid[engine] && rret_ready[engine]) begin
          rret_t got;
          int unsigned flow;
          got  = rret[engine];
          flow = engine + NUM_ENGINES * int'(got.ecell);
          check_item(engine, got);
          last_progress = cycle;
          case (got.kind)
            RRET_OUTPUT: begin
              check_cover(flow, got.odesc);
              if (got.odesc.hdr.rtype == REC_GAP) begin
                gaps_seen++;
              end
              if (got.odesc.free_frame) begin
                free_frame(got.odesc.store_cell);
              end
            end
            RRET_SUMMARY: begin
              eng_rcv[flow][got.dir]  = got.rcv_nxt;
              eng_wrap[flow][got.dir] = got.wrap;
            end
            RRET_HANDBACK: begin
              if (got.processed == eng_sent[flow][got.dir]) begin
                eng_rcv[flow][got.dir]  = got.rcv_nxt;
                eng_wrap[flow][got.dir] = got.wrap;
                eng_ooo[flow][got.dir]  = 1'b0;
                eng_sent[flow][got.dir] = '0;
                handbacks_taken++;
              end else begin
                handbacks_refused++;
              end
            end
            default: begin
              if (got.odesc.free_frame) begin
                free_frame(got.odesc.store_cell);
              end
              outstanding[flow]--;
              returned++;
            end
          endcase
        end
      end
      gap_counts += cnt_inc[CNT_GAP_RECORDS];
      range_counts += cnt_inc[CNT_RANGE_DROP];
      quota_counts += cnt_inc[CNT_QUOTA_DROP];
      expired_counts += cnt_inc[CNT_HOLE_EXPIRED];
    end
  end

  // Drains of idle slots, some followed by a new flow in the slot

  task automatic drain_flow(int unsigned flow, bit new_flow);
    drain_busy[flow] = 1'b1;
    repeat (4) @(posedge clk);
    if (outstanding[flow] != 0 || rseg_valid[engine_of(
            flow
        )] || mod_ranges[flow][0].size() != 0 || mod_ranges[flow][1].size() != 0) begin
      drain_busy[flow] = 1'b0;
      return;
    end
    drain_slot  <= {ENGINE_W'(engine_of(flow)), cell_of(flow)};
    drain_valid <= 1'b1;
    do @(posedge clk); while (!drain_ready);
    drain_valid <= 1'b0;
    do @(posedge clk); while (!(drain_done_valid && drain_done_ready));
    if (drain_done_slot != {ENGINE_W'(engine_of(flow)), cell_of(flow)} || drain_done_lost) begin
      $error("tb_reasm: drain answer for slot %0d lost %0d", drain_done_slot, drain_done_lost);
      errors++;
    end
    mod_known[flow][0] = 1'b0;
    mod_known[flow][1] = 1'b0;
    if (new_flow) begin
      start_flow(flow, 1'b0);
    end
    drains++;
    drain_busy[flow] = 1'b0;
  endtask

  // Pause long enough for the hold limit: every buffer still held is abandoned whole by the unit
  task automatic hold_pause();
    paused = 1'b1;
    while (rseg_valid != '0 || exp_q[0].size() != 0 || exp_q[1].size() != 0 ||
           exp_q[2].size() != 0 || exp_q[3].size() != 0) begin
      @(posedge clk);
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      for (int d = 0; d < 2; d++) begin
        if (mod_ranges[flow][d].size() != 0) begin
          model_item(flow, 2, d[0], 1'b0, 1'b0, 1'b0, '0, 0, 1'b0, '0, 0, 0, 1'b0, 0, 32'(cycle));
          holds++;
        end
      end
    end
    repeat (2 * HOLD_LIMIT) @(posedge clk);
    paused = 1'b0;
  endtask

  // Reset in mid-traffic: the unit loses everything, and every flow starts again
  task automatic reset_mid_traffic();
    reset_now = 1'b1;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      exp_q[engine].delete();
      fresh_seen[engine] = 1'b0;
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      frame_busy[frame] = 1'b0;
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      outstanding[flow] = 0;
      start_flow(flow, 1'b0);
    end
    sent_items = returned;
    bufs_used = 0;
    held_cells[0] = 0;
    held_cells[1] = 0;
    resets++;
    // The engines offer again while the unit is still in reset, so its first cycle out of reset
    // can take an item
    reset_now = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("ready=%d", ready_pct));
    no_fresh = $test$plusargs("nofresh");
    void'($value$plusargs("acks=%d", ack_pct));
    void'($value$plusargs("hold=%d", hold_cells));
    void'($value$plusargs("cmds=%d", cmd_pct));
    cfg = '0;
    cfg.hole_timeout = 32'($urandom_range(100, 600));
    if (test == "quota") begin
      engines_used = 1;
      active_flows = FLOWS;
    end
    hold_cells_in  = 12'(hold_cells);
    hold_cycles_in = (test == "hold") ? 24'(HOLD_LIMIT) : '1;
    if (test == "hold") begin
      engines_used = 1;
      active_flows = NUM_ENGINES;
      ack_pct = 0;
      cmd_pct = 0;
    end
    held_cells[0] = 0;
    held_cells[1] = 0;
    void'($urandom(seed));
    reset_now = 1'b1;
    drain_valid = 1'b0;
    drain_slot = '0;
    drain_done_ready = 1'b1;
    to_send = 0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fresh_seen[engine] = 1'b0;
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      gen[flow] = GEN_W'(flow);
      outstanding[flow] = 0;
      drain_busy[flow] = 1'b0;
      start_flow(flow, test == "wrap");
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    reset_now = 1'b0;
    rst_n <= 1'b1;
    to_send = count;
    last_progress = cycle;

    fork
      begin
        while (to_send != 0) begin
          repeat ($urandom_range(50, 300)) @(posedge clk);
          if (test == "drain") begin
            drain_flow($urandom_range(0, FLOWS - 1), $urandom_range(0, 1));
          end else if (test == "hold") begin
            hold_pause();
          end else if (test == "reset" && $urandom_range(0, 3) == 0) begin
            reset_mid_traffic();
          end
        end
      end
      begin
        while (to_send != 0) begin
          @(posedge clk);
        end
        // Abandon what is still buffered, so every frame and retire comes back
        flushing = 1'b1;
        while (bufs_used != 0 && cycle - last_progress < WATCHDOG) begin
          @(posedge clk);
        end
        flushing = 1'b0;
        while (returned != sent_items) begin
          @(posedge clk);
          if (cycle - last_progress > WATCHDOG && (returned != sent_items)) begin
            $error("tb_reasm: no return item for %0d cycles, %0d of %0d retired", WATCHDOG,
                   returned, sent_items);
            errors++;
            break;
          end
        end
      end
    join

    repeat (20) @(posedge clk);
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (exp_q[engine].size() != 0) begin
        $error("tb_reasm: engine %0d still expects %0d return items", engine, exp_q[engine].size());
        errors++;
      end
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      for (int d = 0; d < 2; d++) begin
        if (covered[flow][d] != mod_off[flow][d]) begin
          $error("tb_reasm: flow %0d dir %0d covered to %0d, stream reached %0d", flow, d,
                 covered[flow][d], mod_off[flow][d]);
          errors++;
        end
      end
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      if (frame_busy[frame] && test != "reset") begin
        $error("tb_reasm: frame %0d never freed", frame);
        errors++;
        break;
      end
    end
    // A reset loses gaps that were made but not sent, and counts that were still owed
    if (test != "reset" && gap_counts != gaps_seen) begin
      $error("tb_reasm: %0d gap records, %0d counted", gaps_seen, gap_counts);
      errors++;
    end
    // At a reset the model has counted the drops of items that the unit never took
    if (test == "reset" ? (range_counts > range_drops || quota_counts > quota_drops) :
        (range_counts != range_drops || quota_counts != quota_drops)) begin
      $error("tb_reasm: drops %0d and %0d, counted %0d and %0d", range_drops, quota_drops,
             range_counts, quota_counts);
      errors++;
    end
    if (test != "reset" && expired_counts != expired) begin
      $error("tb_reasm: %0d holes expired, %0d counted", expired, expired_counts);
      errors++;
    end
    $display("tb_reasm: %s items %0d retired %0d gaps %0d inserts %0d releases %0d drops %0d %0d",
             test, sent_items, returned, gaps_seen, inserts, releases, range_drops, quota_drops);
    $display("tb_reasm: holes expired %0d, held buffers abandoned %0d", expired, holds);
    $display("tb_reasm: hand-backs %0d taken %0d refused, drains %0d, resets %0d", handbacks_taken,
             handbacks_refused, drains, resets);
    if (errors == 0 && sent_items > count / 4) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
