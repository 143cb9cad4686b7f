// Out-of-order path unit testbench: engine models, a reference model of every return item and an
// exact-cover check of each flow direction, with directed and random tests selected by +test=NAME
module tb_reasm;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned FLOWS = 160;
  localparam int unsigned FRAMES = PS_CELLS;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned WINDOW = mly_reasm_pkg::WINDOW;
  localparam int WIN = WINDOW;
  localparam int unsigned MAX_RANGES = mly_pkg::MAX_RANGES;
  localparam int unsigned OUTS = mly_reasm_pkg::OUTS;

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
  logic share_full;
  logic [8:0] held_entries;
  logic [10:0] held_cells;

  logic sb_rq_valid;
  logic sb_rq_ready;
  sb_req_t sb_rq;
  logic sb_rs_valid;
  sb_rsp_t sb_rs;
  logic evt_valid;
  logic evt_ready;
  event_t evt;

  cfg_t cfg;

  mly_reasm u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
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
      .o_rq_valid        (sb_rq_valid),
      .i_rq_ready        (sb_rq_ready),
      .o_rq              (sb_rq),
      .i_rs_valid        (sb_rs_valid),
      .i_rs              (sb_rs),
      .o_evt_valid       (evt_valid),
      .i_evt_ready       (evt_ready),
      .o_evt             (evt),
      .o_cnt_inc         (cnt_inc),
      .o_share_full      (share_full),
      .o_held_entries    (held_entries),
      .o_held_cells      (held_cells)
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
  bit verbose = 0;
  bit last_wins = 0;
  // Policy of the item being sent, drawn per segment with +mixwins
  bit mix_wins = 0;
  bit item_wins = 0;
  bit cmp_fail = 0;
  int want_conflicts = -1;

  // Scripted items of the directed tests: flow, direction, position from rcv_nxt and length of a
  // segment, or an eviction of the flow
  typedef struct {
    int unsigned flow;
    bit d;
    int rel;
    int unsigned len;
    bit evict;
  } directed_t;

  directed_t directed_q[$];
  bit directed_now = 0;
  directed_t directed_item;

  // Bytes of a directed segment that differ from the stream, from its start: [lo, hi)
  typedef struct {
    int unsigned lo;
    int unsigned hi;
  } tamper_t;

  tamper_t tamper_q[$];

  function automatic void push_directed(int unsigned flow, int rel, int unsigned len,
                                        int unsigned lo, int unsigned hi);
    directed_q.push_back('{flow: flow, d: 1'b0, rel: rel, len: len, evict: 1'b0});
    tamper_q.push_back('{lo: lo, hi: hi});
  endfunction

  // Engine view of each flow direction, as the flow record holds it
  logic [31:0] eng_isn[FLOWS][2];
  logic [31:0] eng_rcv[FLOWS][2];
  logic [15:0] eng_wrap[FLOWS][2];
  bit eng_ooo[FLOWS][2];
  logic [5:0] eng_sent[FLOWS][2];
  bit eng_rrec_valid[FLOWS];
  logic [BLOCK_W-1:0] eng_rrec_block[FLOWS];
  logic [GEN_W-1:0] gen[FLOWS];

  // Reference model: the true rcv_nxt, its stream offset, the buffered ranges and the resources
  typedef struct {
    logic [31:0] start;
    logic [31:0] stop;
    bit fin;
    longint unsigned ts;
    bit conflict;
  } mrange_t;

  logic [31:0] mod_rcv[FLOWS][2];
  longint unsigned mod_off[FLOWS][2];
  bit mod_known[FLOWS][2];
  logic [5:0] mod_proc[FLOWS][2];
  // The unit's count restarted without a fresh segment, after a lost record, so no hand-back
  bit mod_untracked[FLOWS][2];
  mrange_t mod_ranges[FLOWS][2][$];
  logic [31:0] mod_since[FLOWS][2];
  int unsigned expired = 0;
  int unsigned expired_counts = 0;
  int unsigned evicts = 0;
  int unsigned lone_fins = 0;
  int unsigned lone_fin_pct = 0;
  int unsigned no_retire_pct = 0;
  int unsigned evict_counts = 0;
  int unsigned bufs_used = 0;
  // Flows that have sent an item since their last drain
  bit live[FLOWS];
  int unsigned loads_lost = 0;
  bit fresh_seen[NUM_ENGINES];
  int unsigned quota_flow = 0;
  int unsigned refusals = 0;
  int unsigned cmp_delay = 0;
  int unsigned read_delay = 0;
  int unsigned share_entries = 64;
  int unsigned share_cells = 256;
  int unsigned parked_items = 0;
  int unsigned park_full_waits = 0;
  longint unsigned phase_done[2];
  longint unsigned gap_bytes[FLOWS];
  longint unsigned done_at[FLOWS];

  // Cover check: next stream offset that a record must start at
  longint unsigned covered[FLOWS][2];

  // Frames and the segments in them
  bit frame_busy[FRAMES];
  int unsigned frame_flow[FRAMES];
  bit frame_dir[FRAMES];
  int unsigned frame_len[FRAMES];
  int unsigned frame_pl[FRAMES];
  longint unsigned frame_off[FRAMES];
  int unsigned frame_gen[FRAMES];
  // Stream offsets [lo, hi) whose bytes the frame carries changed
  longint unsigned frame_tlo[FRAMES];
  longint unsigned frame_thi[FRAMES];
  // Frames whose retire comes once their copy into segment memory is answered
  bit async_retire[FRAMES];
  int unsigned next_frame = 0;

  // Expected return items per flow, and items each flow has outstanding
  rret_t exp_q[FLOWS][$];
  event_body_t exp_evt[FLOWS][$];
  int unsigned conflicts = 0;
  int unsigned conflict_counts = 0;
  int unsigned compares = 0;
  int unsigned events_seen = 0;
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
  int unsigned quota_settles = 0;
  int unsigned ooo_drop_counts = 0;
  int unsigned range_counts = 0;
  int unsigned quota_counts = 0;
  bit flushing = 0;
  longint unsigned last_progress = 0;
  bit drain_busy[FLOWS];
  int unsigned drains = 0;
  int unsigned resets = 0;
  int unsigned drains_buffered = 0;
  int unsigned drains_lost = 0;
  // The next item of the flow loads its record, and the run makes that load fail
  bit load_due[FLOWS];
  // Directions whose index block the load_lost test made unreadable, and flows whose last load
  // left no direction, so the item that loaded sends a summary without the record
  bit [1:0] index_fail[FLOWS];
  bit load_dropped[FLOWS];
  int unsigned load_fail_pct = 0;
  int unsigned blocks_lost = 0;
  int unsigned peak_buffered = 0;
  bit paused = 1'b0;
  int unsigned live_limit = FLOWS;
  int unsigned live_count = 0;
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
    eng_rrec_valid[flow] = 1'b0;
    eng_rrec_block[flow] = '0;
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
      mod_untracked[flow][d] = 1'b0;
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

  // Stream bytes: a function of the flow, its generation, the direction and the offset
  function automatic byte unsigned stream_byte(int unsigned flow, int unsigned flow_gen, bit d,
                                               longint unsigned offset);
    longint unsigned x;
    x = offset * 64'h9e37_79b9_7f4a_7c15 + 64'(flow) * 64'hc2b2_ae3d_27d4_eb4f +
        64'(flow_gen) * 64'h1656_67b1_9e37_79f9 + 64'(d) * 64'h27d4_eb2f_1656_67c5;
    return x[43:36];
  endfunction

  // Delivered bytes that differ from the stream, put there by segments that carried other bytes
  byte unsigned content_diff[string];

  function automatic string byte_key(int unsigned flow, bit d, longint unsigned offset);
    return $sformatf("%0d.%0d.%0d.%0d", flow, gen[flow], d, offset);
  endfunction

  function automatic byte unsigned content_byte(int unsigned flow, bit d, longint unsigned offset);
    string key;
    key = byte_key(flow, d, offset);
    return content_diff.exists(key) ? content_diff[key] : stream_byte(flow, gen[flow], d, offset);
  endfunction

  function automatic void set_content(int unsigned flow, bit d, longint unsigned offset,
                                      byte unsigned value);
    string key;
    key = byte_key(flow, d, offset);
    if (value == stream_byte(flow, gen[flow], d, offset)) begin
      content_diff.delete(key);
    end else begin
      content_diff[key] = value;
    end
  endfunction

  function automatic byte unsigned frame_byte(int unsigned frame, longint unsigned offset);
    byte unsigned value;
    value = stream_byte(frame_flow[frame], frame_gen[frame], frame_dir[frame], offset);
    return (offset >= frame_tlo[frame] && offset < frame_thi[frame]) ? value ^ 8'h5a : value;
  endfunction

  // Timestamp of the item being modelled, and whether it has predicted a record yet. The first
  // record of each item carries the release start.
  longint unsigned model_ts;
  bit model_first = 1'b0;

  // A gap, then a run of bytes: from the frame, or from segment memory cut at slice ends
  function automatic void expect_gap(int unsigned flow, bit dir, longint unsigned offset,
                                     int unsigned gap);
    rret_t item;
    item = exp_item(RRET_OUTPUT, flow, dir);
    item.release_start = model_first;
    model_first = 1'b0;
    item.odesc.hdr.rtype = REC_GAP;
    item.odesc.hdr.offset = offset - gap;
    item.odesc.hdr.len = gap;
    item.odesc.hdr.ts = model_ts;
    exp_q[flow].push_back(item);
  endfunction

  function automatic void expect_run(int unsigned flow, bit dir, longint unsigned offset,
                                     int unsigned len, bit fin, bit segment, int unsigned frame,
                                     int unsigned byte_offset, bit frees, longint unsigned ts,
                                     bit conflict);
    rret_t item;
    item = exp_item(RRET_OUTPUT, flow, dir);
    item.release_start = model_first;
    model_first = 1'b0;
    item.odesc.hdr.rtype = REC_DATA;
    item.odesc.hdr.ts = ts;
    item.odesc.hdr.offset = offset;
    item.odesc.hdr.len = len;
    item.odesc.hdr.flags.fin = fin;
    item.odesc.hdr.flags.conflict = conflict;
    if (segment) begin
      item.odesc.src = OSRC_SEGMENT;
    end else if (len != 0) begin
      item.odesc.src = OSRC_STORE;
      item.odesc.store_cell = PS_CELL_W'(frame);
      item.odesc.byte_offset = FLEN_W'(byte_offset);
      item.odesc.free_frame = frees;
    end
    exp_q[flow].push_back(item);
  endfunction

  // Slices of the stream that hold a buffered byte of a direction
  function automatic void held_slices(int unsigned flow, bit d, ref bit slices[longint]);
    slices.delete();
    for (int i = 0; i < mod_ranges[flow][d].size(); i++) begin
      longint unsigned first;
      longint unsigned last;
      first = (mod_off[flow][d] + 64'(32'(mod_ranges[flow][d][i].start - mod_rcv[flow][d]))) >> 8;
      last  = (mod_off[flow][d] + 64'(32'(mod_ranges[flow][d][i].stop - mod_rcv[flow][d])) - 1) >> 8;
      for (longint unsigned x = first; x <= last; x++) begin
        slices[x] = 1'b1;
      end
    end
  endfunction

  // Blocks the flow holds with its reassembly record and index blocks
  function automatic int unsigned flow_blocks(int unsigned flow);
    bit slices[longint];
    int unsigned blocks;
    blocks = 0;
    for (int d = 0; d < 2; d++) begin
      held_slices(flow, d[0], slices);
      blocks += slices.size() + (mod_ranges[flow][d].size() != 0);
    end
    return blocks == 0 ? 0 : blocks + 1;
  endfunction

  // The first item after a drain loads the flow's record, and the run may make that load fail. A
  // failed record read loses both directions, and the blocks that only the record named stay
  // allocated while the record itself is freed. A failed index read loses its direction, and only
  // that direction's data blocks stay allocated. A load that leaves no direction frees the record.
  function automatic void apply_load(int unsigned flow);
    bit [1:0] lose;
    bit slices[longint];
    if (!load_due[flow]) begin
      return;
    end
    load_due[flow] = 1'b0;
    lose = '0;
    if (sb_unreadable.exists(eng_rrec_block[flow]) ||
        (load_fail_pct != 0 && $urandom_range(0, 99) < load_fail_pct)) begin
      blocks_lost += flow_blocks(flow) - 1;
      loads_lost++;
      sb_unreadable[eng_rrec_block[flow]] = 1'b1;
      lose = 2'b11;
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (index_fail[flow][d] && mod_ranges[flow][d].size() != 0) begin
          held_slices(flow, d[0], slices);
          blocks_lost += slices.size();
          loads_lost++;
          lose[d] = 1'b1;
        end
      end
    end
    index_fail[flow] = '0;
    for (int d = 0; d < 2; d++) begin
      if (lose[d]) begin
        if (mod_ranges[flow][d].size() != 0) begin
          bufs_used--;
        end
        mod_ranges[flow][d].delete();
        mod_known[flow][d] = 1'b0;
      end
    end
    load_dropped[flow] = lose != '0 && mod_ranges[flow][0].size() == 0 &&
        mod_ranges[flow][1].size() == 0;
  endfunction

  function automatic void mark_live(int unsigned flow);
    if (!live[flow]) begin
      live[flow] = 1'b1;
      live_count++;
    end
  endfunction

  // Reference decision of one item: a data segment, an acknowledgment (counted as a pure ACK or
  // not, as the part that goes ahead of a data segment) or an abandon of every hole
  function automatic void model_item(int unsigned flow, int unsigned kind, bit cdir, bit counted,
                                     bit retire, bit fresh, logic [31:0] seq, int unsigned len,
                                     bit fin, logic [31:0] ack, int unsigned frame, int unsigned pl,
                                     logic [31:0] now);
    bit known;
    logic [5:0] proc;
    logic [31:0] r;
    longint unsigned off;
    int unsigned n;
    int unsigned st[MAX_RANGES];
    int unsigned sp[MAX_RANGES];
    bit fin_t[MAX_RANGES];
    int unsigned en[MAX_RANGES];
    bit touch[MAX_RANGES];
    bit rel[MAX_RANGES];
    int signed s;
    int signed e;
    int unsigned a;
    int unsigned b;
    int unsigned skip;
    int unsigned limit;
    bit fin_ok;
    bit window_drop;
    bit piece;
    bit can_insert;
    bit gap_through;
    bit lead;
    bit above;
    bit covering;
    int unsigned tc;
    int unsigned lo;
    int unsigned hi;
    bit last_fin;
    int unsigned last_stop;
    bit merged_fin;
    int unsigned released;
    int unsigned advance;
    bit adv_fin;
    bit commit;
    bit new_bytes;
    bit range_drop;
    bit quota_drop;
    bit quota_settle;
    bit refused;
    bit any_gap;
    bit frame_used;
    int unsigned prev;
    longint unsigned ackc;
    int signed ack_rel;
    rret_t item;
    int unsigned new_n;
    bit compared;
    bit differ;
    bit event_now;
    bit union_conflict;
    int unsigned diff_first;
    int unsigned diff_last;

    known = kind == 0 || mod_known[flow][cdir];
    model_first = 1'b1;
    model_ts = longint'(now);
    if (fresh) begin
      mod_untracked[flow][cdir] = 1'b0;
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
      if (known) begin
        mod_untracked[flow][cdir] = 1'b1;
      end
    end
    if (!known) begin
      // The item whose load left no direction tells the engine that the record is gone. The
      // acknowledgment part of a data segment leaves it to the data part behind it.
      if (kind != 1 || counted) begin
        if (load_dropped[flow]) begin
          item = exp_item(RRET_SUMMARY, flow, cdir);
          item.rcv_nxt = mod_rcv[flow][cdir];
          item.wrap = mod_off[flow][cdir][47:32];
          item.processed = proc;
          exp_q[flow].push_back(item);
        end
        load_dropped[flow] = 1'b0;
      end
      if (retire) begin
        item = exp_item(RRET_RETIRE, flow, cdir);
        item.odesc.free_frame = counted;
        item.odesc.store_cell = PS_CELL_W'(frame);
        exp_q[flow].push_back(item);
      end
      return;
    end

    load_dropped[flow] = 1'b0;
    r = mod_rcv[flow][cdir];
    off = mod_off[flow][cdir];
    n = mod_ranges[flow][cdir].size();
    for (int i = 0; i < MAX_RANGES; i++) begin
      st[i] = (i < n) ? mod_ranges[flow][cdir][i].start - r : 0;
      sp[i] = (i < n) ? mod_ranges[flow][cdir][i].stop - r : 0;
      rel[i] = 1'b0;
      touch[i] = 1'b0;
    end
    lead = 1'b0;
    above = 1'b0;
    commit = 1'b0;
    new_bytes = 1'b0;
    range_drop = 1'b0;
    quota_drop = 1'b0;
    quota_settle = 1'b0;
    refused = 1'b0;
    window_drop = 1'b0;
    merged_fin = 1'b0;
    frame_used = 1'b0;
    any_gap = 1'b0;
    a = 0;
    b = 0;
    skip = 0;
    tc = 0;
    lo = 0;
    hi = 0;
    advance = 0;
    adv_fin = 1'b0;
    compared = 1'b0;
    differ = 1'b0;
    event_now = 1'b0;
    union_conflict = 1'b0;
    diff_first = 0;
    diff_last = 0;

    if (kind == 0) begin
      s = rel32(seq, r);
      e = s + int'(len);
      a = (s < 0) ? 0 : ((s > WIN) ? WIN : s);
      b = (e < 0) ? 0 : ((e > WIN) ? WIN : e);
      skip = (s < 0) ? -s : 0;
      fin_ok = fin && e >= 0 && e <= WIN;
      limit = WINDOW - int'(off % 256);
      window_drop = s > 0 && e > int'(limit);
      piece = a < b;
      // Every direction has its slot, so a segment above rcv_nxt never finds the unit without room
      can_insert = 1'b1;
      gap_through = n == 0 && !can_insert;
      lead = (piece && (a == 0 || gap_through)) || (fin_ok && a == 0 && b == 0);
      above = piece && !lead;
      lo = a;
      hi = b;
      last_fin = 1'b0;
      last_stop = 0;
      covering = 1'b0;
      for (int i = 0; i < n; i++) begin
        touch[i] = st[i] <= b && sp[i] >= a;
        covering = covering || (st[i] <= a && sp[i] >= b);
        if (touch[i]) begin
          tc++;
          if (st[i] < lo) lo = st[i];
          if (sp[i] > hi) hi = sp[i];
          last_fin  = mod_ranges[flow][cdir][i].fin;
          last_stop = sp[i];
        end
      end
      merged_fin = (fin_ok && b == hi) || (tc != 0 && last_fin && last_stop == hi);
      new_bytes = above && !covering;
      // At its quota a flow drops data from its lowest hole on, before any other decision
      quota_settle = len != 0 && n != 0 && quota_flow != 0 && flow_blocks(flow) >= quota_flow &&
          rel32(seq, mod_ranges[flow][cdir][0].start) >= 0;
      if (quota_settle) begin
        lead = 1'b0;
        above = 1'b0;
        new_bytes = 1'b0;
        quota_drop = 1'b1;
      end
      // A FIN alone above rcv_nxt stays with the range that ends at it
      if (fin_ok && !piece && a > 0) begin
        for (int i = 0; i < n; i++) begin
          if (sp[i] == a) begin
            mod_ranges[flow][cdir][i].fin = 1'b1;
            lone_fins++;
          end
        end
      end

      if (above) begin
        if (window_drop || !can_insert) begin
          quota_drop = 1'b1;
        end else if (tc == 0 && n == MAX_RANGES) begin
          range_drop = 1'b1;
        end else begin
          // Every slice of the new bytes without a block needs one, asked for against the quota
          bit slices[longint];
          bit other[longint];
          int unsigned need;
          int unsigned held_base;
          need = 0;
          if (new_bytes) begin
            held_slices(flow, cdir, slices);
            for (longint unsigned x = (off + a) >> 8; x <= (off + b - 1) >> 8; x++) begin
              need += !slices.exists(x);
            end
          end
          held_slices(flow, !cdir, other);
          held_base = slices.size() + other.size() + (mod_ranges[flow][!cdir].size() != 0) + 2;
          refused = need != 0 && quota_flow != 0 && held_base + need - 1 >= quota_flow;
          quota_drop = refused;
          commit = !refused;
          refusals += refused;
        end
      end

      // Bytes that overlap buffered ranges are compared once, whatever becomes of the segment. A
      // segment that is kept sends the event, and its bytes go in by the policy. With every
      // compare read failing nothing is found.
      for (int i = 0; i < n; i++) begin
        compared = compared || (st[i] < b && sp[i] > a);
      end
      compared = compared && !window_drop && !quota_settle;
      if (compared) begin
        compares++;
        for (int x = a; x < b; x++) begin
          bit held;
          held = 1'b0;
          for (int i = 0; i < n; i++) begin
            held = held || (st[i] <= x && x < sp[i]);
          end
          if (held && content_byte(flow, cdir, off + x) != frame_byte(frame, off + x)) begin
            if (!differ) diff_first = x;
            diff_last = x;
            differ = 1'b1;
          end
        end
        differ = differ && !cmp_fail;
      end
      event_now = differ && (lead || commit);
      union_conflict = event_now;
      for (int i = 0; i < n; i++) begin
        union_conflict = union_conflict || (touch[i] && mod_ranges[flow][cdir][i].conflict);
      end
      if (lead || commit) begin
        for (int x = a; x < b; x++) begin
          bit held;
          held = 1'b0;
          for (int i = 0; i < n; i++) begin
            held = held || (st[i] <= x && x < sp[i]);
          end
          if (!held || item_wins) begin
            set_content(flow, cdir, off + x, frame_byte(frame, off + x));
          end
        end
      end
      if (event_now) begin
        event_body_t body;
        body = '0;
        body.etype = EVT_CONFLICT;
        body.dir = cdir;
        body.flow_id = id_of(flow);
        body.offset = off + 64'(diff_first);
        body.len = diff_last - diff_first + 1;
        exp_evt[flow].push_back(body);
        conflicts++;
      end
    end else if (kind == 4) begin
      // Age check: the lowest hole goes when it has waited past the timeout
      logic [31:0] wait_time;
      wait_time = seq - mod_since[flow][cdir];
      ackc = (n > 0 && !wait_time[31] && wait_time > cfg.hole_timeout) ? 1 : 0;
    end else begin
      ack_rel = rel32(ack, r);
      ackc = (kind == 2) ? WINDOW + 1 : ((ack_rel < 0) ? 0 : ((ack_rel > WIN) ? WINDOW + 1 :
                                                                 ack_rel));
    end

    // Records of a lead: the frame fills the holes up to each range it reaches, and the ranges come
    // from their blocks
    if (lead) begin
      int unsigned last_frame;
      int unsigned tail_start;
      bit tail;
      last_frame = OUTS;
      prev = 0;
      tail_start = a;
      for (int i = 0; i < n; i++) begin
        if (touch[i]) begin
          if (st[i] > prev) last_frame = 2 * i;
          prev = sp[i];
          tail_start = sp[i];
        end
      end
      tail = tc == 0 || b > tail_start;
      if (tail && b > tail_start) last_frame = OUTS - 1;
      frame_used = last_frame != OUTS;
      if (gap_through && a != 0) begin
        expect_gap(flow, cdir, off + a, a);
        any_gap = 1'b1;
      end
      prev = 0;
      for (int i = 0; i < n; i++) begin
        if (touch[i]) begin
          if (st[i] > prev) begin
            expect_run(flow, cdir, off + prev, st[i] - prev, 1'b0, 1'b0, frame, pl + skip + prev - a,
                       last_frame == 2 * i, model_ts, union_conflict);
          end
          expect_run(flow, cdir, off + st[i], sp[i] - st[i], !tail && i + 1 == int'(tc) &&
                     merged_fin, 1'b1, 0, 0, 1'b0, mod_ranges[flow][cdir][i].ts, union_conflict);
          rel[i] = 1'b1;
          prev = sp[i];
        end
      end
      // A FIN alone makes no record
      if (tail && b > tail_start) begin
        expect_run(flow, cdir, off + tail_start, (b > tail_start) ? b - tail_start : 0, merged_fin,
                   1'b0, frame, pl + skip + tail_start - a, last_frame == OUTS - 1, model_ts,
                   union_conflict);
      end
      advance = hi + merged_fin;
      adv_fin = merged_fin;
    end else if (kind != 0) begin
      for (int i = 0; i < n; i++) begin
        fin_t[i] = mod_ranges[flow][cdir][i].fin && !(i + 1 < n && st[i+1] == sp[i]);
        en[i] = sp[i] + fin_t[i];
      end
      // An acknowledgment abandons a hole once it reaches the hole's end, and one inside the lowest
      // hole left gives up the bytes below it only
      if (n > 0) begin
        rel[0] = ackc > 0 && (kind != 1 || ackc >= st[0]);
      end
      for (int i = 1; i < n; i++) begin
        rel[i] = rel[i-1] && (st[i] == en[i-1] || (kind == 1 ? ackc >= st[i] : ackc > sp[i-1]));
      end
      if (kind == 4 && rel[0]) begin
        expired++;
      end
      prev = 0;
      for (int i = 0; i < n; i++) begin
        if (rel[i]) begin
          if (st[i] != prev) begin
            expect_gap(flow, cdir, off + st[i], st[i] - prev);
            any_gap = 1'b1;
          end
          expect_run(flow, cdir, off + st[i], sp[i] - st[i], fin_t[i], 1'b1, 0, 0, 1'b0,
                     mod_ranges[flow][cdir][i].ts, mod_ranges[flow][cdir][i].conflict);
          advance = en[i];
          adv_fin = fin_t[i];
        end
        prev = en[i];
      end
      if (kind == 1) begin
        int unsigned k;
        int unsigned low;
        k = 0;
        while (k < n && rel[k]) k++;
        low = (k > 0) ? en[k-1] : 0;
        if (k < n && ackc > low && ackc < st[k]) begin
          expect_gap(flow, cdir, off + ackc, int'(ackc) - low);
          any_gap = 1'b1;
          advance = int'(ackc);
          adv_fin = 1'b0;
        end
      end
    end

    // New ranges: the released ones leave, a merged segment joins the ranges it reaches
    released = 0;
    for (int i = 0; i < n; i++) begin
      released += rel[i];
    end
    for (int i = 0; i < released; i++) begin
      void'(mod_ranges[flow][cdir].pop_front());
      releases++;
    end
    if (commit) begin
      mrange_t merged;
      int unsigned at;
      merged.start = r + lo;
      merged.stop = r + hi;
      merged.fin = merged_fin;
      merged.conflict = union_conflict;
      at = 0;
      for (int i = 0; i < n; i++) begin
        at += (sp[i] < a);
      end
      // A merged range keeps the timestamp of the lowest range it reaches
      merged.ts = (tc != 0) ? mod_ranges[flow][cdir][at].ts : model_ts;
      for (int i = 0; i < int'(tc); i++) begin
        mod_ranges[flow][cdir].delete(at);
      end
      // A kept FIN replaces the one buffered before
      for (int i = 0; i < mod_ranges[flow][cdir].size(); i++) begin
        if (fin_ok) begin
          mod_ranges[flow][cdir][i].fin = 1'b0;
        end
      end
      mod_ranges[flow][cdir].insert(at, merged);
      inserts++;
      if (n == 0) begin
        mod_since[flow][cdir] = now;
        bufs_used++;
      end
    end
    if (kind == 4 && released != 0) begin
      mod_since[flow][cdir] = now;
    end
    new_n = mod_ranges[flow][cdir].size();
    if (verbose) begin
      $display("[%0d] model flow %0d dir %0d kind %0d piece %0d-%0d n %0d->%0d lead %0d commit %0d drops %0d%0d%0d adv %0d",
               cycle, flow, cdir, kind, a, b, n, new_n, lead, commit, range_drop, quota_drop,
               refused, advance);
    end
    if (n != 0 && new_n == 0) begin
      bufs_used--;
    end
    range_drops += range_drop;
    quota_drops += quota_drop;
    quota_settles += quota_settle;
    if (bufs_used > peak_buffered) begin
      peak_buffered = bufs_used;
    end

    mod_rcv[flow][cdir] = r + advance;
    mod_off[flow][cdir] += advance;
    mod_known[flow][cdir] = 1'b1;
    mod_proc[flow][cdir]  = proc;

    // Status items and retires
    if (counted || advance != 0 || commit) begin
      int unsigned blocks;
      blocks = flow_blocks(flow);
      if (verbose) begin
        $display("[%0d] model flow %0d blocks %0d off %h ranges %0d/%0d", cycle, flow, blocks,
                 mod_off[flow][cdir], mod_ranges[flow][0].size(), mod_ranges[flow][1].size());
        foreach (mod_ranges[flow][cdir][i])
          $display("    range %h-%h rcv %h", mod_ranges[flow][cdir][i].start,
                   mod_ranges[flow][cdir][i].stop, mod_rcv[flow][cdir]);
      end
      item = exp_item(RRET_SUMMARY, flow, cdir);
      item.rcv_nxt = mod_rcv[flow][cdir];
      item.wrap = mod_off[flow][cdir][47:32];
      item.processed = proc;
      item.rsum.range_count = 4'(new_n);
      item.rsum.hole_end = (new_n != 0) ? mod_ranges[flow][cdir][0].start[HOLE_END_W-1:0] : '0;
      item.rsum.blocks = 12'(blocks);
      item.rsum.at_quota = quota_flow != 0 && blocks >= quota_flow;
      item.rrec_valid = blocks != 0;
      item.fin = adv_fin;
      item.anomalies[ANOM_GAP] = any_gap;
      item.anomalies[ANOM_QUOTA] = quota_drop;
      item.anomalies[ANOM_CONFLICT] = event_now;
      exp_q[flow].push_back(item);
      fresh_seen[engine_of(flow)] = fresh_seen[engine_of(flow)] || fresh;
      if (new_n == 0 && fresh_seen[engine_of(flow)] && !mod_untracked[flow][cdir]) begin
        item.kind = RRET_HANDBACK;
        exp_q[flow].push_back(item);
      end
    end
    // A segment copied into blocks retires when its copy is answered, at an order of its own
    if (retire && commit && (new_bytes || item_wins)) begin
      async_retire[frame] = 1'b1;
    end else if (retire) begin
      item = exp_item(RRET_RETIRE, flow, cdir);
      item.odesc.free_frame = counted && !frame_used;
      item.odesc.store_cell = PS_CELL_W'(frame);
      exp_q[flow].push_back(item);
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
    int signed rel;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [31:0] r;
    bit fresh;
    rpos_t other;

    item = '0;
    item_wins = last_wins;
    if ((!flush && !directed_now && $urandom_range(0, 99) < cmd_pct) ||
        (directed_now && directed_item.evict)) begin
      // Age, eviction or end of the flow: one part per direction, the retire with the second
      int unsigned op;
      op = directed_now ? 2 : $urandom_range(0, 3);
      item.op = (op < 2) ? ROP_AGE : ((op == 2) ? ROP_EVICT : ROP_END);
      apply_load(flow);
      // An eviction counts when either direction holds data as the unit takes it
      if (item.op == ROP_EVICT &&
          (mod_ranges[flow][0].size() != 0 || mod_ranges[flow][1].size() != 0)) begin
        evicts++;
      end
      item.ecell = cell_of(flow);
      item.flow_id = id_of(flow);
      item.rrec_valid = eng_rrec_valid[flow];
      item.rrec_block = eng_rrec_block[flow];
      item.desc.key.addr_lo = 128'(flow);
      item.desc.key.addr_hi = 128'(flow + 1000);
      mark_live(flow);
      // A command names direction 0 as its own, with the positions of the flow record
      item.rcv_nxt = eng_rcv[flow][0];
      item.wrap = eng_wrap[flow][0];
      item.isn = eng_isn[flow][0];
      item.reverse = '{rcv_nxt: eng_rcv[flow][1], wrap: eng_wrap[flow][1], isn: eng_isn[flow][1]};
      item.desc.kind = KIND_CMD;
      item.desc.h2 = 32'(flow * 977);
      item.desc.pkt.ts = 64'(cycle);
      // An end whose dispatch a later item retires gets no retire of its own
      item.no_retire = item.op == ROP_END && no_retire_pct != 0 &&
          $urandom_range(0, 99) < no_retire_pct;
      for (int part = 0; part < 2; part++) begin
        model_item(flow, (item.op == ROP_AGE) ? 4 : 2, part[0], 1'b0, part == 1 && !item.no_retire,
                   1'b0, 32'(cycle), 0, 1'b0, '0, 0, 0, 32'(cycle));
      end
      if (!item.no_retire) begin
        outstanding[flow]++;
        sent_items++;
      end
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
    // A FIN alone, mostly at the end of a buffered range
    if (data && lone_fin_pct != 0 && $urandom_range(0, 99) < lone_fin_pct) begin
      len = 0;
      fin = 1'b1;
      seq = r + 32'($urandom_range(1, 3000));
      if (mod_ranges[flow][d].size() != 0 && $urandom_range(0, 3) != 0) begin
        seq = mod_ranges[flow][d][$urandom_range(0, mod_ranges[flow][d].size() - 1)].stop;
      end
    end
    if (flush) begin
      ack = mod_rcv[flow][!d] + 32'(WINDOW + 5000);
    end else if ($urandom_range(0, 99) < ack_pct) begin
      ack = mod_rcv[flow][!d] + 32'($urandom_range(1, 5000));
    end else begin
      ack = mod_rcv[flow][!d] - 32'($urandom_range(0, 500));
    end
    // A directed item without length is a pure acknowledgment of the other direction, rel bytes
    // past its rcv_nxt
    if (directed_now) begin
      d = directed_item.d;
      data = directed_item.len != 0;
      fin = 1'b0;
      len = directed_item.len;
      seq = mod_rcv[flow][d] + 32'(directed_item.rel);
      ack = data ? mod_rcv[flow][!d] - 32'd1 : mod_rcv[flow][!d] + 32'(directed_item.rel);
    end
    pl = $urandom_range(54, 90);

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
    frame_gen[frame] = gen[flow];
    frame_tlo[frame] = 0;
    frame_thi[frame] = 0;
    if (directed_now && tamper_q.size() != 0) begin
      tamper_t tamper;
      tamper = tamper_q.pop_front();
      frame_tlo[frame] = frame_off[frame] + 64'(tamper.lo);
      frame_thi[frame] = frame_off[frame] + 64'(tamper.hi);
    end

    item.op = ROP_SEGMENT;
    item.ecell = cell_of(flow);
    item.flow_id = id_of(flow);
    item.rrec_valid = eng_rrec_valid[flow];
    item.rrec_block = eng_rrec_block[flow];
    mark_live(flow);
    item.dir = d;
    item.rdir = d;
    item.desc.dir = d;
    item.desc.key.addr_lo = 128'(flow);
    item.desc.key.addr_hi = 128'(flow + 1000);
    if (mix_wins) item_wins = 1'($urandom_range(0, 1));
    item.desc.pkt.mode.overlap_last_wins = item_wins;
    item.fresh = no_fresh ? 1'b0 : fresh;
    item.desc.kind = KIND_PKT;
    item.desc.h2 = 32'(flow * 977);
    item.desc.key.proto = PROTO_TCP;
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
    apply_load(flow);
    if (data) begin
      model_item(flow, 1, !d, 1'b0, 1'b0, 1'b0, seq, 0, 1'b0, ack, frame, pl, 32'(cycle));
      model_item(flow, 0, d, 1'b1, 1'b1, no_fresh ? 1'b0 : fresh, seq, len, fin, ack, frame, pl,
                 32'(cycle));
    end else begin
      model_item(flow, 1, !d, 1'b1, 1'b1, 1'b0, seq, 0, 1'b0, ack, frame, pl, 32'(cycle));
    end
    outstanding[flow]++;
    sent_items++;
    return 1'b1;
  endfunction

  // Engine drivers. The engines drop data for the unit while its share is used up, so the random
  // traffic holds back meanwhile.
  int unsigned to_send;
  bit reset_now;

  // The model counts buffers and held cells in the order segments are sent, but a segment parked
  // for its overlap compare lets later ones overtake it, so the run that exhausts them offers
  // nothing while an item is in the pipeline or parked
  logic quota_wait;

  assign quota_wait = test == "quota" &&
      ((rseg_valid & rseg_ready) != '0 || u_dut.valid_r != '0 || u_dut.cmp_jobs != '0);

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
            if ((mod_ranges[flow][0].size() != 0 || mod_ranges[flow][1].size() != 0) &&
                !drain_busy[flow] && (live[flow] || live_count < live_limit) &&
                engine_item(flow, 1'b1, item)) begin
              rseg[engine] <= item;
              rseg_valid[engine] <= 1'b1;
              break;
            end
          end
        end else if (directed_q.size() != 0 && engine == int'(engine_of(directed_q[0].flow))) begin
          rseg_t item;
          directed_item = directed_q.pop_front();
          directed_now = 1'b1;
          if (engine_item(directed_item.flow, 1'b0, item)) begin
            rseg[engine] <= item;
            rseg_valid[engine] <= 1'b1;
          end
          directed_now = 1'b0;
        end else if (to_send != 0 && !paused && !quota_wait && !share_full &&
                     $urandom_range(0, 99) < 80) begin
          rseg_t item;
          int unsigned flow;
          flow = engine + NUM_ENGINES * $urandom_range(0, active_flows / NUM_ENGINES - 1);
          if (test == "b2b") begin
            flow = engine;
          end
          if (engine < engines_used && !drain_busy[flow] &&
              (live[flow] || live_count < live_limit) && engine_item(flow, 1'b0, item)) begin
            rseg[engine] <= item;
            rseg_valid[engine] <= 1'b1;
            to_send--;
          end
        end
      end
    end
  end

  // Segment-memory model: a pool of blocks with the flow quota, block contents applied when a write
  // is answered, and answers that come late, in order per kind and in random order across kinds
  typedef struct {
    sb_rsp_t rsp;
    longint unsigned due;
    int unsigned block;
    int unsigned frame;
    int unsigned offset;
    int unsigned len;
    int unsigned byte_offset;
    int unsigned writes_before;
    bit meta;
    int unsigned line;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
  } sb_answer_t;

  localparam int unsigned SB_BLOCKS = 4096;
  int unsigned sb_pool[$];
  bit sb_taken[int unsigned];
  bit sb_handed[int unsigned];
  bit sb_read_last[int unsigned];
  // Blocks that took copies of segment bytes, and blocks written as a record or an index
  bit sb_data_block[int unsigned];
  bit sb_meta_block[int unsigned];
  int unsigned sb_meta_writes = 0;
  int unsigned sb_record_allocs = 0;
  // Blocks ever granted as a reassembly record, and those held as one now
  bit sb_record_of[int unsigned];
  bit sb_record_now[int unsigned];
  // Frees that left the prefix counters alone
  bit sb_kept_charge[int unsigned];
  // Block bytes by block * 256 + position
  byte unsigned sb_mem[longint unsigned];
  sb_answer_t sb_alloc_q[$];
  sb_answer_t sb_write_q[$];
  sb_answer_t sb_cmp_q[$];
  // Lines of record and index blocks as written, by block * 4 + line, and reads not answered yet
  logic [DATA_W-1:0] sb_line[longint unsigned];
  sb_answer_t sb_read_q[$];
  int unsigned sb_reads = 0;
  // Writes of every kind asked for and answered, which a read waits for
  int unsigned sb_all_writes = 0;
  int unsigned sb_all_done = 0;
  int unsigned sb_read_errors = 0;
  // Record and index blocks whose every read fails until they are freed
  bit sb_unreadable[int unsigned];
  int unsigned sb_wb_err_pct = 0;
  int unsigned sb_wb_errors = 0;
  longint unsigned sb_alloc_due = 0;
  longint unsigned sb_write_due = 0;
  // Compares not answered yet, by block: the unit must not write or free such a block
  int unsigned sb_cmp_open[int unsigned];
  int unsigned sb_compares = 0;
  longint unsigned cmp_lines = 0;
  longint unsigned cmp_epoch = 0;
  int unsigned cmp_skips = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_lines <= 0;
      cmp_epoch <= cycle + 1;
    end else begin
      cmp_skips += cnt_inc[CNT_CMP_SKIP];
    end
  end
  int unsigned sb_cmp_errors = 0;
  int unsigned sb_writes_done = 0;
  // Lines of a block whose write failed, read back with an error until the block is freed
  bit [3:0] sb_bad_lines[int unsigned];
  int unsigned sb_ready_pct = 80;
  int unsigned sb_err_pct = 0;
  int unsigned sb_errors = 0;
  int unsigned sb_allocs = 0;
  int unsigned sb_refused = 0;
  int unsigned sb_writes = 0;
  int unsigned seg_records = 0;
  int unsigned bad_gaps = 0;
  // Stream slices whose copy failed, by flow, generation, direction and slice
  bit bad_slice[string];

  function automatic string slice_key(int unsigned flow, bit d, longint unsigned offset);
    return $sformatf("%0d.%0d.%0d.%0d", flow, gen[flow], d, offset >> 8);
  endfunction

  function automatic void sb_reset();
    sb_pool.delete();
    for (int unsigned b = 1; b <= SB_BLOCKS; b++) begin
      sb_pool.push_back(b);
    end
    sb_taken.delete();
    sb_handed.delete();
    sb_read_last.delete();
    sb_data_block.delete();
    sb_meta_block.delete();
    sb_record_now.delete();
    sb_unreadable.delete();
    sb_alloc_q.delete();
    sb_write_q.delete();
    sb_cmp_q.delete();
    sb_read_q.delete();
    sb_line.delete();
    sb_cmp_open.delete();
    sb_bad_lines.delete();
    sb_writes_done = sb_writes;
    sb_all_done = sb_all_writes;
    sb_alloc_due = 0;
    sb_write_due = 0;
  endfunction

  function automatic void sb_release(int unsigned block);
    if (!sb_taken.exists(block)) begin
      $error("tb_reasm: block %0d freed while free", block);
      errors++;
      return;
    end
    sb_taken.delete(block);
    sb_bad_lines.delete(block);
    sb_handed.delete(block);
    sb_read_last.delete(block);
    sb_data_block.delete(block);
    sb_meta_block.delete(block);
    sb_record_now.delete(block);
    sb_unreadable.delete(block);
    sb_pool.push_back(block);
  endfunction

  function automatic void sb_request(sb_req_t rq);
    sb_answer_t answer;
    answer = '{default: 0};
    answer.rsp = '0;
    answer.rsp.op = rq.op;
    answer.rsp.tag = rq.tag;
    if (verbose) begin
      $display("[%0d] sb %s block %0d tag %h line %0d", cycle, rq.op.name(), rq.block, rq.tag,
               rq.line);
    end
    case (rq.op)
      SB_ALLOC: begin
        if (quota_flow != 0 && int'(rq.held) >= int'(quota_flow)) begin
          answer.rsp.status = SBS_FLOW_QUOTA;
          sb_refused++;
        end else if (sb_pool.size() == 0) begin
          answer.rsp.status = SBS_NO_BLOCK;
          sb_refused++;
        end else begin
          answer.rsp.status = SBS_OK;
          answer.rsp.block = BLOCK_W'(sb_pool.pop_front());
          if (verbose) $display("[%0d] sb granted %0d", cycle, answer.rsp.block);
          sb_taken[answer.rsp.block] = 1'b1;
          sb_allocs++;
          sb_record_allocs += rq.record;
          if (rq.record) begin
            sb_record_of[answer.rsp.block] = 1'b1;
            sb_record_now[answer.rsp.block] = 1'b1;
          end
        end
        sb_alloc_due = (sb_alloc_due >= cycle + 13) ? sb_alloc_due + 1 : cycle + 13;
        answer.due = sb_alloc_due;
        sb_alloc_q.push_back(answer);
      end
      SB_FREE: begin
        if (sb_cmp_open.exists(rq.block)) begin
          $error("tb_reasm: free of block %0d while a compare reads it", rq.block);
          errors++;
        end
        // Only the record block names its charged sender, so only an unreadable record is freed
        // without giving its charge back
        if (rq.keep_charge != (sb_unreadable.exists(rq.block) && sb_record_now.exists(rq.block))) begin
          $error("tb_reasm: free of block %0d with keep_charge %0d", rq.block, rq.keep_charge);
          errors++;
        end
        if (rq.keep_charge) begin
          sb_kept_charge[rq.block] = 1'b1;
        end
        if (!sb_taken.exists(rq.block) || sb_handed.exists(rq.block)) begin
          $error("tb_reasm: free of block %0d, which is not held", rq.block);
          errors++;
        end else if (!rq.handoff) begin
          sb_release(rq.block);
        end else if (sb_read_last.exists(rq.block)) begin
          sb_release(rq.block);
        end else begin
          sb_handed[rq.block] = 1'b1;
        end
      end
      SB_WRITE_PS: begin
        if (!sb_taken.exists(rq.block) || sb_handed.exists(rq.block) ||
            sb_read_last.exists(rq.block)) begin
          $error("tb_reasm: copy into block %0d, which is not held", rq.block);
          errors++;
        end
        if (sb_cmp_open.exists(rq.block)) begin
          $error("tb_reasm: write of block %0d while a compare reads it", rq.block);
          errors++;
        end
        if (rq.len == 0 || int'(rq.offset) + int'(rq.len) > 256) begin
          $error("tb_reasm: copy of %0d bytes at %0d crosses its block", rq.len, rq.offset);
          errors++;
        end
        if (!frame_busy[rq.store_cell]) begin
          $error("tb_reasm: copy from frame %0d, which is free", rq.store_cell);
          errors++;
        end
        if (sb_meta_block.exists(rq.block)) begin
          $error("tb_reasm: copy into block %0d, which holds a record or an index", rq.block);
          errors++;
        end
        sb_data_block[rq.block] = 1'b1;
        answer.block = rq.block;
        answer.frame = rq.store_cell;
        answer.offset = rq.offset;
        answer.len = rq.len;
        answer.byte_offset = rq.byte_offset;
        sb_write_due = cycle + $urandom_range(2, 60);
        if (sb_write_q.size() != 0 && sb_write_q[$].due >= sb_write_due) begin
          sb_write_due = sb_write_q[$].due + 1;
        end
        answer.due = sb_write_due;
        sb_write_q.push_back(answer);
        sb_writes++;
        sb_all_writes++;
      end
      SB_COMPARE: begin
        // A compare reads after every write accepted before it, as mly_sbuf orders them
        if (!sb_taken.exists(rq.block) || sb_handed.exists(rq.block) ||
            sb_read_last.exists(rq.block) || !frame_busy[rq.store_cell] || rq.len == 0 ||
            int'(rq.offset) + int'(rq.len) > 256) begin
          $error("tb_reasm: compare of block %0d at %0d+%0d from frame %0d is not a held piece",
                 rq.block, rq.offset, rq.len, rq.store_cell);
          errors++;
        end
        answer.block = rq.block;
        answer.frame = rq.store_cell;
        answer.offset = rq.offset;
        answer.len = rq.len;
        answer.byte_offset = rq.byte_offset;
        answer.writes_before = sb_writes;
        answer.due = cycle + (cmp_delay != 0 ? longint'(cmp_delay) : $urandom_range(2, 60));
        if (sb_write_q.size() != 0 && sb_write_q[$].due >= answer.due) begin
          answer.due = sb_write_q[$].due + 1;
        end
        if (sb_cmp_q.size() != 0 && sb_cmp_q[$].due >= answer.due) begin
          answer.due = sb_cmp_q[$].due + 1;
        end
        sb_cmp_open[rq.block] = sb_cmp_open.exists(rq.block) ? sb_cmp_open[rq.block] + 1 : 1;
        sb_cmp_q.push_back(answer);
        sb_compares++;
        // Compares may read one line in two cycles on average, with a burst of 64
        cmp_lines += (int'(rq.offset) + int'(rq.len) - 1) / 64 - int'(rq.offset) / 64 + 1;
        if (cmp_lines > 64 + (cycle - cmp_epoch) / 2) begin
          $error("tb_reasm: %0d compare lines in the %0d cycles since reset", cmp_lines,
                 cycle - cmp_epoch);
        end
      end
      SB_WRITE: begin
        if (!sb_taken.exists(rq.block) || sb_handed.exists(rq.block) ||
            sb_data_block.exists(rq.block)) begin
          $error("tb_reasm: record or index write into block %0d, which is not held for it", rq.block);
          errors++;
        end
        if (rq.count != 0 || !rq.last || rq.strb == '0) begin
          $error("tb_reasm: record or index write of line %0d is not one line", rq.line);
          errors++;
        end
        sb_meta_block[rq.block] = 1'b1;
        answer.meta = 1'b1;
        answer.block = rq.block;
        answer.line = rq.line;
        answer.data = rq.data;
        answer.strb = rq.strb;
        answer.rsp.status = SBS_OK;
        answer.rsp.last = 1'b1;
        // Only the write-back of a drain is made to fail, because nothing reads the other writes
        // before one of them follows
        if (rq.tag[SB_TAG_W-3] && $urandom_range(0, 99) < sb_wb_err_pct) begin
          answer.rsp.status = SBS_ERR;
          sb_wb_errors++;
        end
        sb_write_due = cycle + $urandom_range(2, 60);
        if (sb_write_q.size() != 0 && sb_write_q[$].due >= sb_write_due) begin
          sb_write_due = sb_write_q[$].due + 1;
        end
        answer.due = sb_write_due;
        sb_write_q.push_back(answer);
        sb_meta_writes++;
        sb_all_writes++;
      end
      SB_READ: begin
        bit fail;
        if (!sb_taken.exists(rq.block) || sb_handed.exists(rq.block) ||
            !sb_meta_block.exists(rq.block)) begin
          $error("tb_reasm: read of block %0d, which is not a held record or index", rq.block);
          errors++;
        end
        fail = sb_unreadable.exists(rq.block);
        sb_read_errors += fail;
        sb_reads++;
        for (int l = int'(rq.line); l <= int'(rq.line) + int'(rq.count); l++) begin
          answer.block = rq.block;
          answer.line = l;
          answer.writes_before = sb_all_writes;
          answer.rsp.line = LINE_W'(l);
          answer.rsp.last = l == int'(rq.line) + int'(rq.count);
          answer.rsp.status = fail ? SBS_ERR : SBS_OK;
          answer.due = cycle + (read_delay != 0 ? longint'(read_delay) : $urandom_range(2, 60));
          if (sb_write_q.size() != 0 && sb_write_q[$].due >= answer.due) begin
            answer.due = sb_write_q[$].due + 1;
          end
          if (sb_read_q.size() != 0 && sb_read_q[$].due >= answer.due) begin
            answer.due = sb_read_q[$].due + 1;
          end
          sb_read_q.push_back(answer);
        end
      end
      default: begin
        $error("tb_reasm: unexpected segment-buffer request %s", rq.op.name());
        errors++;
      end
    endcase
  endfunction

  // A read returns the lines as written, or fails on a line whose write failed
  function automatic sb_rsp_t sb_read_answer(sb_answer_t answer);
    sb_rsp_t rsp;
    longint unsigned place;
    rsp = answer.rsp;
    place = 64'(answer.block) * 4 + 64'(answer.line);
    rsp.data = sb_line.exists(place) ? sb_line[place] : '0;
    if (sb_bad_lines.exists(answer.block) && sb_bad_lines[answer.block][answer.line]) begin
      rsp.status = SBS_ERR;
    end
    if (verbose) begin
      $display("[%0d] sb read answer block %0d line %0d status %0d data %h", cycle, answer.block,
               answer.line, rsp.status, rsp.data);
    end
    return rsp;
  endfunction

  // A record or index write is applied when it is answered, with its byte strobes
  function automatic sb_rsp_t sb_meta_answer(sb_answer_t answer);
    longint unsigned place;
    sb_all_done++;
    place = 64'(answer.block) * 4 + 64'(answer.line);
    if (answer.rsp.status != SBS_OK) begin
      if (!sb_bad_lines.exists(answer.block)) sb_bad_lines[answer.block] = '0;
      sb_bad_lines[answer.block][answer.line] = 1'b1;
    end else begin
      if (!sb_line.exists(place)) sb_line[place] = '0;
      for (int b = 0; b < KEEP_W; b++) begin
        if (answer.strb[b]) sb_line[place][8*b+:8] = answer.data[8*b+:8];
      end
    end
    return answer.rsp;
  endfunction

  // A write is applied when it is answered; a failed one leaves the block as it was
  function automatic sb_rsp_t sb_write_answer(sb_answer_t answer);
    sb_rsp_t rsp;
    int unsigned frame;
    longint unsigned offset;
    rsp = answer.rsp;
    frame = answer.frame;
    offset = frame_off[frame] + 64'(answer.byte_offset) - 64'(frame_pl[frame]);
    sb_writes_done++;
    sb_all_done++;
    if (!frame_busy[frame]) begin
      $error("tb_reasm: frame %0d freed before its copy was answered", frame);
      errors++;
    end
    if ($urandom_range(0, 99) < sb_err_pct) begin
      rsp.status = SBS_ERR;
      sb_errors++;
      if (!sb_bad_lines.exists(answer.block)) sb_bad_lines[answer.block] = '0;
      for (int i = 0; i < int'(answer.len); i++) begin
        sb_bad_lines[answer.block][(answer.offset+i)/64] = 1'b1;
        bad_slice[slice_key(frame_flow[frame], frame_dir[frame], offset + 64'(i))] = 1'b1;
      end
    end else begin
      rsp.status = SBS_OK;
      for (int i = 0; i < int'(answer.len); i++) begin
        sb_mem[64'(answer.block) * 256 + 64'(answer.offset + i)] = frame_byte(
            frame, offset + 64'(i)
        );
      end
    end
    return rsp;
  endfunction

  // A compare answers with the first and last differing byte of its piece
  function automatic sb_rsp_t sb_cmp_answer(sb_answer_t answer);
    sb_rsp_t rsp;
    int unsigned frame;
    longint unsigned offset;
    rsp = answer.rsp;
    frame = answer.frame;
    offset = frame_off[frame] + 64'(answer.byte_offset) - 64'(frame_pl[frame]);
    if (sb_cmp_open[answer.block] == 1) begin
      sb_cmp_open.delete(answer.block);
    end else begin
      sb_cmp_open[answer.block]--;
    end
    if (!frame_busy[frame]) begin
      $error("tb_reasm: frame %0d freed before its compare was answered", frame);
      errors++;
    end
    rsp.status = SBS_OK;
    rsp.block = BLOCK_W'(answer.block);
    for (int i = 0; i < int'(answer.len); i++) begin
      if (sb_bad_lines.exists(answer.block) && sb_bad_lines[answer.block][(answer.offset+i)/64]) begin
        rsp.status = SBS_ERR;
      end
    end
    if (cmp_fail || rsp.status == SBS_ERR) begin
      rsp.status = SBS_ERR;
      sb_cmp_errors++;
      return rsp;
    end
    for (int i = 0; i < int'(answer.len); i++) begin
      longint unsigned place;
      place = 64'(answer.block) * 256 + 64'(answer.offset + i);
      if (!sb_mem.exists(place) || sb_mem[place] != frame_byte(frame, offset + 64'(i))) begin
        if (!rsp.differ) rsp.diff_first = BOFF_W'(i);
        rsp.diff_last = BOFF_W'(i);
        rsp.differ = 1'b1;
      end
    end
    return rsp;
  endfunction

  always @(posedge clk) begin
    sb_rs_valid <= 1'b0;
    sb_rq_ready <= $urandom_range(0, 99) < sb_ready_pct;
    if (!rst_n || reset_now) begin
      sb_rq_ready <= 1'b0;
    end else begin
      bit alloc_due;
      bit write_due;
      bit cmp_due;
      bit read_due;
      if (sb_rq_valid && sb_rq_ready) begin
        sb_request(sb_rq);
      end
      alloc_due = sb_alloc_q.size() != 0 && sb_alloc_q[0].due <= cycle;
      write_due = sb_write_q.size() != 0 && sb_write_q[0].due <= cycle;
      cmp_due = sb_cmp_q.size() != 0 && sb_cmp_q[0].due <= cycle &&
          sb_writes_done >= sb_cmp_q[0].writes_before;
      read_due = sb_read_q.size() != 0 && sb_read_q[0].due <= cycle &&
          sb_all_done >= sb_read_q[0].writes_before;
      if (read_due && ((!alloc_due && !write_due && !cmp_due) || $urandom_range(0, 2) == 0)) begin
        sb_rs <= sb_read_answer(sb_read_q.pop_front());
        sb_rs_valid <= 1'b1;
      end else if (cmp_due && ((!alloc_due && !write_due) || $urandom_range(0, 2) == 0)) begin
        sb_rs <= sb_cmp_answer(sb_cmp_q.pop_front());
        sb_rs_valid <= 1'b1;
      end else if (alloc_due && (!write_due || $urandom_range(0, 1))) begin
        sb_rs <= sb_alloc_q.pop_front().rsp;
        sb_rs_valid <= 1'b1;
      end else if (write_due && sb_write_q[0].meta) begin
        sb_rs <= sb_meta_answer(sb_write_q.pop_front());
        sb_rs_valid <= 1'b1;
      end else if (write_due) begin
        sb_rs <= sb_write_answer(sb_write_q.pop_front());
        sb_rs_valid <= 1'b1;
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
    flow = engine + NUM_ENGINES * int'(got.ecell);
    // The retire of a copied segment comes when its copy is answered
    if (got.kind == RRET_RETIRE && got.odesc.free_frame && async_retire[got.odesc.store_cell] &&
        frame_flow[got.odesc.store_cell] == flow) begin
      async_retire[got.odesc.store_cell] = 1'b0;
      return;
    end
    if (exp_q[flow].size() == 0) begin
      $error("tb_reasm: flow %0d unexpected return item %s", flow, got.kind.name());
      errors++;
      return;
    end
    want = exp_q[flow].pop_front();
    if (exp_q[flow].size() == 0) begin
      done_at[flow] = cycle;
    end
    ok   = got.kind == want.kind && got.ecell == want.ecell && got.dir == want.dir;
    case (want.kind)
      RRET_OUTPUT: begin
        ok = ok && got.odesc.hdr.flow_id == id_of(flow) && got.odesc.hdr.dir == want.dir &&
            got.odesc.h2_low == 16'(flow * 977) && got.odesc.hdr.offset == want.odesc.hdr.offset &&
            got.release_start == want.release_start;
        if (want.odesc.src == OSRC_SEGMENT) begin
          // One record per slice; a slice whose copy failed leaves as a gap
          int unsigned piece;
          piece = 256 - int'(want.odesc.hdr.offset % 256);
          if (piece > want.odesc.hdr.len) piece = want.odesc.hdr.len;
          ok = ok && got.odesc.hdr.len == piece &&
              got.odesc.hdr.flags.fin == (want.odesc.hdr.flags.fin && piece == want.odesc.hdr.len) &&
              got.odesc.hdr.flags.conflict == want.odesc.hdr.flags.conflict;
          if (got.odesc.hdr.rtype == REC_GAP) begin
            ok = ok && got.odesc.src == OSRC_NONE &&
                bad_slice.exists(slice_key(flow, want.dir, want.odesc.hdr.offset));
            bad_gaps++;
          end else begin
            ok = ok && got.odesc.hdr.rtype == REC_DATA && got.odesc.src == OSRC_SEGMENT &&
                got.odesc.hdr.ts == want.odesc.hdr.ts;
          end
          if (piece < want.odesc.hdr.len) begin
            want.release_start = 1'b0;
            want.odesc.hdr.offset += 64'(piece);
            want.odesc.hdr.len -= 32'(piece);
            exp_q[flow].push_front(want);
          end
        end else begin
          ok = ok && got.odesc.hdr.rtype == want.odesc.hdr.rtype &&
              got.odesc.hdr.len == want.odesc.hdr.len && got.odesc.hdr.ts == want.odesc.hdr.ts &&
              got.odesc.hdr.flags.fin == want.odesc.hdr.flags.fin &&
              got.odesc.hdr.flags.conflict == want.odesc.hdr.flags.conflict &&
              got.odesc.src == want.odesc.src && got.odesc.free_frame == want.odesc.free_frame;
          if (want.odesc.src == OSRC_STORE) begin
            ok = ok && got.odesc.store_cell == want.odesc.store_cell &&
                got.odesc.byte_offset == want.odesc.byte_offset;
          end
        end
      end
      RRET_SUMMARY, RRET_HANDBACK: begin
        ok = ok && got.rcv_nxt == want.rcv_nxt && got.wrap == want.wrap &&
            got.processed == want.processed && got.fin == want.fin &&
            got.anomalies == want.anomalies &&
            got.rsum.range_count == want.rsum.range_count &&
            got.rsum.blocks == want.rsum.blocks && got.rsum.at_quota == want.rsum.at_quota &&
            (want.rsum.range_count == 0 || got.rsum.hole_end == want.rsum.hole_end) &&
            got.rrec_valid == want.rrec_valid && (got.rrec_block != '0) == want.rrec_valid &&
            (!got.rrec_valid || sb_record_of.exists(int'(got.rrec_block)));
        // A FIN taken alone has no record, so the cover passes its stream offset here
        if (got.fin) begin
          longint unsigned after;
          after = {got.wrap, 32'(got.rcv_nxt - eng_isn[flow][got.dir] - 32'd1)};
          if (covered[flow][got.dir] + 1 == after) begin
            covered[flow][got.dir] = after;
          end
        end
      end
      default: begin
        ok = ok && got.odesc.free_frame == want.odesc.free_frame &&
            got.odesc.store_cell == want.odesc.store_cell;
      end
    endcase
    if (!ok) begin
      $display("  ranges %0d/%0d hole_end %h/%h anomalies %b/%b fin %0d/%0d blocks %0d/%0d",
               got.rsum.range_count, want.rsum.range_count, got.rsum.hole_end, want.rsum.hole_end,
               got.anomalies, want.anomalies, got.fin, want.fin, got.rsum.blocks,
               want.rsum.blocks);
      $display("  record %0d/%0d block %0d ts %0d/%0d", got.rrec_valid, want.rrec_valid,
               got.rrec_block, got.odesc.hdr.ts, want.odesc.hdr.ts);
      $error(
          "tb_reasm: flow %0d cycle %0d got %s %s cell %0d dir %0d off %0d len %0d fin %0d rcv %h wrap %0d proc %0d free %0d, want %s %s dir %0d off %0d len %0d fin %0d rcv %h wrap %0d proc %0d free %0d",
          flow, cycle, got.kind.name(), got.odesc.src.name(), got.ecell, got.dir,
          got.odesc.hdr.offset, got.odesc.hdr.len, got.odesc.hdr.flags.fin, got.rcv_nxt, got.wrap,
          got.processed, got.odesc.free_frame, want.kind.name(), want.odesc.src.name(), want.dir,
          want.odesc.hdr.offset, want.odesc.hdr.len, want.odesc.hdr.flags.fin, want.rcv_nxt,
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
    if (od.hdr.rtype == REC_DATA && od.src == OSRC_SEGMENT) begin
      // mly_out's read of the block: its bytes must be the stream's
      seg_records++;
      if (!sb_taken.exists(od.block) || sb_read_last.exists(od.block) ||
          int'(od.byte_offset) + int'(od.hdr.len) > 256 ||
          int'(od.byte_offset) != int'(od.hdr.offset % 256)) begin
        $error("tb_reasm: flow %0d dir %0d record of block %0d at %0d+%0d is not a held block slice",
               flow, d, od.block, od.byte_offset, od.hdr.len);
        errors++;
      end else begin
        for (int i = 0; i < int'(od.hdr.len); i++) begin
          longint unsigned place;
          byte unsigned want_byte;
          place = 64'(od.block) * 256 + 64'(od.byte_offset) + 64'(i);
          want_byte = content_byte(flow, d, od.hdr.offset + 64'(i));
          if (!sb_mem.exists(place) || sb_mem[place] != want_byte) begin
            $error("tb_reasm: flow %0d dir %0d byte %0d from block %0d is wrong", flow, d,
                   od.hdr.offset + 64'(i), od.block);
            errors++;
            break;
          end
        end
        if (od.free_frame) begin
          if (sb_handed.exists(od.block)) begin
            sb_release(od.block);
          end else begin
            sb_read_last[od.block] = 1'b1;
          end
        end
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
          if (verbose) begin
            $display("[%0d] got flow %0d %s dir %0d off %0d len %0d gap %0d src %s rcv %h ranges %0d",
                     cycle, flow, got.kind.name(), got.dir, got.odesc.hdr.offset,
                     got.odesc.hdr.len, got.odesc.hdr.rtype == REC_GAP, got.odesc.src.name(),
                     got.rcv_nxt, got.rsum.range_count);
          end
          check_item(engine, got);
          last_progress = cycle;
          case (got.kind)
            RRET_OUTPUT: begin
              check_cover(flow, got.odesc);
              if (got.odesc.hdr.rtype == REC_GAP) begin
                gaps_seen++;
                gap_bytes[flow] += got.odesc.hdr.len;
              end
              if (got.odesc.free_frame && got.odesc.src == OSRC_STORE) begin
                free_frame(got.odesc.store_cell);
              end
            end
            RRET_SUMMARY: begin
              eng_rcv[flow][got.dir]  = got.rcv_nxt;
              eng_wrap[flow][got.dir] = got.wrap;
              eng_rrec_valid[flow] = got.rrec_valid;
              eng_rrec_block[flow] = got.rrec_block;
            end
            RRET_HANDBACK: begin
              eng_rrec_valid[flow] = got.rrec_valid;
              eng_rrec_block[flow] = got.rrec_block;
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
      ooo_drop_counts += cnt_inc[CNT_OOO_DROP];
      expired_counts += cnt_inc[CNT_HOLE_EXPIRED];
      evict_counts += cnt_inc[CNT_SEG_EVICT];
    end
  end

  // Loads and write-backs of the unit, for the log
  always @(posedge clk) begin
    if (verbose && u_dut.valid_r[4] && u_dut.fill_pass_r[4]) begin
      $display("[%0d] dut load slot %0d used %b", cycle, u_dut.addr_r[4] >> 1,
               u_dut.load_fill_used);
      for (int d = 0; d < 2; d++) begin
        for (int e = 0; e < 64; e++) begin
          if (u_dut.u_slots.fill_dir[d].index_valid[e]) begin
            $display("    dir %0d slice %0d block %0d", d, e, u_dut.u_slots.fill_index[d].index[e]);
          end
        end
      end
    end
    if (verbose && u_dut.wb_unbind) begin
      $display("[%0d] dut unbind slot %0d", cycle, u_dut.wb_unbind_slot);
    end
  end

  // Conflict events, in order per flow
  always @(posedge clk) begin
    evt_ready <= $urandom_range(0, 99) < ready_pct;
  end

  always @(posedge clk) begin
    if (rst_n && !reset_now && evt_valid && evt_ready) begin
      int flow;
      event_body_t want;
      flow = -1;
      for (int f = 0; f < FLOWS; f++) begin
        if (id_of(f) == evt.body.flow_id) flow = f;
      end
      events_seen++;
      if (verbose) begin
        $display("[%0d] event type %0d flow %0d dir %0d offset %0d len %0d", cycle,
                 evt.body.etype, flow, evt.body.dir, evt.body.offset, evt.body.len);
      end
      if (flow < 0 || exp_evt[flow].size() == 0) begin
        $error("tb_reasm: unexpected event type %0d flow %h offset %0d len %0d", evt.body.etype,
               evt.body.flow_id, evt.body.offset, evt.body.len);
        errors++;
      end else begin
        want = exp_evt[flow].pop_front();
        if (evt.body != want) begin
          $error("tb_reasm: flow %0d event dir %0d offset %0d len %0d, want dir %0d offset %0d len %0d",
                 flow, evt.body.dir, evt.body.offset, evt.body.len, want.dir, want.offset,
                 want.len);
          errors++;
        end
      end
    end
    if (rst_n && !reset_now) begin
      conflict_counts += cnt_inc[CNT_CONFLICT];
    end
  end

  // Drains of idle slots, some followed by a new flow in the slot

  task automatic drain_flow(int unsigned flow, bit new_flow);
    bit buffered;
    longint unsigned sent_at;
    drain_busy[flow] = 1'b1;
    repeat (4) @(posedge clk);
    if (outstanding[flow] != 0 || (rseg_valid[engine_of(flow)] &&
                                   rseg[engine_of(flow)].ecell == cell_of(flow))) begin
      drain_busy[flow] = 1'b0;
      return;
    end
    buffered = mod_ranges[flow][0].size() != 0 || mod_ranges[flow][1].size() != 0;
    if (verbose) begin
      $display("[%0d] drain of flow %0d sent, %0d items expected", cycle, flow, exp_q[flow].size());
    end
    drain_slot  <= {ENGINE_W'(engine_of(flow)), cell_of(flow)};
    drain_valid <= 1'b1;
    sent_at = cycle;
    do @(posedge clk); while (!drain_ready);
    drain_valid <= 1'b0;
    do @(posedge clk);
    while (!(drain_done_valid && drain_done_ready) && cycle - sent_at < WATCHDOG);
    if (!(drain_done_valid && drain_done_ready)) begin
      $error("tb_reasm: drain of flow %0d not answered in %0d cycles", flow, WATCHDOG);
      errors++;
      drain_busy[flow] = 1'b0;
      return;
    end
    if (drain_done_slot != {ENGINE_W'(engine_of(flow)), cell_of(flow)} ||
        (drain_done_lost && (!buffered || sb_wb_err_pct == 0))) begin
      $error("tb_reasm: drain answer for slot %0d lost %0d", drain_done_slot, drain_done_lost);
      errors++;
    end
    if (verbose) begin
      $display("[%0d] drain flow %0d buffered %0d lost %0d", cycle, flow, buffered, drain_done_lost);
    end
    // A lost write-back frees every block of the flow, and its directions go on with nothing
    // buffered
    if (drain_done_lost) begin
      for (int d = 0; d < 2; d++) begin
        if (mod_ranges[flow][d].size() != 0) begin
          bufs_used--;
        end
        mod_ranges[flow][d].delete();
      end
      eng_rrec_valid[flow] = 1'b0;
      drains_lost++;
    end
    // A direction that buffers is loaded again with its count of processed items
    for (int d = 0; d < 2; d++) begin
      mod_known[flow][d] = mod_ranges[flow][d].size() != 0;
    end
    if (live[flow]) begin
      live[flow] = 1'b0;
      live_count--;
    end
    load_due[flow] = eng_rrec_valid[flow];
    if (new_flow && !eng_rrec_valid[flow] && !buffered) begin
      start_flow(flow, 1'b0);
    end
    drains++;
    drains_buffered += buffered;
    drain_busy[flow] = 1'b0;
  endtask

  // Pause the traffic and drain every flow, so every buffered direction is written back and
  // loaded again by its next item
  task automatic drain_all();
    paused = 1'b1;
    while (rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    for (int flow = 0; flow < int'(active_flows); flow++) begin
      drain_flow(flow, 1'b0);
    end
    paused = 1'b0;
  endtask

  // Both directions of every flow buffer a range, four flows at a time. In many each group is
  // drained before the next four, so every range is held in segment memory at the end. In
  // many_live no flow drains, so every range is held in the unit's slots at once.
  task automatic many_fill();
    int unsigned held;
    paused = 1'b1;
    for (int base = 0; base < int'(active_flows); base += NUM_ENGINES) begin
      for (int flow = base; flow < base + NUM_ENGINES; flow++) begin
        directed_q.push_back('{flow: flow, d: 1'b0, rel: 1000, len: 100, evict: 1'b0});
        directed_q.push_back('{flow: flow, d: 1'b1, rel: 1000, len: 100, evict: 1'b0});
      end
      while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
        @(posedge clk);
      end
      if (test == "many") begin
        for (int flow = base; flow < base + NUM_ENGINES; flow++) begin
          drain_flow(flow, 1'b0);
        end
      end
    end
    if (test == "many_live") begin
      held = 0;
      for (int flow = 0; flow < FLOWS; flow++) begin
        held += live[flow] && mod_ranges[flow][0].size() != 0;
        held += live[flow] && mod_ranges[flow][1].size() != 0;
      end
      if (held < 300 || $countones(u_dut.slot_used) != held) begin
        $error("tb_reasm: %0d live directions buffer, the unit holds %0d", held,
               $countones(u_dut.slot_used));
      end
      $display("tb_reasm: %0d live directions buffer at once", held);
    end
    paused = 1'b0;
  endtask

  // Engine items the unit took into its park memory
  always @(posedge clk) begin
    if (rst_n && u_dut.park_push) begin
      parked_items++;
    end
    if (rst_n && u_dut.u_accept.park_need != '0 && !u_dut.park_room) begin
      park_full_waits++;
    end
  end

  // A flow buffers a range and drains, so its next segment loads the record. A later segment of
  // the same flow waits behind the load, and a segment of another flow of the same engine must
  // pass both.
  task automatic park_load();
    paused = 1'b1;
    push_directed(0, 300, 100, 0, 0);
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    drain_flow(0, 1'b0);
    push_directed(0, 600, 100, 0, 0);
    push_directed(0, 800, 100, 0, 0);
    push_directed(4, 300, 100, 0, 0);
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    phase_done[0] = done_at[0];
    phase_done[1] = done_at[4];
    $display("tb_reasm: flow 0 done at cycle %0d, flow 4 at %0d, %0d items parked", phase_done[0],
             phase_done[1], parked_items);
    paused = 1'b0;
  endtask

  // More items wait than the park memory holds. Four flows, one per engine, load their records
  // slowly, and 100 segments of each arrive behind the load. The park memory fills, the rest wait
  // at their engines and are parked as entries come free, and every item is delivered.
  task automatic park_full();
    paused = 1'b1;
    for (int flow = 0; flow < NUM_ENGINES; flow++) begin
      push_directed(flow, 300, 100, 0, 0);
    end
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    for (int flow = 0; flow < NUM_ENGINES; flow++) begin
      drain_flow(flow, 1'b0);
    end
    for (int i = 0; i < 100; i++) begin
      for (int flow = 0; flow < NUM_ENGINES; flow++) begin
        push_directed(flow, 600 + 20 * i, 20, 0, 0);
      end
    end
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    $display("tb_reasm: %0d items parked, %0d cycles with an item waiting for a park entry",
             parked_items, park_full_waits);
    paused = 1'b0;
  endtask

  // Blocks that a record or an index block names, read from the lines as segment memory holds
  // them: dirs[d].index_valid and dirs[d].index_block of the record (bits 85 and 84:65, 725 and
  // 724:705), and bit 31 and bits [19:0] of each index entry
  function automatic int unsigned index_of(int unsigned record, bit d);
    logic [DATA_W-1:0] data;
    longint unsigned place;
    place = 64'(record) * 4 + 64'(d);
    data  = sb_line.exists(place) ? sb_line[place] : '0;
    if (d == 1'b0) return data[85] ? int'(data[84:65]) : 0;
    return data[213] ? int'(data[212:193]) : 0;
  endfunction

  function automatic void named_by_index(int unsigned index, ref bit blocks[int unsigned]);
    for (int line = 0; line < 4; line++) begin
      logic [DATA_W-1:0] data;
      longint unsigned place;
      place = 64'(index) * 4 + 64'(line);
      data  = sb_line.exists(place) ? sb_line[place] : '0;
      for (int e = 0; e < 16; e++) begin
        if (data[32*e+31]) blocks[int'(data[32*e+:20])] = 1'b1;
      end
    end
  endfunction

  // Blocks that must stay allocated after the failed loads of load_lost, and the record freed
  // without its charge
  bit lost_left[int unsigned];
  bit lost_uncharged[int unsigned];

  function automatic void push_item(int unsigned flow, bit d, int rel, int unsigned len, bit evict);
    directed_q.push_back('{flow: flow, d: d, rel: rel, len: len, evict: evict});
    tamper_q.push_back('{lo: 0, hi: 0});
  endfunction

  task automatic wait_idle();
    while ((directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) &&
           cycle - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
  endtask

  // Four flows buffer and drain, and each next load fails: flow 0 on its record, flow 1 on the
  // index block of direction 0 while direction 1 stays, flow 2 on the index block of its only
  // buffering direction, flow 3 on both index blocks. A data segment, a hole filler, a pure
  // acknowledgment and an eviction make the loads.
  task automatic load_lost();
    int unsigned record;
    int unsigned index[2];
    paused = 1'b1;
    for (int flow = 0; flow < 4; flow++) begin
      push_item(flow, 1'b0, 300, 400, 1'b0);
      if (flow != 2) push_item(flow, 1'b1, 500, 100, 1'b0);
    end
    wait_idle();
    for (int flow = 0; flow < 4; flow++) begin
      drain_flow(flow, 1'b0);
    end
    for (int flow = 0; flow < 4; flow++) begin
      record = eng_rrec_block[flow];
      for (int d = 0; d < 2; d++) index[d] = eng_rrec_valid[flow] ? index_of(record, d[0]) : 0;
      if (!eng_rrec_valid[flow] || index[0] == 0 || (index[1] == 0) != (flow == 2)) begin
        $error("tb_reasm: flow %0d drained with record %0d (valid %0d), index blocks %0d and %0d",
               flow, record, eng_rrec_valid[flow], index[0], index[1]);
        errors++;
        continue;
      end
      case (flow)
        0: begin
          sb_unreadable[record] = 1'b1;
          lost_uncharged[record] = 1'b1;
          for (int d = 0; d < 2; d++) begin
            lost_left[index[d]] = 1'b1;
            named_by_index(index[d], lost_left);
          end
        end
        1, 2: begin
          sb_unreadable[index[0]] = 1'b1;
          index_fail[flow] = 2'b01;
          named_by_index(index[0], lost_left);
        end
        default: begin
          for (int d = 0; d < 2; d++) begin
            sb_unreadable[index[d]] = 1'b1;
            named_by_index(index[d], lost_left);
          end
          index_fail[flow] = 2'b11;
        end
      endcase
      $display("tb_reasm: flow %0d record %0d index blocks %0d and %0d", flow, record, index[0],
               index[1]);
    end
    push_item(0, 1'b0, 2000, 100, 1'b0);
    push_item(1, 1'b1, 0, 500, 1'b0);
    push_item(2, 1'b1, 50, 0, 1'b0);
    push_item(3, 1'b0, 0, 0, 1'b1);
    wait_idle();
    $display("tb_reasm: %0d loads lost, %0d blocks must stay allocated", loads_lost,
             lost_left.size());
    paused = 1'b0;
  endtask

  // A flow buffers a range, its slot drains so the record is written back, and the filler of the
  // hole loads the record again and releases both pieces
  task automatic drain_fill();
    longint unsigned start;
    paused = 1'b1;
    start = mod_off[0][0];
    push_directed(0, 300, 200, 0, 0);
    while ((directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) &&
           cycle - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
    drain_flow(0, 1'b0);
    push_directed(0, 0, 300, 0, 0);
    while ((directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) &&
           cycle - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
    $display("tb_reasm: %0d drains, records reached offset %0d of %0d", drains,
             covered[0][0] - start, 500);
    if (drains != 1 || covered[0][0] != start + 500 || mod_ranges[0][0].size() != 0) begin
      $error("tb_reasm: after the drain the filler reached offset %0d, %0d ranges left",
             covered[0][0] - start, mod_ranges[0][0].size());
      errors++;
    end
    paused = 1'b0;
  endtask

  // Held flows and cells against the testbench's own count: the frames of the testbench that are
  // still out, and the flows given a compare answered late
  task automatic check_share(string when, int unsigned flows);
    int unsigned cells;
    bit full;
    cells = 0;
    for (int frame = 0; frame < FRAMES; frame++) begin
      if (frame_busy[frame]) begin
        cells += (frame_pl[frame] + frame_len[frame] + 4 + 63) / 64;
      end
    end
    full = flows >= int'(cfg.ooo_share_entries) || cells >= int'(cfg.ooo_share_cells);
    $display("tb_reasm: %s, %0d flows and %0d cells held, share full %0d", when, held_entries,
             held_cells, share_full);
    if (int'(held_entries) != flows || int'(held_cells) != cells || share_full != full) begin
      $error("tb_reasm: %s, the unit holds %0d flows and %0d cells (full %0d), expected %0d and %0d (full %0d)",
             when, held_entries, held_cells, share_full, flows, cells, full);
    end
  endtask

  // Five flows buffer a range, then each sends a segment over it, whose compare is answered late,
  // and a segment behind it, which is parked. The share counts the five waiting flows and the ten
  // frames.
  task automatic share_fill();
    paused = 1'b1;
    for (int flow = 0; flow < 5; flow++) begin
      push_directed(flow, 300, 100, 0, 0);
    end
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check_share("before the overlaps", 0);
    for (int flow = 0; flow < 5; flow++) begin
      push_directed(flow, 350, 100, 0, 0);
      push_directed(flow, 600, 100, 0, 0);
    end
    while (directed_q.size() != 0 || rseg_valid != '0) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    check_share("while the compares wait", 5);
    while (sent_items != returned) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check_share("after the compares", 0);
    paused = 1'b0;
  endtask

  // An acknowledgment inside a hole: with rcv_nxt at r, [r + 2920, r + 5840) buffered and an
  // acknowledgment of r + 1460, only [r, r + 1460) leaves as a gap, and a late [r + 1460, r + 2920)
  // is delivered together with the range
  task automatic ack_hole();
    longint unsigned start;
    paused = 1'b1;
    start = mod_off[0][0];
    gap_bytes[0] = 0;
    push_directed(0, 2920, 1460, 0, 0);
    push_directed(0, 4380, 1460, 0, 0);
    directed_q.push_back('{flow: 0, d: 1'b1, rel: 1460, len: 0, evict: 1'b0});
    tamper_q.push_back('{lo: 0, hi: 0});
    push_directed(0, 0, 1460, 0, 0);
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    $display("tb_reasm: %0d gap bytes, records reached offset %0d of %0d", gap_bytes[0],
             covered[0][0] - start, 5840);
    if (gap_bytes[0] != 1460 || covered[0][0] != start + 5840) begin
      $error("tb_reasm: the acknowledgment inside the hole gave up %0d bytes, records reached %0d",
             gap_bytes[0], covered[0][0] - start);
    end
    paused = 1'b0;
  endtask

  // Twenty flows buffer a range of 2,000 bytes, then each sends a segment of 1,460 bytes inside it
  // at once, about 460 lines to compare against the 64 the compare share allows at once. The bytes
  // are equal, so a skipped compare changes no record.
  task automatic cmp_burst();
    paused = 1'b1;
    for (int flow = 0; flow < 20; flow++) begin
      push_directed(flow, 1000, 1000, 0, 0);
      push_directed(flow, 2000, 1000, 0, 0);
    end
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    for (int flow = 0; flow < 20; flow++) begin
      push_directed(flow, 1200, 1460, 0, 0);
    end
    while (directed_q.size() != 0 || rseg_valid != '0 || sent_items != returned) begin
      @(posedge clk);
    end
    $display("tb_reasm: %0d compares asked, %0d lines, %0d skipped", sb_compares, cmp_lines,
             cmp_skips);
    if (cmp_skips == 0 || sb_compares == 0) begin
      $error("tb_reasm: the burst skipped %0d compares and asked %0d", cmp_skips, sb_compares);
    end
    paused = 1'b0;
  endtask

  // Drain flows that have nothing outstanding until at most half of the live ones are left. The
  // traffic and the final flush both call this, and only one drain may be out at a time.
  bit draining_some = 1'b0;

  task automatic drain_some();
    if (draining_some) begin
      return;
    end
    draining_some = 1'b1;
    for (int flow = 0; flow < int'(active_flows); flow++) begin
      if (live[flow] && outstanding[flow] == 0 && live_count > live_limit / 2) begin
        drain_flow(flow, 1'b0);
      end
    end
    draining_some = 1'b0;
  endtask

  function automatic int unsigned expected_items();
    int unsigned items;
    items = 0;
    for (int flow = 0; flow < FLOWS; flow++) begin
      items += exp_q[flow].size();
    end
    return items;
  endfunction

  // Reset in mid-traffic: the unit loses everything, and every flow starts again
  task automatic reset_mid_traffic();
    reset_now = 1'b1;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fresh_seen[engine] = 1'b0;
    end
    for (int flow = 0; flow < FLOWS; flow++) begin
      exp_q[flow].delete();
      exp_evt[flow].delete();
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      frame_busy[frame] = 1'b0;
      async_retire[frame] = 1'b0;
    end
    sb_reset();
    for (int flow = 0; flow < FLOWS; flow ++) begin
      outstanding[flow] = 0;
      start_flow(flow, 1'b0);
    end
    sent_items = returned;
    bufs_used = 0;
    for (int flow = 0; flow < FLOWS; flow++) begin
      live[flow] = 1'b0;
      load_due[flow] = 1'b0;
      index_fail[flow] = '0;
      load_dropped[flow] = 1'b0;
    end
    live_count = 0;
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
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("acks=%d", ack_pct));
    void'($value$plusargs("loadfail=%d", load_fail_pct));
    void'($value$plusargs("wberr=%d", sb_wb_err_pct));
    void'($value$plusargs("cmds=%d", cmd_pct));
    void'($value$plusargs("quota=%d", quota_flow));
    void'($value$plusargs("lonefin=%d", lone_fin_pct));
    void'($value$plusargs("noretire=%d", no_retire_pct));
    void'($value$plusargs("errors=%d", sb_err_pct));
    void'($value$plusargs("sbready=%d", sb_ready_pct));
    void'($value$plusargs("cmpdelay=%d", cmp_delay));
    void'($value$plusargs("readdelay=%d", read_delay));
    void'($value$plusargs("share=%d", share_entries));
    void'($value$plusargs("sharecells=%d", share_cells));
    last_wins = $test$plusargs("lastwins");
    mix_wins = $test$plusargs("mixwins");
    cmp_fail = $test$plusargs("cmpfail");
    cfg = '0;
    cfg.quota_flow = 16'(quota_flow);
    cfg.hole_timeout = 32'($urandom_range(100, 600));
    cfg.ooo_share_entries = 9'(share_entries);
    cfg.ooo_share_cells = 11'(share_cells);
    if (test == "quota") begin
      engines_used = 1;
      active_flows = 40;
    end
    // Many flows that buffer, a few live at a time and drained in between
    if (test == "many" || test == "many_live") begin
      active_flows = 152;
      live_limit = (test == "many") ? 8 : FLOWS;
      ack_pct = 2;
    end
    void'($urandom(seed));
    sb_reset();
    for (int frame = 0; frame < FRAMES; frame++) begin
      async_retire[frame] = 1'b0;
    end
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
      live[flow] = 1'b0;
      load_due[flow] = 1'b0;
      index_fail[flow] = '0;
      load_dropped[flow] = 1'b0;
      start_flow(flow, test == "wrap");
    end
    // Eight ranges and a ninth that is dropped, a segment that joins two ranges so the ninth fits,
    // then the filler of the lowest hole
    if (test == "ninth") begin
      for (int i = 0; i < 9; i++) begin
        directed_q.push_back('{flow: 0, d: 1'b0, rel: 100 + 200 * i, len: 50, evict: 1'b0});
      end
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 340, len: 200, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 1700, len: 50, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 0, len: 120, evict: 1'b0});
      count = 0;
    end
    // A range that takes the flow near its quota, a segment whose blocks would pass it, then the
    // filler of the hole, which needs no block and is never dropped
    if (test == "quota_fill") begin
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 300, len: 600, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 1200, len: 600, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 0, len: 300, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 1100, len: 100, evict: 1'b0});
      count = 0;
    end
    // Both directions buffer, the flow is evicted, buffers again and is evicted again after one
    // direction emptied, so its record has moved. An eviction of a flow without data does nothing.
    if (test == "evict") begin
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 300, len: 200, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b1, rel: 500, len: 100, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 900, len: 600, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 0, len: 0, evict: 1'b1});
      directed_q.push_back('{flow: 4, d: 1'b0, rel: 0, len: 0, evict: 1'b1});
      directed_q.push_back('{flow: 0, d: 1'b1, rel: 700, len: 300, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 200, len: 100, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b1, rel: 0, len: 50, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b1, rel: 0, len: 800, evict: 1'b0});
      directed_q.push_back('{flow: 0, d: 1'b0, rel: 0, len: 0, evict: 1'b1});
      count = 0;
    end
    // Overlapping segments that carry other bytes, on flows of different engines at once: inside
    // one range, over two ranges and the hole between them, from a hole filler, with equal bytes
    // and with changed bytes outside the overlap only
    if (test == "conflict_one") begin
      push_directed(0, 300, 200, 0, 0);
      push_directed(0, 350, 100, 0, 100);
      push_directed(0, 0, 300, 0, 0);
      want_conflicts = 1;
      count = 0;
    end
    // A flow that waits for its compare must not hold up another flow of the same engine
    if (test == "park_load" || test == "park_full" || test == "share" || test == "ack_hole" ||
        test == "cmp_burst" || test == "drain_fill" || test == "load_lost") begin
      count = 0;
    end
    if (test == "overtake") begin
      push_directed(0, 300, 200, 0, 0);
      push_directed(4, 300, 200, 0, 0);
      push_directed(0, 350, 100, 0, 100);
      push_directed(0, 0, 300, 0, 0);
      push_directed(4, 0, 300, 0, 0);
      want_conflicts = 1;
      count = 0;
    end
    if (test == "conflict_span") begin
      push_directed(0, 300, 100, 0, 0);
      push_directed(0, 500, 100, 0, 0);
      push_directed(1, 1000, 100, 0, 0);
      push_directed(1, 1200, 100, 0, 0);
      push_directed(0, 350, 200, 10, 190);
      push_directed(1, 1050, 200, 0, 200);
      push_directed(0, 0, 300, 0, 0);
      push_directed(1, 0, 1000, 0, 0);
      want_conflicts = 2;
      count = 0;
    end
    if (test == "conflict_lead") begin
      push_directed(0, 300, 200, 0, 0);
      push_directed(1, 300, 100, 0, 0);
      push_directed(0, 0, 400, 320, 360);
      push_directed(1, 200, 150, 0, 150);
      push_directed(1, 0, 200, 0, 0);
      want_conflicts = 2;
      count = 0;
    end
    if (test == "conflict_equal") begin
      push_directed(0, 300, 200, 0, 0);
      push_directed(1, 300, 100, 0, 0);
      push_directed(0, 350, 100, 0, 0);
      push_directed(1, 350, 100, 50, 100);
      push_directed(0, 0, 400, 0, 0);
      push_directed(1, 0, 300, 0, 0);
      want_conflicts = 0;
      count = 0;
    end
    if (cmp_fail) begin
      want_conflicts = 0;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    reset_now = 1'b0;
    rst_n <= 1'b1;
    to_send = count;
    last_progress = cycle;

    if (test == "many" || test == "many_live") begin
      many_fill();
    end
    if (test == "park_load") begin
      park_load();
    end
    if (test == "park_full") begin
      park_full();
    end
    if (test == "share") begin
      share_fill();
    end
    if (test == "ack_hole") begin
      ack_hole();
    end
    if (test == "cmp_burst") begin
      cmp_burst();
    end
    if (test == "drain_fill") begin
      drain_fill();
    end
    if (test == "load_lost") begin
      load_lost();
    end

    fork
      begin
        while (to_send != 0) begin
          repeat ($urandom_range(50, 300)) @(posedge clk);
          if (test == "drain" || load_fail_pct != 0 || sb_wb_err_pct != 0) begin
            drain_flow($urandom_range(0, active_flows - 1), $urandom_range(0, 1));
          end else if (test == "drain_all") begin
            drain_all();
          end else if (test == "many" || test == "many_live") begin
            drain_some();
          end else if (test == "reset" && $urandom_range(0, 3) == 0) begin
            reset_mid_traffic();
          end
        end
      end
      begin
        while (to_send != 0 || directed_q.size() != 0) begin
          @(posedge clk);
          if (cycle - last_progress > WATCHDOG) begin
            $error("tb_reasm: no return item for %0d cycles while sending, %0d of %0d retired",
                   WATCHDOG, returned, sent_items);
            errors++;
            break;
          end
        end
        repeat (200) @(posedge clk);
        // Abandon what is still buffered, so every frame and retire comes back
        flushing = 1'b1;
        while (bufs_used != 0 && cycle - last_progress < WATCHDOG) begin
          @(posedge clk);
          if (test == "many" || test == "many_live") begin
            drain_some();
          end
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
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (exp_q[flow].size() != 0) begin
        $error("tb_reasm: flow %0d still expects %0d return items", flow, exp_q[flow].size());
        errors++;
      end
    end
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (exp_evt[flow].size() != 0) begin
        $error("tb_reasm: flow %0d still expects %0d conflict events", flow, exp_evt[flow].size());
        errors++;
      end
    end
    if (test == "reset" ? conflict_counts > conflicts : conflict_counts != conflicts) begin
      $error("tb_reasm: %0d conflicts, counted %0d", conflicts, conflict_counts);
      errors++;
    end
    if (test == "park_load" && (phase_done[1] >= phase_done[0] || parked_items == 0 ||
                                sb_reads == 0)) begin
      $error("tb_reasm: flow 4 done at cycle %0d, flow 0 at %0d, %0d items parked, %0d reads",
             phase_done[1], phase_done[0], parked_items, sb_reads);
    end
    if (test == "park_full" && (parked_items <= u_dut.PARK_DEPTH || park_full_waits == 0)) begin
      $error("tb_reasm: the park memory never filled (%0d items parked, %0d cycles waiting)",
             parked_items, park_full_waits);
      errors++;
    end
    if (test == "overtake" && done_at[4] >= done_at[0]) begin
      $error("tb_reasm: flow 4 was done at cycle %0d, after flow 0 at %0d", done_at[4], done_at[0]);
      errors++;
    end
    if (want_conflicts >= 0 && conflicts != want_conflicts) begin
      $error("tb_reasm: the test made %0d conflicts, not %0d", conflicts, want_conflicts);
      errors++;
    end
    // Every block back in the pool, every copied segment retired
    if (test != "reset" && sb_taken.size() != blocks_lost) begin
      $error("tb_reasm: %0d blocks never freed, %0d left behind by lost loads", sb_taken.size(),
             blocks_lost);
      errors++;
    end
    if ((test == "drain" || test == "drain_all" || test == "many") && drains_buffered == 0) begin
      $error("tb_reasm: no drain of a flow with buffered data");
      errors++;
    end
    if ((test == "many" || test == "many_live") && peak_buffered < 300) begin
      $error("tb_reasm: at most %0d directions buffered at once, not 300", peak_buffered);
      errors++;
    end
    // The blocks that only an unreadable block named stay allocated, every other block is back,
    // and only the unreadable record left its charge
    if (test == "load_lost") begin
      bit left_wrong;
      left_wrong = loads_lost != 5 || sb_taken.size() != lost_left.size() ||
          sb_kept_charge.size() != lost_uncharged.size();
      foreach (lost_left[b]) left_wrong = left_wrong || !sb_taken.exists(b);
      foreach (lost_uncharged[b]) left_wrong = left_wrong || !sb_kept_charge.exists(b);
      if (left_wrong) begin
        $error("tb_reasm: %0d loads lost, %0d blocks allocated and %0d freed without charge, want 5, %0d and %0d",
               loads_lost, sb_taken.size(), sb_kept_charge.size(), lost_left.size(),
               lost_uncharged.size());
        foreach (sb_taken[b]) begin
          if (!lost_left.exists(b)) $display("tb_reasm: block %0d still allocated", b);
        end
        errors++;
      end
    end
    if (load_fail_pct != 0 && loads_lost == 0) begin
      $error("tb_reasm: no record load failed");
      errors++;
    end
    if (sb_wb_err_pct != 0 && drains_lost == 0) begin
      $error("tb_reasm: no write-back failed");
      errors++;
    end
    for (int frame = 0; frame < FRAMES; frame++) begin
      if (async_retire[frame]) begin
        $error("tb_reasm: copied frame %0d never retired", frame);
        errors++;
        break;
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
    // Gap records are counted by mly_out, not here
    if (gap_counts != 0) begin
      $error("tb_reasm: %0d gap records counted by the unit", gap_counts);
      errors++;
    end
    // At a reset the model has counted the drops of items that the unit never took
    if (test == "reset" ? (range_counts > range_drops || quota_counts > quota_drops) :
        (range_counts != range_drops || quota_counts != quota_drops)) begin
      $error("tb_reasm: drops %0d and %0d, counted %0d and %0d", range_drops, quota_drops,
             range_counts, quota_counts);
      errors++;
    end
    if (test != "reset" && evict_counts != evicts) begin
      $error("tb_reasm: %0d evictions found buffered data, %0d counted", evicts, evict_counts);
      errors++;
    end
    if (test == "evict" && (evicts != 2 || sb_record_allocs != 2)) begin
      $error("tb_reasm: %0d evictions with data and %0d records, two of each expected", evicts,
             sb_record_allocs);
      errors++;
    end
    // A segment dropped at the quota before any decision is not an out-of-order drop
    if (test != "reset" && ooo_drop_counts != range_drops + quota_drops - quota_settles) begin
      $error("tb_reasm: %0d out-of-order drops counted, %0d expected", ooo_drop_counts,
             range_drops + quota_drops - quota_settles);
      errors++;
    end
    if (test != "reset" && expired_counts != expired) begin
      $error("tb_reasm: %0d holes expired, %0d counted", expired, expired_counts);
      errors++;
    end
    $display("tb_reasm: %s items %0d retired %0d gaps %0d inserts %0d releases %0d drops %0d %0d",
             test, sent_items, returned, gaps_seen, inserts, releases, range_drops, quota_drops);
    $display("tb_reasm: holes expired %0d, %0d segments dropped at the quota from the lowest range",
             expired, quota_settles);
    $display("tb_reasm: %0d drains of buffered flows, %0d write-backs lost, %0d loads lost, %0d record reads, at most %0d directions buffered",
             drains_buffered, drains_lost, loads_lost, sb_reads, peak_buffered);
    $display("tb_reasm: blocks %0d allocated %0d refused, %0d copies %0d failed, %0d block records %0d gaps",
             sb_allocs, sb_refused, sb_writes, sb_errors, seg_records, bad_gaps);
    $display("tb_reasm: %0d reassembly records, %0d record and index writes", sb_record_allocs,
             sb_meta_writes);
    $display("tb_reasm: %0d lone FINs kept with a range", lone_fins);
    if (lone_fin_pct != 0 && lone_fins == 0) begin
      $error("tb_reasm: no lone FIN met the end of a range");
      errors++;
    end
    $display("tb_reasm: hand-backs %0d taken %0d refused, drains %0d, resets %0d", handbacks_taken,
             handbacks_refused, drains, resets);
    $display("tb_reasm: %0d segments compared, %0d compare reads %0d failed, %0d conflicts, %0d events",
             compares, sb_compares, sb_cmp_errors, conflicts, events_seen);
    if (test == "ninth" && (range_drops != 1 || inserts != 10)) begin
      $error("tb_reasm: the ninth range was not dropped once (%0d drops, %0d inserts)", range_drops,
             inserts);
      errors++;
    end
    if (test == "quota_fill" && (refusals != 1 || releases == 0)) begin
      $error("tb_reasm: %0d segments refused at the quota, %0d ranges released", refusals, releases);
      errors++;
    end
    if (errors == 0 && sent_items > count / 4) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog for every test, directed ones included, whose waits have none of their own
  always @(posedge clk) begin
    if (rst_n && sent_items != returned && cycle - last_progress > 20 * WATCHDOG) begin
      $fatal(1, "tb_reasm: watchdog: no return item for %0d cycles, %0d of %0d retired",
             20 * WATCHDOG, returned, sent_items);
    end
  end

endmodule
