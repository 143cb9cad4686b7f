// Unit testbench of mly_out
module tb_out;
  import mly_pkg::*;

  localparam int unsigned PRODUCERS = NUM_ENGINES;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned PRODUCER_WINDOW = 12;
  localparam int unsigned MARK_MAX = QUEUE_DEPTH - PRODUCERS * PRODUCER_WINDOW;
  localparam int unsigned SEG_BLOCKS = 64;
  localparam int unsigned SEG_BAD_BLOCKS = 8;
  localparam longint WATCHDOG_CYCLES = 1000000;

  // Memory behind one read port: frames or blocks of bytes, reads answered in order
  class mem_model;
    string name;
    byte unsigned bytes[int][];
    int lat_min = 1;
    int lat_max = 1;
    int bubble_pct = 0;
    // Cycles spent walking to the first beat, as a store that follows cell links would
    bit walk = 0;
    int id_q[$];
    int first_q[$];
    int beats_q[$];
    logic [7:0] tag_q[$];
    longint ready_q[$];
    int beat_index = 0;
    longint last_ready = 0;
    int pending[int];
    int errors = 0;
    // Reads of these ids fail on one beat, chosen at acceptance
    bit bad[int];
    int err_beat_q[$];

    function new(string n);
      name = n;
    endfunction

    function void clear();
      id_q.delete();
      first_q.delete();
      beats_q.delete();
      tag_q.delete();
      ready_q.delete();
      err_beat_q.delete();
      pending.delete();
      beat_index = 0;
      last_ready = 0;
    endfunction

    function void accept(int id, int first, int beats, logic [7:0] tag, longint now);
      longint ready;
      if (!bytes.exists(id)) begin
        $write("ERROR: ");
        $display("%s: read of unknown id %0d", name, id);
        errors++;
        return;
      end
      if (beats == 0 || (first + beats) * 64 > bytes[id].size()) begin
        $write("ERROR: ");
        $display("%s: read beyond id %0d (first %0d beats %0d size %0d)", name, id, first, beats,
                 bytes[id].size());
        errors++;
      end
      ready = now + $urandom_range(lat_max, lat_min);
      if (ready < last_ready) ready = last_ready;
      if (walk) ready += first;
      last_ready = ready;
      id_q.push_back(id);
      first_q.push_back(first);
      beats_q.push_back(beats);
      tag_q.push_back(tag);
      ready_q.push_back(ready);
      err_beat_q.push_back(bad.exists(id) ? $urandom_range(beats - 1) : -1);
      pending[id] = (pending.exists(id) ? pending[id] : 0) + beats;
    endfunction

    // One response beat for cycle now, if one is due
    function bit respond(longint now, output ps_rd_rsp_t rsp, output bit err);
      int id;
      int base;
      rsp = '0;
      err = 0;
      if (id_q.size() == 0 || ready_q[0] > now) return 0;
      if ($urandom_range(99) < bubble_pct) return 0;
      id   = id_q[0];
      base = (first_q[0] + beat_index) * 64;
      for (int b = 0; b < 64; b++) begin
        rsp.data[b*8+:8] = (base + b < bytes[id].size()) ? bytes[id][base+b] : 8'hee;
      end
      rsp.tag = tag_q[0];
      rsp.last = (beat_index + 1 == beats_q[0]);
      err = beat_index == err_beat_q[0];
      if (err) begin
        for (int b = 0; b < 64; b++) rsp.data[b*8+:8] = 8'($urandom);
      end
      pending[id]--;
      if (rsp.last) begin
        void'(id_q.pop_front());
        void'(first_q.pop_front());
        void'(beats_q.pop_front());
        void'(tag_q.pop_front());
        void'(ready_q.pop_front());
        void'(err_beat_q.pop_front());
        beat_index = 0;
      end else begin
        beat_index++;
      end
      return 1;
    endfunction

    function bit busy(int id);
      return pending.exists(id) && pending[id] != 0;
    endfunction
  endclass

  // One predicted record
  class exp_rec;
    out_hdr_t hdr;
    int dest;
    int producer;
    longint accepted;
    byte unsigned payload[$];
    int beats;
    int cells;
    int frame;
    bit free_frame;
    int block_free;
    bit silent;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic [PRODUCERS-1:0] od_valid;
  logic [PRODUCERS-1:0] od_ready;
  odesc_t [PRODUCERS-1:0] od;
  logic [NUM_QUEUES-1:0] queue_full;
  logic [NUM_QUEUES-1:0] queue_pace;
  logic ps_req_valid;
  logic ps_req_ready;
  ps_rd_req_t ps_req;
  logic ps_rsp_valid;
  ps_rd_rsp_t ps_rsp;
  logic ps_free_valid;
  logic ps_free_ready;
  ps_free_t ps_free;
  logic sb_req_valid;
  logic sb_req_ready;
  ps_rd_req_t sb_req;
  logic [BLOCK_W-1:0] sb_req_block;
  logic sb_req_free;
  logic sb_rsp_valid;
  ps_rd_rsp_t sb_rsp;
  logic sb_rsp_err;
  logic tvalid;
  logic tready;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  out_hdr_t tuser;
  logic [QUEUE_W-1:0] tdest;
  logic credit_valid;
  logic [QUEUE_W-1:0] credit_queue;
  logic [15:0] credit_beats;
  logic [PRODUCERS-1:0] skip_valid;
  logic [PRODUCERS-1:0][QUEUE_W-1:0] skip_queue;
  logic [PRODUCERS-1:0][SKIP_BYTES_W-1:0] skip_bytes;
  logic evt_valid;
  logic evt_ready;
  event_t evt;
  cnt_inc_t cnt_inc;

  always #5 clk = !clk;

  mly_out #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PRODUCER_WINDOW(PRODUCER_WINDOW)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_od_valid     (od_valid),
      .o_od_ready     (od_ready),
      .i_od           (od),
      .o_queue_full   (queue_full),
      .o_queue_pace   (queue_pace),
      .o_ps_req_valid (ps_req_valid),
      .i_ps_req_ready (ps_req_ready),
      .o_ps_req       (ps_req),
      .i_ps_rsp_valid (ps_rsp_valid),
      .i_ps_rsp       (ps_rsp),
      .o_ps_free_valid(ps_free_valid),
      .i_ps_free_ready(ps_free_ready),
      .o_ps_free      (ps_free),
      .o_sb_req_valid (sb_req_valid),
      .i_sb_req_ready (sb_req_ready),
      .o_sb_req       (sb_req),
      .o_sb_req_block (sb_req_block),
      .o_sb_req_free  (sb_req_free),
      .i_sb_rsp_valid (sb_rsp_valid),
      .i_sb_rsp       (sb_rsp),
      .i_sb_rsp_err   (sb_rsp_err),
      .o_tvalid       (tvalid),
      .i_tready       (tready),
      .o_tdata        (tdata),
      .o_tkeep        (tkeep),
      .o_tlast        (tlast),
      .o_tuser        (tuser),
      .o_tdest        (tdest),
      .i_credit_valid (credit_valid),
      .i_credit_queue (credit_queue),
      .i_credit_beats (credit_beats),
      .i_skip_valid   (skip_valid),
      .i_skip_queue   (skip_queue),
      .i_skip_bytes   (skip_bytes),
      .o_evt_valid    (evt_valid),
      .i_evt_ready    (evt_ready),
      .o_evt          (evt),
      .o_cnt_inc      (cnt_inc)
  );

  // Run settings
  string test_name;
  int unsigned seed;
  int records_target;
  int max_cycles;
  int prod_pct;
  int tready_pct;
  int ps_ready_pct;
  int free_ready_pct;
  int one_beat;
  int sweep;
  int gap_pct;
  int zero_pct;
  int seg_pct;
  int seg_free_pct;
  int seg_err_pct;
  int pair_pct;
  int big_pct;
  int host_buf;
  int return_pct;
  // Producers that hold segment records while their queue asks for pacing, as the engines do
  bit pace_mode;
  bit pace_all;
  exp_rec pace_hold[PRODUCERS];
  odesc_t pace_desc[PRODUCERS];
  longint pace_waits;
  longint pace_skips;
  int starve_queue;
  longint starve_from;
  longint starve_to;
  int resets;
  int queue_count;

  // State
  mem_model ps;
  mem_model sb;
  exp_rec expect_q[NUM_QUEUES][PRODUCERS][$];
  exp_rec offer[PRODUCERS];
  exp_rec pair_next[PRODUCERS];
  int errors = 0;
  longint cycle = 0;
  int issued = 0;
  int received = 0;
  int beats_out = 0;
  int skipped[NUM_QUEUES];

  // Blocks handed to the unit with a free, and segment records whose read fails
  int block_handoff[int];
  int block_frees = 0;
  int segment_failed = 0;

  // Free-only descriptors in place of skipped segment records that return their block, at most
  // two per producer and queue while the queue's flag stays high, as an engine sends them
  bit free_only = 0;
  int free_only_used[PRODUCERS][NUM_QUEUES];
  int free_only_sent = 0;

  // Overflow events: the bytes of every skip must come back in events of their queue, and the
  // queue's flag must have been low for the settling time since its previous event
  localparam int unsigned EVT_SETTLE = 16;
  longint skipped_bytes[NUM_QUEUES];
  longint event_bytes[NUM_QUEUES];
  int quiet[NUM_QUEUES];
  bit settled[NUM_QUEUES];
  int events = 0;
  int evt_ready_pct = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (quiet[q]) quiet[q] = 0;
      foreach (settled[q]) settled[q] = 0;
    end else begin
      if (evt_valid && evt_ready) begin
        int q;
        q = int'(evt.body.offset);
        events++;
        if (evt.body.etype != EVT_QUEUE_OVERFLOW || evt.body.offset >= 64'(NUM_QUEUES) ||
            evt.body.len == 0) begin
          $display("ERROR at %0d: bad overflow event type %0d queue %0d bytes %0d", cycle,
                   evt.body.etype, evt.body.offset, evt.body.len);
          errors++;
        end else begin
          if (!settled[q]) begin
            $display("ERROR at %0d: overflow event of queue %0d without %0d quiet cycles before it",
                     cycle, q, EVT_SETTLE);
            errors++;
          end
          settled[q] = 0;
          event_bytes[q] += longint'(evt.body.len);
        end
      end
      foreach (quiet[q]) begin
        quiet[q] = queue_full[q] ? 0 : quiet[q] + 1;
        if (quiet[q] >= int'(EVT_SETTLE)) settled[q] = 1;
      end
    end
  end
  int sent_per_queue[NUM_QUEUES];
  int cells_free;
  bit cell_used[PS_CELLS];
  int frame_alloc[PS_CELLS];
  int frame_cells[PS_CELLS];
  bit frame_freeable[PS_CELLS];
  int frame_dest[PS_CELLS];
  bit frame_live[PS_CELLS];
  int model_cells[NUM_QUEUES];
  int model_total;
  int model_pending[NUM_QUEUES];
  int host_credit[NUM_QUEUES];
  int host_return[NUM_QUEUES];
  int credit_unsent[NUM_QUEUES];
  longint last_accept[NUM_QUEUES];
  int sweep_next = 0;
  int seq = 0;
  exp_rec cur;
  int cur_beat = 0;
  out_hdr_t cur_hdr;
  int cur_dest;
  longint last_progress = 0;
  int full_seen[NUM_QUEUES];
  int cell_full_seen = 0;
  int lat_min = 1 << 30;
  int lat_max = 0;
  longint lat_sum = 0;
  int lat_count = 0;
  longint rate_start = 0;
  int rate_records = 0;
  int rate_beats = 0;
  int rate_other = 0;
  int rate_store_beats = 0;
  int wait_now[PRODUCERS];
  int wait_max = 0;
  bit draining = 0;
  bit first_after_reset = 0;
  int reset_accept_checks = 0;
  int mark_arg;

  // Engines decide a record some cycles before they offer it, so they may see an old flag
  int late_cycles = 0;
  logic [NUM_QUEUES-1:0] flag_history[$];
  logic [NUM_QUEUES-1:0] seen_full;
  int late_accepts = 0;

  function automatic int pick_queue(logic [15:0] h2);
    int qc;
    qc = (queue_count > 16) ? 16 : queue_count;
    return (int'(h2) * qc) >> 16;
  endfunction

  function automatic int ceil64(int n);
    return (n + 63) / 64;
  endfunction

  // Frame allocation in the packet-store model
  function automatic int alloc_frame(int len);
    int frame;
    int n;
    n = ceil64(len);
    if (n > cells_free) return -1;
    for (int tries = 0; tries < 64; tries++) begin
      frame = $urandom_range(PS_CELLS - 1);
      if (!cell_used[frame]) begin
        cell_used[frame]   = 1;
        frame_alloc[frame] = n;
        cells_free -= n;
        ps.bytes[frame] = new[n * 64];
        for (int b = 0; b < n * 64; b++) ps.bytes[frame][b] = (b < len) ? 8'($urandom) : 8'hdd;
        return frame;
      end
    end
    return -1;
  endfunction

  function automatic void release_frame(int frame);
    cell_used[frame] = 0;
    cells_free += frame_alloc[frame];
    ps.bytes.delete(frame);
  endfunction

  // Cells a record holds until its frame is freed
  function automatic int record_cells(exp_rec r, odesc_t d);
    int span;
    if (!d.free_frame || d.src == OSRC_SEGMENT) return 0;
    span = (d.src == OSRC_STORE) ? int'(d.byte_offset) + r.payload.size() : 0;
    return (span == 0) ? 1 : ceil64(span);
  endfunction

  // A new record for producer p, with its predicted output
  function automatic exp_rec make_record(int p, output odesc_t d, input exp_rec base);
    exp_rec r;
    int kind;
    int flen;
    int bo;
    int len;
    int frame;
    r = new;
    r.block_free = -1;
    d = '0;
    d.hdr.flow_id = {$urandom, $urandom};
    d.hdr.dir = 1'($urandom);
    d.hdr.offset = {$urandom, $urandom};
    d.hdr.ts = {8'(p), 24'(0), 32'(seq)};
    seq++;
    d.hdr.flags = 8'($urandom);
    d.hdr.err = perr_e'(5'($urandom_range(16)));
    d.h2_low = 16'($urandom);
    if (base != null) begin
      // Second record of a frame, same flow
      d.h2_low = base.hdr.offset[15:0];
    end
    kind = $urandom_range(99);
    if (base == null && kind < gap_pct) begin
      d.hdr.rtype = REC_GAP;
      d.hdr.len = $urandom;
      d.src = (kind % 2 == 0) ? OSRC_NONE : OSRC_STORE;
      d.byte_offset = FLEN_W'($urandom_range(2047));
      d.store_cell = PS_CELL_W'($urandom);
    end else if (base == null && kind < gap_pct + seg_pct) begin
      d.hdr.rtype = REC_DATA;
      d.src = OSRC_SEGMENT;
      d.block = BLOCK_W'($urandom_range(SEG_BLOCKS - 1));
      if (seg_err_pct > 0 && $urandom_range(99) < seg_err_pct) begin
        d.block = BLOCK_W'(SEG_BLOCKS + $urandom_range(SEG_BAD_BLOCKS - 1));
      end
      bo = $urandom_range(255);
      d.byte_offset = FLEN_W'(bo);
      len = $urandom_range(256 - bo);
      d.hdr.len = len;
      for (int b = 0; b < len; b++) r.payload.push_back(sb.bytes[int'(d.block)][bo+b]);
      // Only a record that reads its block can return it
      if (seg_free_pct > 0 && len > 0 && $urandom_range(99) < seg_free_pct) begin
        d.free_frame = 1'b1;
        r.block_free = int'(d.block);
      end
    end else begin
      if (base != null) begin
        frame = base.frame;
        flen = ps.bytes[frame].size();
        bo = $urandom_range(flen - 1);
      end else begin
        if (one_beat) begin
          flen = 64;
        end else if ($urandom_range(99) < big_pct) begin
          flen = $urandom_range(2048, 1200);
        end else begin
          flen = $urandom_range(1518, 60);
        end
        frame = alloc_frame(flen);
        if (frame < 0) return null;
        flen = ceil64(flen) * 64;
        if (sweep) begin
          bo = (sweep_next % 64) + 64 * $urandom_range((flen - 1 - sweep_next % 64) / 64);
          sweep_next++;
        end else begin
          bo = $urandom_range(flen - 1);
        end
      end
      if (one_beat) begin
        bo  = $urandom_range(63);
        len = $urandom_range(64 - bo, 1);
      end else if (base == null && $urandom_range(99) < zero_pct) begin
        len = 0;
      end else begin
        len = $urandom_range(flen - bo, 1);
        if ($urandom_range(3) == 0) len = $urandom_range((flen - bo) < 130 ? flen - bo : 130, 1);
      end
      d.hdr.rtype = ($urandom_range(9) == 0) ? REC_HEADER : REC_DATA;
      d.hdr.len = len;
      d.src = OSRC_STORE;
      d.store_cell = PS_CELL_W'(frame);
      d.byte_offset = FLEN_W'(bo);
      d.free_frame = 1'b1;
      for (int b = 0; b < len; b++) r.payload.push_back(ps.bytes[frame][bo+b]);
      r.frame = frame;
    end
    if (d.hdr.rtype == REC_GAP && d.src == OSRC_STORE) begin
      // A gap that also releases a frame it never reads
      frame = alloc_frame(64);
      if (frame < 0) return null;
      d.store_cell = PS_CELL_W'(frame);
      d.free_frame = 1'b1;
      r.frame = frame;
    end
    r.hdr = d.hdr;
    if (d.src == OSRC_SEGMENT && sb.bad.exists(int'(d.block)) && r.payload.size() != 0) begin
      // A failed read leaves as a gap of the same offset and length
      r.hdr.rtype = REC_GAP;
      r.payload.delete();
    end
    r.producer = p;
    r.dest = pick_queue(d.h2_low);
    r.beats = (r.payload.size() == 0) ? 1 : ceil64(r.payload.size());
    r.free_frame = d.free_frame && d.src != OSRC_SEGMENT;
    r.cells = record_cells(r, d);
    return r;
  endfunction

  odesc_t offer_desc[PRODUCERS];
  odesc_t pair_desc [PRODUCERS];

  // Reset of the testbench state that lives with the unit
  task automatic clear_state();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int p = 0; p < PRODUCERS; p++) expect_q[q][p].delete();
      model_cells[q]   = 0;
      model_pending[q] = 0;
      host_credit[q]   = 0;
      host_return[q]   = 0;
      credit_unsent[q] = host_buf;
      last_accept[q]   = 0;
    end
    for (int c = 0; c < PS_CELLS; c++) begin
      if (cell_used[c]) release_frame(c);
      frame_live[c] = 0;
      frame_freeable[c] = 0;
    end
    model_total = 0;
    for (int p = 0; p < PRODUCERS; p++) begin
      offer[p] = null;
      pair_next[p] = null;
      pace_hold[p] = null;
      wait_now[p] = 0;
    end
    ps.clear();
    sb.clear();
    block_handoff.delete();
    cur = null;
    cur_beat = 0;
    od_valid = '0;
    ps_rsp_valid = 1'b0;
    sb_rsp_valid = 1'b0;
    sb_rsp_err = 1'b0;
    credit_valid = 1'b0;
  endtask

  function automatic int mark_eff();
    return (int'(cfg.queue_mark) > MARK_MAX) ? MARK_MAX : int'(cfg.queue_mark);
  endfunction

  function automatic bit all_done();
    if (cur != null) return 0;
    for (int q = 0; q < NUM_QUEUES; q++)
    for (int p = 0; p < PRODUCERS; p++) if (expect_q[q][p].size() != 0) return 0;
    for (int p = 0; p < PRODUCERS; p++)
    if (offer[p] != null || pair_next[p] != null || pace_hold[p] != null) return 0;
    for (int c = 0; c < PS_CELLS; c++) if (frame_live[c]) return 0;
    foreach (block_handoff[b]) if (block_handoff[b] != 0) return 0;
    return 1;
  endfunction

  // One cycle of every model, run at the falling edge on the outputs of this cycle
  task automatic step();
    ps_rd_rsp_t rsp;
    bit rsp_err;
    bit in_starve;

    // Fill flags against the cells and descriptors charged so far
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit cell_cond;
      cell_cond = model_cells[q] >= int'(cfg.queue_cell_limit) ||
          model_total >= int'(cfg.total_cell_limit);
      if (cell_cond && !queue_full[q]) begin
        $write("ERROR at %0d: ", cycle);
        $display("queue %0d not full with %0d cells (total %0d)", q, model_cells[q], model_total);
        errors++;
      end
      if (queue_full[q] && !cell_cond && model_pending[q] < mark_eff()) begin
        $write("ERROR at %0d: ", cycle);
        $display("queue %0d full with %0d records pending", q, model_pending[q]);
        errors++;
      end
      if (queue_full[q]) full_seen[q]++;
      if (queue_full[q] && cell_cond && model_pending[q] < mark_eff()) cell_full_seen++;
    end

    // A free-only entry leaves its queue at its grant, since it sends nothing
    if (dut.rd_valid && dut.rd.entry.src == OSRC_FREE) model_pending[int'(dut.rd.dest)]--;
    for (int q = 0; q < NUM_QUEUES; q++)
    if (!queue_full[q]) for (int p = 0; p < PRODUCERS; p++) free_only_used[p][q] = 0;

    // Flags as the producers saw them when they decided
    flag_history.push_front(queue_full);
    if (flag_history.size() > late_cycles + 1) void'(flag_history.pop_back());
    seen_full  = flag_history[flag_history.size()-1];

    // Producers
    skip_valid = '0;
    skip_queue = '0;
    skip_bytes = '0;
    evt_ready  = $urandom_range(99) < evt_ready_pct;
    for (int p = 0; p < PRODUCERS; p++) begin
      if (offer[p] == null && (!draining || pair_next[p] != null || pace_hold[p] != null)) begin
        exp_rec r;
        odesc_t d;
        bit chosen;
        chosen = 0;
        if (pace_hold[p] != null) begin
          pace_waits++;
          if (!queue_pace[pace_hold[p].dest]) begin
            offer[p] = pace_hold[p];
            offer_desc[p] = pace_desc[p];
            pace_hold[p] = null;
            chosen = 1;
          end
        end else if (pair_next[p] != null) begin
          // The second record of a frame follows the first whatever the flag, as an engine
          // emitting two records for one segment would, so it uses the engine's reserved slot
          offer[p] = pair_next[p];
          offer_desc[p] = pair_desc[p];
          pair_next[p] = null;
        end else if ((first_after_reset && p == 0) || ($urandom_range(
                99
            ) < prod_pct && issued < records_target)) begin
          r = make_record(p, d, null);
          if (r != null) begin
            if (d.src == OSRC_STORE && d.hdr.rtype != REC_GAP && $urandom_range(
                    99
                ) < pair_pct && r.payload.size() > 0) begin
              // A header record that leaves the frame to the data record after it
              exp_rec second;
              odesc_t d2;
              d.free_frame = 1'b0;
              r.free_frame = 1'b0;
              r.cells = 0;
              second = make_record(p, d2, r);
              d.h2_low = d2.h2_low;
              r.dest = pick_queue(d.h2_low);
              pair_next[p] = second;
              pair_desc[p] = d2;
            end
            offer[p] = r;
            offer_desc[p] = d;
            issued++;
            chosen = 1;
            if (pace_mode && (d.src == OSRC_SEGMENT || pace_all) && queue_pace[r.dest]) begin
              pace_hold[p] = r;
              pace_desc[p] = d;
              offer[p] = null;
              chosen = 0;
            end
          end
        end
        if (chosen) begin
          // Engines offer nothing to a queue over its mark
          if (offer[p] != null && seen_full[offer[p].dest]) begin
            if (pace_mode && (offer_desc[p].src == OSRC_SEGMENT || pace_all)) pace_skips++;
            skipped[offer[p].dest]++;
            skip_valid[p] = 1'b1;
            skip_queue[p] = QUEUE_W'(offer[p].dest);
            skip_bytes[p] = (offer_desc[p].hdr.rtype == REC_DATA) ?
                SKIP_BYTES_W'(offer_desc[p].hdr.len) : '0;
            skipped_bytes[offer[p].dest] += longint'(skip_bytes[p]);
            if (offer_desc[p].src == OSRC_STORE ||
                (offer_desc[p].free_frame && offer_desc[p].src != OSRC_SEGMENT)) begin
              release_frame(int'(offer_desc[p].store_cell));
            end
            pair_next[p] = null;
            if (free_only && offer_desc[p].src == OSRC_SEGMENT && offer_desc[p].free_frame &&
                free_only_used[p][offer[p].dest] < 2) begin
              exp_rec f;
              f = new;
              f.dest = offer[p].dest;
              f.producer = p;
              f.block_free = int'(offer_desc[p].block);
              f.frame = -1;
              f.silent = 1;
              offer_desc[p].hdr.len = '0;
              offer_desc[p].byte_offset = '0;
              offer_desc[p].src = OSRC_FREE;
              f.hdr = offer_desc[p].hdr;
              offer[p] = f;
              free_only_used[p][f.dest]++;
            end else begin
              offer[p] = null;
            end
          end
        end
      end
      od_valid[p] = offer[p] != null;
      od[p] = (offer[p] != null) ? offer_desc[p] : odesc_t'('0);
      if (first_after_reset && p == 0 && od_valid[p]) begin
        reset_accept_checks++;
        if (!od_ready[p]) begin
          $write("ERROR at %0d: ", cycle);
          $display("descriptor in the first cycle after reset not accepted");
          errors++;
        end
      end
      wait_now[p] = (od_valid[p] && !od_ready[p]) ? wait_now[p] + 1 : 0;
      if (wait_now[p] > wait_max) wait_max = wait_now[p];
      if (od_valid[p] && od_ready[p]) begin
        exp_rec r;
        r = offer[p];
        r.accepted = cycle;
        if (queue_full[r.dest]) late_accepts++;
        if (r.silent) free_only_sent++;
        else expect_q[r.dest][p].push_back(r);
        model_pending[r.dest]++;
        model_cells[r.dest] += r.cells;
        model_total += r.cells;
        if (offer_desc[p].src == OSRC_STORE || r.free_frame) frame_live[r.frame] = 1;
        if (r.block_free >= 0) begin
          block_handoff[r.block_free] = (block_handoff.exists(r.block_free) ?
                                         block_handoff[r.block_free] : 0) + 1;
          if (r.hdr.rtype == REC_GAP) segment_failed++;
        end else if (offer_desc[p].src == OSRC_SEGMENT && r.hdr.rtype == REC_GAP) begin
          segment_failed++;
        end
        if (r.free_frame) begin
          frame_freeable[r.frame] = 1;
          frame_dest[r.frame] = r.dest;
          frame_cells[r.frame] = r.cells;
        end
        offer[p] = null;
      end
    end
    first_after_reset = 0;

    // Packet-store and segment requests
    ps_req_ready = $urandom_range(99) < ps_ready_pct;
    if (ps_req_valid && ps_req_ready) begin
      if (!frame_live[int'(ps_req.store_cell)]) begin
        $write("ERROR at %0d: ", cycle);
        $display("read of frame %0d that is not held", ps_req.store_cell);
        errors++;
      end
      ps.accept(int'(ps_req.store_cell), int'(ps_req.first_beat), int'(ps_req.beats), ps_req.tag,
                cycle);
    end
    sb_req_ready = $urandom_range(99) < ps_ready_pct;
    if (sb_req_valid && sb_req_ready) begin
      sb.accept(int'(sb_req_block), int'(sb_req.first_beat), int'(sb_req.beats), sb_req.tag, cycle);
      if (sb_req_free) begin
        int b;
        b = int'(sb_req_block);
        if (!block_handoff.exists(b) || block_handoff[b] == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("free of block %0d that was not handed over", b);
          errors++;
        end else begin
          block_handoff[b]--;
          block_frees++;
        end
      end
    end
    ps_rsp_valid = ps.respond(cycle, rsp, rsp_err);
    ps_rsp = rsp;
    if (ps_rsp_valid) rate_store_beats++;
    sb_rsp_valid = sb.respond(cycle, rsp, rsp_err);
    sb_rsp = rsp;
    sb_rsp_err = sb_rsp_valid && rsp_err;

    // Frees: once, after the last read of the frame
    ps_free_ready = $urandom_range(99) < free_ready_pct;
    if (ps_free_valid && ps_free_ready) begin
      int c;
      c = int'(ps_free);
      if (!frame_live[c] || !frame_freeable[c]) begin
        $write("ERROR at %0d: ", cycle);
        $display("free of frame %0d that is not held", c);
        errors++;
      end else begin
        if (ps.busy(c)) begin
          $write("ERROR at %0d: ", cycle);
          $display("free of frame %0d before its last read", c);
          errors++;
        end
        frame_live[c] = 0;
        frame_freeable[c] = 0;
        model_cells[frame_dest[c]] -= frame_cells[c];
        model_total -= frame_cells[c];
        release_frame(c);
      end
    end

    // Output stream and host
    tready = $urandom_range(99) < tready_pct;
    if (tvalid && tready) begin
      int p;
      if (cur == null) begin
        p = int'(tuser.ts[63:56]);
        cur_dest = int'(tdest);
        cur_hdr = tuser;
        if (p >= PRODUCERS || expect_q[cur_dest][p].size() == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("unexpected record on queue %0d (ts %h)", cur_dest, tuser.ts);
          errors++;
        end else begin
          cur = expect_q[cur_dest][p].pop_front();
          if (cur.hdr != tuser) begin
            $write("ERROR at %0d: ", cycle);
            $display("queue %0d: header %p, expected %p", cur_dest, tuser, cur.hdr);
            errors++;
          end
          if (cur.accepted < last_accept[cur_dest]) begin
            $write("ERROR at %0d: ", cycle);
            $display("queue %0d: record accepted at %0d sent after one accepted at %0d", cur_dest,
                     cur.accepted, last_accept[cur_dest]);
            errors++;
          end
          last_accept[cur_dest] = cur.accepted;
          if (host_credit[cur_dest] < cur.beats) begin
            $write("ERROR at %0d: ", cycle);
            $display("queue %0d: record of %0d beats started with %0d credits", cur_dest,
                     cur.beats, host_credit[cur_dest]);
            errors++;
          end
          host_credit[cur_dest] -= cur.beats;
          host_return[cur_dest] += cur.beats;
          model_pending[cur_dest]--;
          if (cycle - cur.accepted < lat_min) lat_min = cycle - cur.accepted;
          if (cycle - cur.accepted > lat_max) lat_max = cycle - cur.accepted;
          lat_sum += cycle - cur.accepted;
          lat_count++;
        end
        cur_beat = 0;
      end else if (tuser != cur_hdr || int'(tdest) != cur_dest) begin
        $write("ERROR at %0d: ", cycle);
        $display("header or destination changed inside a record");
        errors++;
      end
      if (cur != null) begin
        logic [DATA_W-1:0] want_data;
        logic [KEEP_W-1:0] want_keep;
        want_data = '0;
        want_keep = '0;
        for (int b = 0; b < 64; b++) begin
          int i;
          i = cur_beat * 64 + b;
          if (i < cur.payload.size()) begin
            want_keep[b] = 1'b1;
            want_data[b*8+:8] = cur.payload[i];
          end
        end
        if (tdata !== want_data || tkeep !== want_keep) begin
          $write("ERROR at %0d: ", cycle);
          $display("queue %0d beat %0d of record %h: data or keep differ (keep %h, expected %h)",
                   cur_dest, cur_beat, cur.hdr.ts, tkeep, want_keep);
          errors++;
        end
        if (tlast != (cur_beat + 1 == cur.beats)) begin
          $write("ERROR at %0d: ", cycle);
          $display("queue %0d: tlast %0b at beat %0d of %0d", cur_dest, tlast, cur_beat, cur.beats);
          errors++;
        end
      end
      beats_out++;
      rate_beats++;
      cur_beat++;
      last_progress = cycle;
      if (tlast) begin
        received++;
        rate_records++;
        sent_per_queue[cur_dest]++;
        if (cur_dest != starve_queue) rate_other++;
        cur = null;
      end
    end

    // Credits: the initial grant first, then beats the host has taken
    in_starve = cycle >= starve_from && cycle < starve_to;
    credit_valid = 1'b0;
    begin
      int start;
      start = $urandom_range(NUM_QUEUES - 1);
      for (int k = 0; k < NUM_QUEUES; k++) begin
        int q;
        q = (start + k) % NUM_QUEUES;
        if (!credit_valid && credit_unsent[q] > 0) begin
          credit_valid = 1'b1;
          credit_queue = QUEUE_W'(q);
          credit_beats = 16'(credit_unsent[q]);
          host_credit[q] += credit_unsent[q];
          credit_unsent[q] = 0;
        end
      end
      if (!credit_valid && $urandom_range(99) < return_pct) begin
        for (int k = 0; k < NUM_QUEUES; k++) begin
          int q;
          q = (start + k) % NUM_QUEUES;
          if (!credit_valid && host_return[q] > 0 && !(in_starve && q == starve_queue)) begin
            int n;
            n = $urandom_range(host_return[q], 1);
            credit_valid = 1'b1;
            credit_queue = QUEUE_W'(q);
            credit_beats = 16'(n);
            host_credit[q] += n;
            host_return[q] -= n;
          end
        end
      end
    end
  endtask

  // Every model runs at the falling edge, the test sequence just after the rising edge
  bit reset_seen = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (reset_seen && (od_ready != '0 || tvalid || ps_req_valid || ps_free_valid || sb_req_valid))
      begin
        $write("ERROR at %0d: ", cycle);
        $display("port active in reset");
        errors++;
      end
      reset_seen = 1;
    end else begin
      reset_seen = 0;
      step();
    end
    cycle++;
  end

  task automatic run_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset(int cycles);
    run_cycle();
    rst_n = 1'b0;
    clear_state();
    foreach (skipped_bytes[q]) begin
      skipped_bytes[q] = 0;
      event_bytes[q]   = 0;
    end
    repeat (cycles) run_cycle();
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    run_cycle();
  endtask

  // Rates over a measured window
  real last_records_rate = 0.0;
  real last_beats_rate = 0.0;
  real last_store_rate = 0.0;

  task automatic measure(string label, longint from, longint to);
    real span;
    span = real'(to - from);
    last_records_rate = real'(rate_records) / span;
    last_beats_rate = real'(rate_beats) / span;
    last_store_rate = real'(rate_store_beats) / span;
    if (rate_store_beats != 0) begin
      $display("%s: packet-store reads %0.3f beats/cycle", label, real'(rate_store_beats) / span);
    end
    $display("%s: %0d records and %0d beats in %0d cycles: %0.3f records/cycle, %0.3f beats/cycle",
             label, rate_records, rate_beats, to - from, real'(rate_records) / span,
             real'(rate_beats) / span);
  endtask

  task automatic drain(int limit);
    longint start;
    draining = 1;
    start = cycle;
    while (!all_done()) begin
      run_cycle();
      if (cycle - last_progress > 4000 && cycle - start > 4000) begin
        $write("ERROR at %0d: ", cycle);
        $display("no progress while draining");
        for (int q = 0; q < NUM_QUEUES; q++) begin
          int n;
          n = 0;
          for (int p = 0; p < PRODUCERS; p++) n += expect_q[q][p].size();
          $display(
              "queue %0d: %0d expected, host credit %0d, return %0d, unit credit %0d, full %0b", q,
              n, host_credit[q], host_return[q], dut.u_queue.credit_r[q], queue_full[q]);
        end
        $display(
            "ps pending %0d, rec fifo valid %0b, h_valid %0b, f_valid %0b, f_left %0d, room %0d",
            ps.id_q.size(), dut.rec_valid, dut.u_align.h_valid_r, dut.u_fetch.f_valid_r,
            dut.u_fetch.f_left_r, dut.ps_room);
        $display("sb pending %0d, sb room %0d, f src %0d, ps buf %0b, sb buf %0b, rdbuf sb %0d",
                 sb.id_q.size(), dut.sb_room, dut.u_fetch.f_src_r, dut.ps_beat_valid,
                 dut.sb_beat_valid, sb.errors);
        errors++;
        break;
      end
      if (cycle - start > limit) begin
        $write("ERROR at %0d: ", cycle);
        $display("drain did not finish in %0d cycles", limit);
        errors++;
        break;
      end
    end
    draining = 0;
  endtask

  task automatic set_defaults();
    records_target = 3000;
    max_cycles = 200000;
    prod_pct = 60;
    tready_pct = 80;
    ps_ready_pct = 80;
    free_ready_pct = 80;
    one_beat = 0;
    sweep = 0;
    gap_pct = 8;
    zero_pct = 4;
    seg_pct = 8;
    seg_free_pct = 0;
    seg_err_pct = 0;
    pair_pct = 10;
    big_pct = 10;
    host_buf = 256;
    return_pct = 60;
    starve_queue = -1;
    starve_from = 0;
    starve_to = 0;
    resets = 0;
    queue_count = 16;
    ps.lat_min = 1;
    ps.lat_max = 6;
    ps.bubble_pct = 10;
    sb.lat_min = 4;
    sb.lat_max = 40;
    sb.bubble_pct = 10;
  endtask

  task automatic apply_cfg();
    ps.walk = $test$plusargs("walk");
    cfg = '0;
    cfg.queue_count = 5'(queue_count);
    cfg.queue_mark = 8'd24;
    cfg.queue_cell_limit = 10'd600;
    cfg.total_cell_limit = 10'd1000;
    if ($value$plusargs("mark=%d", mark_arg)) cfg.queue_mark = 8'(mark_arg);
  endtask

  task automatic check_end();
    draining = 1;
    repeat (4 * EVT_SETTLE) run_cycle();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (event_bytes[q] != skipped_bytes[q]) begin
        $write("ERROR at %0d: ", cycle);
        $display("queue %0d: %0d bytes skipped, %0d in overflow events", q, skipped_bytes[q],
                 event_bytes[q]);
        errors++;
      end
    end
    $display("overflow events: %0d", events);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (int'(dut.u_queue.credit_r[q]) != host_credit[q]) begin
        $write("ERROR at %0d: ", cycle);
        $display("queue %0d: unit holds %0d credits, host gave %0d", q, dut.u_queue.credit_r[q],
                 host_credit[q]);
        errors++;
      end
    end
    foreach (block_handoff[b]) begin
      if (block_handoff[b] != 0) begin
        $write("ERROR at %0d: ", cycle);
        $display("block %0d handed over %0d times more than it was freed", b, block_handoff[b]);
        errors++;
      end
    end
    $display("segment records failed: %0d, blocks freed: %0d", segment_failed, block_frees);
    for (int c = 0; c < PS_CELLS; c++) begin
      if (frame_live[c]) begin
        $write("ERROR at %0d: ", cycle);
        $display("frame %0d never freed", c);
        errors++;
      end
    end
    errors += ps.errors + sb.errors;
  endtask

  // Plain traffic with the current settings, then a full drain
  task automatic run_traffic(string label);
    longint start;
    start = cycle;
    rate_records = 0;
    rate_beats = 0;
    rate_other = 0;
    rate_store_beats = 0;
    while (issued < records_target && cycle - start < max_cycles) begin
      run_cycle();
      if (cycle - last_progress > 5000 && !all_done() &&
          !(cycle >= starve_from && cycle < starve_to)) begin
        $fatal(1, "watchdog: no output for 5000 cycles");
      end
    end
    measure(label, start, cycle);
    drain(50000);
  endtask

  initial begin
    int rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("late=%d", late_cycles));
    void'($value$plusargs("evt_ready=%d", evt_ready_pct));
    free_only = $test$plusargs("free_only");
    void'($urandom(seed));
    ps = new("packet store");
    sb = new("segment memory");
    for (int b = 0; b < SEG_BLOCKS; b++) begin
      sb.bytes[b] = new[256];
      foreach (sb.bytes[b][i]) sb.bytes[b][i] = 8'($urandom);
    end
    for (int b = SEG_BLOCKS; b < SEG_BLOCKS + SEG_BAD_BLOCKS; b++) begin
      sb.bytes[b] = new[256];
      foreach (sb.bytes[b][i]) sb.bytes[b][i] = 8'hbd;
      sb.bad[b] = 1;
    end
    cells_free = PS_CELLS;
    for (int c = 0; c < PS_CELLS; c++) cell_used[c] = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      skipped[q] = 0;
      skipped_bytes[q] = 0;
      event_bytes[q] = 0;
      sent_per_queue[q] = 0;
      full_seen[q] = 0;
    end
    set_defaults();
    od_valid = '0;
    od = '0;
    tready = 1'b0;
    ps_req_ready = 1'b0;
    ps_free_ready = 1'b0;
    sb_req_ready = 1'b0;
    ps_rsp_valid = 1'b0;
    ps_rsp = '0;
    sb_rsp_valid = 1'b0;
    sb_rsp = '0;
    sb_rsp_err = 1'b0;
    credit_valid = 1'b0;
    credit_queue = '0;
    credit_beats = '0;

    case (test_name)
      "full_rate": begin
        void'($value$plusargs("qc=%d", queue_count));
        one_beat = 1;
        prod_pct = 100;
        tready_pct = 100;
        ps_ready_pct = 100;
        free_ready_pct = 100;
        gap_pct = 0;
        seg_pct = 0;
        zero_pct = 0;
        pair_pct = 0;
        host_buf = 4000;
        return_pct = 100;
        records_target = 20000;
        ps.lat_min = 2;
        void'($value$plusargs("lat=%d", ps.lat_min));
        ps.lat_max = ps.lat_min;
        ps.bubble_pct = 0;
        apply_cfg();
        cfg.queue_cell_limit = 10'd1000;
        do_reset(4);
        rate_records = 0;
        rate_beats   = 0;
        begin
          longint start;
          start = cycle;
          while (issued < records_target) begin
            run_cycle();
            if (cycle - last_progress > 2000) $fatal(1, "watchdog: no output");
            if (cycle == start + 200) begin
              rate_records = 0;
              rate_beats   = 0;
              rate_start   = cycle;
            end
          end
          measure("full_rate", rate_start, cycle);
          if (real'(rate_records) / real'(cycle - rate_start) < 0.95 && ps.lat_min <= 9) begin
            $write("ERROR at %0d: ", cycle);
            $display("one-beat records below 0.95 per cycle");
            errors++;
          end
        end
        drain(20000);
      end

      "latency": begin
        tready_pct = 100;
        ps_ready_pct = 100;
        free_ready_pct = 100;
        ps.bubble_pct = 0;
        one_beat = 1;
        gap_pct = 0;
        seg_pct = 0;
        pair_pct = 0;
        zero_pct = 0;
        for (int lat = 1; lat <= 4; lat++) begin
          ps.lat_min = lat;
          ps.lat_max = lat;
          apply_cfg();
          prod_pct = 0;
          do_reset(4);
          // Let the initial credit grants through first
          repeat (40) run_cycle();
          lat_min = 1 << 30;
          lat_max = 0;
          for (int k = 0; k < 20; k++) begin
            prod_pct = 100;
            records_target = issued + 1;
            while (issued < records_target) run_cycle();
            prod_pct = 0;
            drain(2000);
            repeat (5) run_cycle();
          end
          $display(
              "latency with store latency %0d: %0d to %0d cycles from acceptance to first beat",
              lat, lat_min, lat_max);
          if (lat_max > 8 + lat) begin
            $write("ERROR at %0d: ", cycle);
            $display("latency %0d over %0d", lat_max, 8 + lat);
            errors++;
          end
        end
      end

      "stream": begin
        prod_pct = 100;
        tready_pct = 100;
        ps_ready_pct = 100;
        free_ready_pct = 100;
        gap_pct = 0;
        seg_pct = 0;
        zero_pct = 0;
        pair_pct = 0;
        host_buf = 4000;
        return_pct = 100;
        records_target = 3000;
        ps.lat_min = 2;
        ps.lat_max = 2;
        ps.bubble_pct = 0;
        apply_cfg();
        cfg.queue_cell_limit = 10'd1000;
        do_reset(4);
        run_traffic("stream");
        // Either the stream or the packet-store port must be kept busy
        if (last_beats_rate < 0.95 && last_store_rate < 0.95 && !ps.walk) begin
          $write("ERROR at %0d: ", cycle);
          $display("neither the stream nor the store port near one beat per cycle");
          errors++;
        end
      end

      "align": begin
        sweep = 1;
        gap_pct = 5;
        seg_pct = 10;
        zero_pct = 3;
        big_pct = 30;
        records_target = 12000;
        tready_pct = 70;
        apply_cfg();
        do_reset(4);
        run_traffic("align");
      end

      "queues": begin
        apply_cfg();
        do_reset(4);
        for (int qc = 1; qc <= 16; qc++) begin
          queue_count = qc;
          records_target = issued + 300;
          // The queue count changes only while the unit is idle
          drain(20000);
          for (int q = 0; q < NUM_QUEUES; q++) sent_per_queue[q] = 0;
          // The unit takes the configuration through a register, so nothing is offered until it
          // has passed
          draining = 1;
          apply_cfg();
          repeat (3) run_cycle();
          draining = 0;
          run_traffic($sformatf("queue_count %0d", qc));
          for (int q = 0; q < qc; q++) begin
            if (sent_per_queue[q] == 0) begin
              $write("ERROR at %0d: ", cycle);
              $display("queue %0d unused with queue_count %0d", q, qc);
              errors++;
            end
          end
          for (int q = qc; q < NUM_QUEUES; q++) begin
            if (sent_per_queue[q] != 0) begin
              $write("ERROR at %0d: ", cycle);
              $display("queue %0d used with queue_count %0d", q, qc);
              errors++;
            end
          end
        end
      end

      "starve": begin
        starve_queue = 5;
        prod_pct = 100;
        tready_pct = 100;
        ps_ready_pct = 100;
        free_ready_pct = 100;
        return_pct = 100;
        one_beat = 1;
        gap_pct = 0;
        seg_pct = 0;
        pair_pct = 0;
        host_buf = 64;
        records_target = 60000;
        ps.lat_min = 2;
        ps.lat_max = 3;
        ps.bubble_pct = 0;
        // With +pace a share of segment records is held while its queue asks for pacing, and the
        // starved queue must stop asking
        if ($test$plusargs("pace")) begin
          pace_mode = 1;
          pace_all = 1;
        end
        apply_cfg();
        do_reset(4);
        starve_from = cycle + 500;
        starve_to   = cycle + 30500;
        begin
          longint start;
          int other_before;
          int full_before;
          start = cycle;
          while (cycle < starve_from) run_cycle();
          rate_other   = 0;
          rate_records = 0;
          rate_beats   = 0;
          full_before  = full_seen[starve_queue];
          while (cycle < starve_to) begin
            run_cycle();
            if (cycle - last_progress > 2000) $fatal(1, "watchdog: other queues stopped");
          end
          $display(
              "starved queue %0d: %0d cycles full, %0d records skipped; other queues %0.3f records/cycle",
              starve_queue, full_seen[starve_queue] - full_before, skipped[starve_queue],
              real'(rate_other) / real'(starve_to - starve_from));
          if (full_seen[starve_queue] - full_before < 20000) begin
            $write("ERROR at %0d: ", cycle);
            $display("starved queue not reported full");
            errors++;
          end
          if (pace_mode && pace_waits == 0) begin
            $write("ERROR at %0d: ", cycle);
            $display("no record was held for pacing");
            errors++;
          end
          if (real'(rate_other) / real'(starve_to - starve_from) < 0.9) begin
            $write("ERROR at %0d: ", cycle);
            $display("other queues slowed by the starved one");
            errors++;
          end
          other_before = sent_per_queue[starve_queue];
          while (issued < records_target && cycle < starve_to + 10000) run_cycle();
          drain(20000);
          $display("starved queue sent %0d records after credits resumed",
                   sent_per_queue[starve_queue] - other_before);
          if (skipped_bytes[starve_queue] == 0) begin
            $write("ERROR at %0d: ", cycle);
            $display("no bytes skipped on the starved queue");
            errors++;
          end
          if (sent_per_queue[starve_queue] - other_before == 0) begin
            $write("ERROR at %0d: ", cycle);
            $display("starved queue did not resume");
            errors++;
          end
        end
      end

      "credits": begin
        // Slow credit returns, so that most records wait for credit
        tready_pct = 100;
        big_pct = 30;
        host_buf = 40;
        return_pct = 3;
        records_target = 3000;
        apply_cfg();
        do_reset(4);
        run_traffic("credits");
      end

      "cells": begin
        big_pct = 60;
        prod_pct = 80;
        records_target = 4000;
        host_buf = 64;
        return_pct = 30;
        tready_pct = 50;
        apply_cfg();
        cfg.queue_mark = 8'd20;
        cfg.queue_cell_limit = 10'd60;
        cfg.total_cell_limit = 10'd400;
        // One-cell records meet the limits exactly
        if ($test$plusargs("small")) begin
          one_beat = 1;
          cfg.queue_cell_limit = 10'd9;
          cfg.total_cell_limit = 10'd90;
        end
        do_reset(4);
        run_traffic("cells");
        $display("cycles with a queue full on cells alone: %0d", cell_full_seen);
        if (cell_full_seen == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("no queue was held by its frame limit");
          errors++;
        end
      end

      "backpressure": begin
        tready_pct = 35;
        ps_ready_pct = 40;
        free_ready_pct = 30;
        ps.lat_max = 12;
        ps.bubble_pct = 30;
        records_target = 3000;
        // Tight credits, just above the longest record
        host_buf = 40;
        return_pct = 25;
        apply_cfg();
        cfg.queue_mark = 8'd6;
        do_reset(4);
        run_traffic("backpressure");
      end

      "reset": begin
        big_pct = 60;
        if (!$value$plusargs("resets=%d", resets)) resets = 5;
        apply_cfg();
        do_reset(4);
        for (int k = 0; k < resets; k++) begin
          longint start;
          records_target = issued + 400;
          start = cycle;
          // Run until a record is part-way out, then reset
          while (!(cur != null && cur_beat > 0 && cur.beats > 2) || cycle - start < 200) begin
            run_cycle();
            if (cycle - start > 20000) $fatal(1, "watchdog: no multi-beat record to interrupt");
          end
          issued = records_target;
          do_reset($urandom_range(5, 1));
          records_target = issued + 200;
          run_traffic($sformatf("after reset %0d", k));
        end
        $display("descriptors offered in the first cycle after reset: %0d", reset_accept_checks);
      end

      // Segment records only, held while their queue asks for pacing and decided on flags three
      // cycles old. The host returns every credit, so none may be skipped. Then one queue's host
      // stops, and its flag must stop pacing so that the producers go on.
      "pace": begin
        pace_mode = 1;
        late_cycles = 3;
        queue_count = 2;
        seg_pct = 100;
        gap_pct = 0;
        zero_pct = 0;
        seg_free_pct = 50;
        seg_err_pct = 0;
        prod_pct = 50;
        records_target = 4000;
        tready_pct = 100;
        return_pct = 100;
        host_buf = 4000;
        sb.lat_min = 40;
        sb.lat_max = 60;
        sb.bubble_pct = 0;
        apply_cfg();
        do_reset(4);
        run_traffic("pace");
        $display("pace: %0d producer cycles held, %0d segment records skipped", pace_waits,
                 pace_skips);
        if (pace_waits == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("no record was held for pacing");
          errors++;
        end
        if (pace_skips != 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("%0d paced segment records skipped while the host returned credits", pace_skips);
          errors++;
        end
      end

      // Segment records that return their blocks, some of them with failed reads
      "segment": begin
        seg_pct = 50;
        gap_pct = 5;
        zero_pct = 3;
        seg_free_pct = 50;
        seg_err_pct = 20;
        void'($value$plusargs("seg_err=%d", seg_err_pct));
        records_target = 6000;
        tready_pct = 70;
        sb.lat_max = 60;
        sb.bubble_pct = 20;
        apply_cfg();
        do_reset(4);
        run_traffic("segment");
        if (block_frees == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("no block was returned");
          errors++;
        end
        if (seg_err_pct > 0 && segment_failed == 0) begin
          $write("ERROR at %0d: ", cycle);
          $display("no segment read failed");
          errors++;
        end
        if (free_only) begin
          $display("free-only descriptors: %0d", free_only_sent);
          if (free_only_sent == 0) begin
            $write("ERROR at %0d: ", cycle);
            $display("no free-only descriptor was sent");
            errors++;
          end
        end
      end

      default: begin
        records_target = 12000;
        apply_cfg();
        do_reset(4);
        run_traffic("random");
      end
    endcase

    check_end();
    $display("longest wait of a producer for acceptance: %0d cycles", wait_max);
    if (late_cycles > 0) begin
      $display("records accepted while their queue was full: %0d", late_accepts);
      // Paced producers should never meet a full flag, so they need not see late records
      if (late_accepts == 0 && !pace_mode) begin
        $write("ERROR at %0d: ", cycle);
        $display("no record arrived after its queue's flag rose");
        errors++;
      end
    end
    $display("%0d records, %0d beats out; latency %0d to %0d cycles (mean %0.1f)", received,
             beats_out, lat_min, lat_max, (lat_count == 0) ? 0.0 : real'(lat_sum) / lat_count);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
