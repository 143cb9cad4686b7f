// Flow table unit testbench: two memory models, a reference table kept in arrival order, and
// directed and random tests selected with +test=NAME
module tb_ftab;
  import mly_pkg::*;

  localparam int unsigned LAT_400NS = 144;
  localparam int unsigned TAGS = 2 ** TM_W;

  // Clock, reset, configuration
  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic req_valid;
  logic req_ready;
  ftab_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  ftab_rsp_t rsp;
  logic wb_valid;
  logic wb_ready;
  ftab_req_t wb;
  logic wb_rsp_valid;
  logic wb_rsp_ready;
  ftab_rsp_t wb_rsp;
  logic [1:0] aw_valid;
  logic [1:0] aw_ready;
  axi_a_t [1:0] aw;
  logic [1:0] w_valid;
  logic [1:0] w_ready;
  axi_w_t [1:0] w;
  logic [1:0] b_valid;
  logic [1:0] b_ready;
  axi_b_t [1:0] b;
  logic [1:0] ar_valid;
  logic [1:0] ar_ready;
  axi_a_t [1:0] ar;
  logic [1:0] r_valid;
  logic [1:0] r_ready;
  axi_r_t [1:0] r;
  logic init_start;
  logic init_busy;
  logic init_done;
  cnt_inc_t cnt_inc;
  logic evt_valid;
  logic evt_ready;
  event_t evt;
  logic bad_full;

  mly_ftab u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req         (req),
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (rsp_ready),
      .o_rsp         (rsp),
      .i_wb_valid    (wb_valid),
      .o_wb_ready    (wb_ready),
      .i_wb          (wb),
      .o_wb_rsp_valid(wb_rsp_valid),
      .i_wb_rsp_ready(wb_rsp_ready),
      .o_wb_rsp      (wb_rsp),
      .o_aw_valid    (aw_valid),
      .i_aw_ready    (aw_ready),
      .o_aw          (aw),
      .o_w_valid     (w_valid),
      .i_w_ready     (w_ready),
      .o_w           (w),
      .i_b_valid     (b_valid),
      .o_b_ready     (b_ready),
      .i_b           (b),
      .o_ar_valid    (ar_valid),
      .i_ar_ready    (ar_ready),
      .o_ar          (ar),
      .i_r_valid     (r_valid),
      .o_r_ready     (r_ready),
      .i_r           (r),
      .i_init_start  (init_start),
      .o_init_busy   (init_busy),
      .o_init_done   (init_done),
      .o_evt_valid   (evt_valid),
      .i_evt_ready   (evt_ready),
      .o_evt         (evt),
      .o_bad_full    (bad_full),
      .o_cnt_inc     (cnt_inc)
  );

  // Memory models: the byte models with errors and random timing, or the beat models of the
  // full-size run, chosen before reset
  bit wide = 1'b0;
  logic [1:0] m_aw_ready;
  logic [1:0] m_w_ready;
  logic [1:0] m_b_valid;
  axi_b_t [1:0] m_b;
  logic [1:0] m_ar_ready;
  logic [1:0] m_r_valid;
  axi_r_t [1:0] m_r;
  logic [1:0] x_aw_ready;
  logic [1:0] x_w_ready;
  logic [1:0] x_b_valid;
  axi_b_t [1:0] x_b;
  logic [1:0] x_ar_ready;
  logic [1:0] x_r_valid;
  axi_r_t [1:0] x_r;

  assign aw_ready = wide ? x_aw_ready : m_aw_ready;
  assign w_ready = wide ? x_w_ready : m_w_ready;
  assign b_valid = wide ? x_b_valid : m_b_valid;
  assign b = wide ? x_b : m_b;
  assign ar_ready = wide ? x_ar_ready : m_ar_ready;
  assign r_valid = wide ? x_r_valid : m_r_valid;
  assign r = wide ? x_r : m_r;

  mly_axi_mem #(
      .LAT_MIN(LAT_400NS),
      .LAT_MAX(LAT_400NS),
      .SEED(64'h0123_4567_89ab_cdef)
  ) u_mem0 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_valid(aw_valid[0] && !wide),
      .o_aw_ready(m_aw_ready[0]),
      .i_aw      (aw[0]),
      .i_w_valid (w_valid[0] && !wide),
      .o_w_ready (m_w_ready[0]),
      .i_w       (w[0]),
      .o_b_valid (m_b_valid[0]),
      .i_b_ready (b_ready[0] && !wide),
      .o_b       (m_b[0]),
      .i_ar_valid(ar_valid[0] && !wide),
      .o_ar_ready(m_ar_ready[0]),
      .i_ar      (ar[0]),
      .o_r_valid (m_r_valid[0]),
      .i_r_ready (r_ready[0] && !wide),
      .o_r       (m_r[0])
  );

  mly_axi_mem #(
      .LAT_MIN(LAT_400NS),
      .LAT_MAX(LAT_400NS),
      .SEED(64'hfedc_ba98_7654_3210)
  ) u_mem1 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_valid(aw_valid[1] && !wide),
      .o_aw_ready(m_aw_ready[1]),
      .i_aw      (aw[1]),
      .i_w_valid (w_valid[1] && !wide),
      .o_w_ready (m_w_ready[1]),
      .i_w       (w[1]),
      .o_b_valid (m_b_valid[1]),
      .i_b_ready (b_ready[1] && !wide),
      .o_b       (m_b[1]),
      .i_ar_valid(ar_valid[1] && !wide),
      .o_ar_ready(m_ar_ready[1]),
      .i_ar      (ar[1]),
      .o_r_valid (m_r_valid[1]),
      .i_r_ready (r_ready[1] && !wide),
      .o_r       (m_r[1])
  );

  tb_ftab_mem #(
      .LATENCY(LAT_400NS)
  ) u_wide0 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_valid(aw_valid[0] && wide),
      .o_aw_ready(x_aw_ready[0]),
      .i_aw      (aw[0]),
      .i_w_valid (w_valid[0] && wide),
      .o_w_ready (x_w_ready[0]),
      .i_w       (w[0]),
      .o_b_valid (x_b_valid[0]),
      .i_b_ready (b_ready[0] && wide),
      .o_b       (x_b[0]),
      .i_ar_valid(ar_valid[0] && wide),
      .o_ar_ready(x_ar_ready[0]),
      .i_ar      (ar[0]),
      .o_r_valid (x_r_valid[0]),
      .i_r_ready (r_ready[0] && wide),
      .o_r       (x_r[0])
  );

  tb_ftab_mem #(
      .LATENCY(LAT_400NS)
  ) u_wide1 (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_valid(aw_valid[1] && wide),
      .o_aw_ready(x_aw_ready[1]),
      .i_aw      (aw[1]),
      .i_w_valid (w_valid[1] && wide),
      .o_w_ready (x_w_ready[1]),
      .i_w       (w[1]),
      .o_b_valid (x_b_valid[1]),
      .i_b_ready (b_ready[1] && wide),
      .o_b       (x_b[1]),
      .i_ar_valid(ar_valid[1] && wide),
      .o_ar_ready(x_ar_ready[1]),
      .i_ar      (ar[1]),
      .o_r_valid (x_r_valid[1]),
      .i_r_ready (r_ready[1] && wide),
      .o_r       (x_r[1])
  );

  // Reference table: record images and hint bits per bucket, updated in arrival order
  typedef struct {
    ftab_rsp_t rsp;
    bit check_rec;
    bit walk_hit;
    // A second record the answer may carry where the unit document leaves the choice open
    bit has_alt;
    flow_rec_t alt_rec;
    flow_rec_t care;
  } expect_t;

  class pending_c;
    expect_t items[$];
    int bucket;
    int way;
    ftab_op_e op;
    longint unsigned start;
    bit final_seen;
  endclass

  // One write burst as the memory takes it, beats at the positions of a pair (0 to 3)
  typedef struct {
    int port;
    longint unsigned addr;
    int first;
    int last;
    logic [3:0][KEEP_W-1:0] strb;
    logic [3:0][DATA_W-1:0] data;
    // Bits the unit document leaves open, left out of the compare
    logic [3:0][DATA_W-1:0] care;
  } wr_burst_t;

  // The top word of a record (bits 1023 to 984): directory, displaced bit and valid in bytes 124
  // to 127, generation in byte 123. Top-word beats and write-backs leave out one or the other.
  localparam int unsigned TOP_BITS = 40;
  localparam logic [KEEP_W-1:0] TOP_STRB = {{4{1'b1}}, {(KEEP_W - 4) {1'b0}}};
  typedef logic [TOP_BITS-1:0] top_t;
  typedef way_tag_t [TAB_WAYS-1:0] tags_t;

  pending_c pend[int];
  int bucket_order[int][$];
  int free_tags[$];
  // Write-backs have tags of their own, kept in the model under TAGS + tag
  int free_wb_tags[$];
  int open_req = 0;
  int open_wb = 0;
  // With wb_by_bucket every write-back carries tag 0, as the context manager sends them, and the
  // model keeps it under WB_BY_BUCKET + bucket, so a test can have more than TAGS of them open
  // as long as no two of them share a bucket
  localparam int WB_BY_BUCKET = 1 << 24;
  bit wb_by_bucket = 1'b0;
  int errors = 0;
  int dut_inserts = 0;
  int dut_replaced = 0;
  int dut_rd_errs = 0;
  int dut_wr_errs = 0;
  int dut_bad_full = 0;
  int evt_count = 0;
  int evt_write = 0;
  int evt_full = 0;
  int evt_port[2] = '{0, 0};
  event_t last_evt;
  // Answers that carried the second of two records the unit document allows, by status
  int alt_answers[string];
  int rsp_count = 0;
  int req_count = 0;
  int rsp_stall_percent = 0;
  int req_gap_percent = 0;
  longint unsigned last_progress = 0;
  longint unsigned latency_sum = 0;
  int latency_n = 0;
  int last_latency = 0;
  int seed_value = 1;
  int trace_bucket = -1;
  int flow_of_tag[int];
  bit flow_open[int];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Reference model of the table, written from the unit document
  class ftab_ref_c;
    flow_rec_t img[int];
    bit [1:0] hint[int];
    bit rd_err0[longint unsigned];
    bit rd_err1[longint unsigned];
    bit wr_err0[longint unsigned];
    bit wr_err1[longint unsigned];
    int ref_inserts = 0;
    int ref_replaced = 0;
    int ref_rd_errs = 0;
    int ref_wr_errs = 0;
    // The bad-location table: places whose last write failed and ways whose directory may be
    // stale, in at most bad_cap buckets. A place that finds no room marks its bucket, modulo
    // filter_size, with every way bad until initialization.
    bit bad[int];
    bit stale[int];
    int bad_cap = 16;
    int filter_size = 1024;
    bit dead[int];
    int ref_bad_full = 0;
    // The unit document does not say where a stale mark goes when the table is full, so the model
    // drops it and counts it here
    int stale_full = 0;
    // A failed read of a marked bucket (the partner's too) leaves the operation writing its own way
    // alone, except a failed read of a bad place, since no top word goes to a bad place anyway
    bit bad_read_known = 1'b1;
    // Write bursts each port must send, by bucket * 2 + port, in the order the model applied them
    wr_burst_t wr_expect[int][$];
    int wr_open = 0;
    // Read beats and round trips of the request applied last; beats_known is clear where the
    // unit document leaves the count open
    longint unsigned op_beats = 0;
    bit beats_known = 1'b1;
    int rounds = 1;
    // Write-backs taken and not yet answered, by bucket * 4 + way
    flow_rec_t wb_live[int][$];
    // Directory entries in memory whose value the unit document leaves open, by bucket * 4 + way.
    // An entry describing a bad place is one of them.
    bit [DIR_ENTRIES-1:0] dir_x[int];
    int dir_x_used = 0;

    function flow_rec_t rec_care(int bucket, int way);
      flow_rec_t care;
      care = '1;
      if (dir_x.exists(bucket * TAB_WAYS + way)) begin
        for (int k = 0; k < DIR_ENTRIES; k++) begin
          if (dir_x[bucket*TAB_WAYS+way][k]) care.dir[k] = '0;
        end
      end
      return care;
    endfunction

    // Care bits of a top-word beat whose directory has the open entries in x
    function logic [DATA_W-1:0] top_care(bit [DIR_ENTRIES-1:0] x);
      flow_rec_t care;
      care = '1;
      for (int k = 0; k < DIR_ENTRIES; k++) if (x[k]) care.dir[k] = '0;
      return care[REC_W-1:DATA_W];
    endfunction

    function bit is_bad(int bucket, int way);
      return bad.exists(bucket * TAB_WAYS + way) || dead.exists(bucket % filter_size);
    endfunction

    function bit bucket_listed(int bucket);
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (bad.exists(bucket * TAB_WAYS + w) || stale.exists(bucket * TAB_WAYS + w)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int bad_buckets();
      bit seen[int];
      foreach (bad[k]) seen[k/TAB_WAYS] = 1'b1;
      foreach (stale[k]) seen[k/TAB_WAYS] = 1'b1;
      return seen.size();
    endfunction

    // Ways of a bucket that are bad places
    function bit [3:0] bad_ways(int bucket);
      bit [3:0] ways;
      for (int w = 0; w < TAB_WAYS; w++) ways[w] = is_bad(bucket, w);
      return ways;
    endfunction

    // A bucket with any mark trusts no directory
    function bit marked(int bucket);
      return bucket_listed(bucket) || dead.exists(bucket % filter_size);
    endfunction

    function void mark_bad(int bucket, int way);
      if (is_bad(bucket, way)) return;
      if (bucket_listed(bucket) || bad_buckets() < bad_cap) begin
        bad[bucket*TAB_WAYS+way] = 1'b1;
      end else begin
        dead[bucket%filter_size] = 1'b1;
        ref_bad_full++;
      end
    endfunction

    function void clear_bad(int bucket, int way);
      bad.delete(bucket * TAB_WAYS + way);
    endfunction

    function void mark_stale(int bucket, int way);
      if (dead.exists(bucket % filter_size)) return;
      if (bucket_listed(bucket) || bad_buckets() < bad_cap) stale[bucket*TAB_WAYS+way] = 1'b1;
      else stale_full++;
    endfunction

    function void clear_stale(int bucket, int way);
      stale.delete(bucket * TAB_WAYS + way);
    endfunction

    function bit is_free(int bucket, int way);
      return !rec_at(bucket, way).body.valid && !is_bad(bucket, way);
    endfunction

    // Replacement rank: free ways, closed flows, oldest last_seen, lowest way
    function bit ranks_before(int bucket, int a, int c);
      flow_rec_t ra;
      flow_rec_t rc;
      ra = rec_at(bucket, a);
      rc = rec_at(bucket, c);
      if (is_free(bucket, a) != is_free(bucket, c)) return is_free(bucket, a);
      if (is_closed(ra) != is_closed(rc)) return is_closed(ra);
      if (ra.body.last_seen != rc.body.last_seen) return ra.body.last_seen < rc.body.last_seen;
      return a < c;
    endfunction

    function ftab_rsp_t full_rsp(ftab_req_t q);
      ftab_rsp_t x;
      int order[4];
      int bkt;
      bkt = int'(q.bucket);
      x   = base_rsp(q, FST_FULL);
      for (int w = 0; w < TAB_WAYS; w++) order[w] = w;
      for (int i = 1; i < TAB_WAYS; i++) begin
        for (int j = i; j > 0; j--) begin
          if (ranks_before(bkt, order[j], order[j-1])) begin
            int n;
            n = order[j];
            order[j] = order[j-1];
            order[j-1] = n;
          end
        end
      end
      for (int i = 0; i < TAB_WAYS; i++) x.victim_order[i] = WAY_W'(order[i]);
      // An ending flow is never offered for replacement
      for (int w = 0; w < TAB_WAYS; w++) begin
        x.way_valid[w] = !is_bad(bkt, w) &&
            !(rec_at(bkt, w).body.valid && rec_at(bkt, w).body.state == FST_ENDING);
      end
      return x;
    endfunction

    // Keys: n selects the flow inside a bucket, and its home way is n mod 4
    function flow_key_t key_of(int bucket, int n);
      flow_key_t key;
      key = '0;
      key.ipv6 = n[4];
      key.addr_lo = 128'h0a00_0000 + 128'(bucket);
      key.addr_hi = 128'hc0a8_0000 + 128'(n);
      key.port_lo = 16'(1000 + n);
      key.port_hi = 16'd80;
      key.proto = PROTO_TCP;
      key.vid = 12'(bucket);
      return key;
    endfunction

    function way_t home_of(int n);
      return way_t'(n % TAB_WAYS);
    endfunction

    function longint unsigned way_addr(int bucket, int way);
      return longint'(bucket) * 256 + longint'(way % 2) * 128;
    endfunction

    function bit beat_rd_err(int port, longint unsigned addr);
      return port == 0 ? rd_err0.exists(addr) : rd_err1.exists(addr);
    endfunction

    function bit beat_wr_err(int port, longint unsigned addr);
      return port == 0 ? wr_err0.exists(addr) : wr_err1.exists(addr);
    endfunction

    function bit way_rd_err(int bucket, int way);
      return beat_rd_err(way / 2, way_addr(bucket, way)) ||
          beat_rd_err(way / 2, way_addr(bucket, way) + 64);
    endfunction

    function flow_rec_t ref_new(flow_key_t key, logic [GEN_W-1:0] gen, bit disp);
      flow_rec_t rec;
      rec = '0;
      rec.body.valid = 1'b1;
      rec.body.gen = gen;
      rec.body.key = key;
      rec.body.state = FST_OPEN;
      rec.disp = disp;
      return rec;
    endfunction

    function flow_rec_t rec_at(int bucket, int way);
      int k;
      k = bucket * TAB_WAYS + way;
      if (!img.exists(k)) return '0;
      return img[k];
    endfunction

    function void set_rec(int bucket, int way, flow_rec_t rec);
      img[bucket*TAB_WAYS+way] = rec;
    endfunction

    function void ref_bucket(int bucket);
      if (!hint.exists(bucket)) begin
        hint[bucket] = 2'b00;
      end
    endfunction

    // Directory
    function way_tag_t tag_of(flow_rec_t rec);
      way_tag_t t;
      t.valid = rec.body.valid;
      t.disp = rec.disp;
      t.gen = rec.body.gen;
      return t;
    endfunction

    // Entry k of the directory in way w describes way w ^ (k + 1)
    function int dir_entry(int w, int other);
      return (w ^ other) - 1;
    endfunction

    // The ways as an operation knows them: those read without error from their records, the
    // others from the directory of way src
    function tags_t known_tags(int bucket, bit [3:0] read_ok, int src);
      tags_t t;
      flow_rec_t s;
      s = rec_at(bucket, src);
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (read_ok[w] || w == src) begin
          t[w] = tag_of(rec_at(bucket, w));
        end else begin
          t[w] = s.dir[dir_entry(src, w)];
          if (dir_x.exists(bucket * TAB_WAYS + src) && dir_x[bucket*TAB_WAYS+src][dir_entry(src, w)] &&
              !is_bad(bucket, w)) begin
            dir_x_used++;
            $display("NOTE: way %0d of bucket %0d taken from an open entry of way %0d", w, bucket, src);
          end
        end
      end
      return t;
    endfunction

    function top_t top_word(int w, tags_t tags);
      flow_rec_t rec;
      rec = '0;
      for (int k = 0; k < DIR_ENTRIES; k++) rec.dir[k] = tags[w^(k+1)];
      rec.disp = tags[w].disp;
      rec.body.valid = tags[w].valid;
      rec.body.gen = tags[w].gen;
      return rec[REC_W-1-:TOP_BITS];
    endfunction

    function flow_rec_t with_top(flow_rec_t rec, top_t top);
      flow_rec_t result;
      result = rec;
      result[REC_W-1-:TOP_BITS] = top;
      return result;
    endfunction

    // One burst over pair positions first to last of a port. It is expected on the bus, and it
    // lands in the image under its strobes unless one of its beats has an injected error.
    function bit burst(int bucket, int port, int first, int last, logic [3:0][KEEP_W-1:0] strb,
                       logic [3:0][DATA_W-1:0] data,
                       bit [TAB_WAYS-1:0][DIR_ENTRIES-1:0] open_entries = '0);
      wr_burst_t b;
      bit fails;
      longint unsigned base;
      base = longint'(bucket) * 256;
      b.port = port;
      b.addr = base + longint'(first) * 64;
      b.first = first;
      b.last = last;
      b.strb = strb;
      b.data = data;
      for (int i = 0; i < 4; i++) begin
        b.care[i] = (i % 2 == 1) ? top_care(open_entries[port*2+i/2]) : '1;
      end
      wr_expect[bucket*2+port].push_back(b);
      wr_open++;
      fails = 0;
      for (int i = first; i <= last; i++) if (beat_wr_err(port, base + longint'(i) * 64)) fails = 1;
      if (!fails) begin
        for (int i = first; i <= last; i++) begin
          flow_rec_t rec;
          if (strb[i] == '0) continue;
          rec = rec_at(bucket, port * 2 + i / 2);
          for (int j = 0; j < KEEP_W; j++) begin
            if (strb[i][j]) rec[(i%2)*DATA_W+8*j+:8] = data[i][8*j+:8];
          end
          set_rec(bucket, port * 2 + i / 2, rec);
          if (i % 2 == 1 && strb[i][KEEP_W-1]) begin
            dir_x[bucket*TAB_WAYS+port*2+i/2] = open_entries[port*2+i/2];
          end
        end
      end
      return fails;
    endfunction

    // Writes of an insert or replace (with_rec, the record of way w) or of a delete (top words
    // only). The port of w gets one burst with w and its partner's top word, the other port one
    // burst with the top words of the other pair, and other ways that are bad places are
    // skipped. An operation whose second read failed writes its own way alone (own_only), and
    // one that could not read its partner leaves the partner out. The outcome of each burst sets
    // or clears the marks of its ways.
    function void write_bucket(int bucket, int w, bit with_rec, flow_rec_t rec, tags_t tags,
                               bit whole, bit own_only, bit [3:0] unread, output bit own_fail,
                               output bit other_fail);
      bit [3:0] skip;
      bit [TAB_WAYS-1:0][DIR_ENTRIES-1:0] open_entries;
      int own;
      int mate;
      int first;
      int last;
      logic [3:0][KEEP_W-1:0] strb;
      logic [3:0][DATA_W-1:0] data;
      // The unit document does not say what an entry describing a bad place or a way that could
      // not be read holds, so those entries are left open
      for (int x = 0; x < TAB_WAYS; x++) begin
        skip[x] = (x != w) && (is_bad(bucket, x) || own_only || unread[x]);
      end
      for (int x = 0; x < TAB_WAYS; x++) begin
        for (int k = 0; k < DIR_ENTRIES; k++) begin
          open_entries[x][k] = ((x ^ (k + 1)) != w) &&
              (is_bad(bucket, x ^ (k + 1)) || unread[x^(k+1)]);
        end
      end
      own  = w / 2;
      mate = w ^ 1;

      // Own pair
      strb = '0;
      data = '0;
      last = 2 * (w % 2) + 1;
      if (with_rec) begin
        rec = with_top(rec, top_word(w, tags));
        first = 2 * (w % 2);
        strb[first] = '1;
        data[first] = rec[DATA_W-1:0];
        strb[last] = '1;
        data[last] = rec[REC_W-1:DATA_W];
      end else begin
        first = last;
        strb[last] = TOP_STRB;
        data[last] = {top_word(w, tags), {(DATA_W - TOP_BITS) {1'b0}}};
      end
      if (!skip[mate]) begin
        int pos;
        pos = 2 * (mate % 2) + 1;
        strb[pos] = TOP_STRB;
        data[pos] = {top_word(mate, tags), {(DATA_W - TOP_BITS) {1'b0}}};
        if (pos < first) first = pos;
        if (pos > last) last = pos;
      end
      own_fail = burst(bucket, own, first, last, strb, data, open_entries);
      if (own_fail) begin
        mark_bad(bucket, w);
        if (!skip[mate]) mark_stale(bucket, mate);
      end else begin
        clear_bad(bucket, w);
        if (whole) begin
          clear_stale(bucket, w);
          if (!skip[mate]) clear_stale(bucket, mate);
        end
      end

      // Other pair
      other_fail = 0;
      strb = '0;
      data = '0;
      first = 4;
      last = -1;
      for (int x = 2 * (1 - own); x < 2 * (1 - own) + 2; x++) begin
        if (!skip[x]) begin
          int pos;
          pos = 2 * (x % 2) + 1;
          strb[pos] = TOP_STRB;
          data[pos] = {top_word(x, tags), {(DATA_W - TOP_BITS) {1'b0}}};
          if (pos < first) first = pos;
          if (pos > last) last = pos;
        end
      end
      if (last >= 0) begin
        other_fail = burst(bucket, 1 - own, first, last, strb, data, open_entries);
        for (int x = 2 * (1 - own); x < 2 * (1 - own) + 2; x++) begin
          if (!skip[x]) begin
            if (other_fail) mark_stale(bucket, x);
            else if (whole) clear_stale(bucket, x);
          end
        end
      end
    endfunction

    function ftab_rsp_t base_rsp(ftab_req_t q, ftab_status_e status);
      ftab_rsp_t x;
      x = '0;
      x.status = status;
      x.op = q.op;
      x.tag = q.tag;
      x.bucket = q.bucket;
      return x;
    endfunction

    function void add(pending_c p, ftab_rsp_t x, bit check_rec, bit walk_hit = 0,
                      bit has_alt = 0, flow_rec_t alt_rec = '0, flow_rec_t care = '1);
      expect_t e;
      e.rsp = x;
      e.check_rec = check_rec;
      e.walk_hit = walk_hit;
      e.has_alt = has_alt;
      e.alt_rec = alt_rec;
      e.care = care;
      p.items.push_back(e);
    endfunction

    // Ways a lookup reads: home way, the rest of a pair whose bit is set
    function bit [3:0] lookup_ways(int bucket, way_t home);
      bit [3:0] m;
      int hp;
      hp = home[1];
      m = '0;
      m[home] = 1'b1;
      if (hint[bucket][hp]) begin
        m[2*hp]   = 1'b1;
        m[2*hp+1] = 1'b1;
      end
      if (hint[bucket][1-hp]) begin
        m[2*(1-hp)]   = 1'b1;
        m[2*(1-hp)+1] = 1'b1;
      end
      return m;
    endfunction

    function bit is_closed(flow_rec_t rec);
      return rec.body.state == FST_CLOSED || rec.body.state == FST_RESET;
    endfunction

    // Model of one request, applied when the request is accepted
    function void ref_apply(ftab_req_t q, pending_c p);
      op_beats = 0;
      beats_known = 1'b1;
      rounds = 1;
      p.way = int'(q.way);
      ref_bucket(int'(q.bucket));
      case (q.op)
        FOP_LOOKUP, FOP_LOOKUP_INSERT: ref_lookup(q, p);
        FOP_WRITE: ref_write(q, p);
        FOP_DELETE, FOP_REPLACE: ref_pair_op(q, p);
        default: ref_walk(q, p);
      endcase
    endfunction

    function void ref_lookup(ftab_req_t q, pending_c p);
      int bkt;
      bit [3:0] rd;
      bit [3:0] err;
      bit any_err;
      int hit;
      bkt = int'(q.bucket);
      rd = lookup_ways(bkt, q.home_way);
      op_beats = 2 * $countones(rd);
      hit = -1;
      any_err = 0;
      for (int w = 0; w < TAB_WAYS; w++) begin
        err[w] = rd[w] && way_rd_err(bkt, w);
        any_err |= err[w];
        if (rd[w] && !err[w] && rec_at(bkt, w).body.valid && !is_bad(bkt, w) &&
            rec_at(bkt, w).body.key == q.key)
          hit = w;
      end
      if (hit >= 0) begin
        ftab_rsp_t x;
        int k;
        x = base_rsp(q, FST_HIT);
        x.way = way_t'(hit);
        x.rec = rec_at(bkt, hit);
        // A hit on a way with a write-back in flight may be answered from the write data, whose
        // top word is the one the requester sent
        k = bkt * TAB_WAYS + hit;
        if (q.op == FOP_LOOKUP && wb_live.exists(k) && wb_live[k].size() != 0) begin
          add(p, x, 1, 0, 1, wb_live[k][$], rec_care(bkt, hit));
        end else begin
          add(p, x, 1, 0, 0, '0, rec_care(bkt, hit));
        end
        if (any_err) ref_rd_errs++;
      end else if (any_err) begin
        add(p, base_rsp(q, FST_RD_ERR), 0);
        ref_rd_errs++;
        // Whether an insert still reads the rest of a marked bucket is not specified
        if (q.op == FOP_LOOKUP_INSERT) beats_known = 1'b0;
      end else if (q.op == FOP_LOOKUP) begin
        add(p, base_rsp(q, FST_MISS), 0);
      end else begin
        ref_insert(q, p, rd);
      end
    endfunction

    // Home way, its partner, then the lower and the upper way of the other pair
    function int choose_way(int bkt, way_t home, tags_t t);
      int order[4];
      order[0] = int'(home);
      order[1] = int'(home) ^ 1;
      order[2] = (int'(home) & 2) ^ 2;
      order[3] = order[2] + 1;
      foreach (order[i]) if (!t[order[i]].valid && !is_bad(bkt, order[i])) return order[i];
      return -1;
    endfunction

    // Insert after a miss. The home way's directory tells the ways that were not read, unless
    // the bucket is marked or full, when the rest of the bucket is read first.
    function void ref_insert(ftab_req_t q, pending_c p, bit [3:0] rd);
      int bkt;
      way_t home;
      int pick;
      tags_t t;
      tags_t after;
      bit [3:0] second;
      bit disp;
      logic [GEN_W-1:0] gen;
      flow_rec_t rec;
      bit own_fail;
      bit other_fail;
      ftab_rsp_t x;
      bkt = int'(q.bucket);
      home = q.home_way;
      pick = -1;
      if (!marked(bkt)) begin
        t = known_tags(bkt, rd, int'(home));
        pick = choose_way(bkt, home, t);
      end else if ((~rd & ~bad_ways(bkt)) == '0) begin
        // Every way left unread is a bad place, so the reads settle the bucket
        t = known_tags(bkt, rd, int'(home));
        pick = choose_way(bkt, home, t);
      end
      if ((marked(bkt) && (~rd & ~bad_ways(bkt)) != '0) || pick < 0) begin
        second = ~rd;
        if (second != '0) begin
          rounds = 2;
          op_beats += 2 * $countones(second);
          for (int w = 0; w < TAB_WAYS; w++) begin
            if (second[w] && way_rd_err(bkt, w)) begin
              add(p, base_rsp(q, FST_RD_ERR), 0);
              ref_rd_errs++;
              return;
            end
          end
        end
        t = known_tags(bkt, 4'b1111, int'(home));
        pick = choose_way(bkt, home, t);
      end
      if (pick < 0) begin
        add(p, full_rsp(q), 1);
        return;
      end
      disp = (pick != int'(home));
      gen = t[pick].gen + 1'b1;
      after = t;
      after[pick].valid = 1'b1;
      after[pick].disp = disp;
      after[pick].gen = gen;
      rec = ref_new(q.key, gen, disp);
      write_bucket(bkt, pick, 1'b1, rec, after, 1'b1, 1'b0, '0, own_fail, other_fail);
      // The answer leaves before the writes, with a zero directory
      x = base_rsp(q, FST_INSERTED);
      x.way = way_t'(pick);
      x.rec = rec;
      add(p, x, 1);
      ref_inserts++;
      if (own_fail) begin
        // Whether the record of FST_WR_ERR carries the directory that was written is not specified
        x = base_rsp(q, FST_WR_ERR);
        x.way = way_t'(pick);
        x.rec = rec;
        add(p, x, 1, 0, 1, with_top(rec, top_word(pick, after)));
      end
      if (disp) hint[bkt][pick/2] = 1'b1;
      if (own_fail || other_fail) ref_wr_errs++;
    endfunction

    // Write-back: the record without its top word, or whole into a bad place
    function void ref_write(ftab_req_t q, pending_c p);
      int bkt;
      int pos;
      bit was_bad;
      logic [3:0][KEEP_W-1:0] strb;
      logic [3:0][DATA_W-1:0] data;
      bkt = int'(q.bucket);
      was_bad = is_bad(bkt, q.way);
      pos = 2 * (q.way % 2);
      strb = '0;
      data = '0;
      strb[pos] = '1;
      data[pos] = q.rec[DATA_W-1:0];
      strb[pos+1] = was_bad ? '1 : ~TOP_STRB;
      data[pos+1] = q.rec[REC_W-1:DATA_W];
      wb_live[bkt*TAB_WAYS+q.way].push_back(q.rec);
      if (burst(bkt, q.way / 2, pos, pos + 1, strb, data)) begin
        ftab_rsp_t x;
        x = base_rsp(q, FST_WR_ERR);
        x.way = q.way;
        x.rec = q.rec;
        add(p, x, 1);
        ref_wr_errs++;
        mark_bad(bkt, q.way);
      end else begin
        // A restored place keeps its entry for the directory it brought
        if (was_bad) begin
          mark_stale(bkt, q.way);
          clear_bad(bkt, q.way);
        end
        add(p, base_rsp(q, FST_DONE), 0);
      end
    endfunction

    // Delete or replace: the pair of the way, the other pair from the way's directory unless the
    // bucket is marked
    function void ref_pair_op(ftab_req_t q, pending_c p);
      int bkt;
      way_t way;
      way_t mate;
      bit [3:0] rd_ok;
      bit any_err;
      bit mate_err;
      bit mate_ok;
      bit mate_live;
      bit whole;
      bit own_only;
      bit [3:0] known;
      bit own_fail;
      bit other_fail;
      tags_t t;
      tags_t after;
      flow_rec_t old;
      bkt = int'(q.bucket);
      way = q.way;
      mate = way ^ 2'd1;
      if (q.op == FOP_REPLACE && is_bad(bkt, way)) begin
        // The whole bucket is read and offered again
        op_beats = 8;
        any_err = 0;
        for (int w = 0; w < TAB_WAYS; w++) any_err |= way_rd_err(bkt, w);
        if (any_err) begin
          add(p, base_rsp(q, FST_RD_ERR), 0);
          ref_rd_errs++;
        end else begin
          add(p, full_rsp(q), 1);
        end
        return;
      end
      op_beats = 4;
      if (way_rd_err(bkt, way)) begin
        add(p, base_rsp(q, FST_RD_ERR), 0);
        ref_rd_errs++;
        beats_known = 1'b0;
        // A delete that cannot read its place leaves it reading as empty
        if (q.op == FOP_DELETE) mark_bad(bkt, way);
        return;
      end
      rd_ok = '0;
      rd_ok[way] = 1'b1;
      mate_err = way_rd_err(bkt, mate);
      rd_ok[mate] = !mate_err;
      any_err = mate_err;
      whole = 1'b1;
      own_only = 1'b0;
      known = rd_ok;
      if (marked(bkt) && (bad_ways(bkt) & (way[1] ? 4'b0011 : 4'b1100)) != (way[1] ? 4'b0011 : 4'b1100)) begin
        rounds = 2;
        op_beats += 4;
        for (int x = 2 * (1 - way[1]); x < 2 * (1 - way[1]) + 2; x++) begin
          if (way_rd_err(bkt, x)) begin
            any_err = 1'b1;
            if (!(bad_read_known && is_bad(bkt, x))) own_only = 1'b1;
          end else begin
            rd_ok[x] = 1'b1;
          end
        end
        // The partner's read counts like those of the second round
        if (mate_err && !(bad_read_known && is_bad(bkt, mate))) own_only = 1'b1;
        known = rd_ok;
        if (bad_read_known) for (int x = 0; x < TAB_WAYS; x++) if (is_bad(bkt, x)) known[x] = 1'b1;
        whole = (known == 4'b1111);
      end else if (marked(bkt)) begin
        // The other pair is all bad places, so the pair's reads settle the bucket
        if (mate_err && !is_bad(bkt, mate)) own_only = 1'b1;
        known = rd_ok | bad_ways(bkt);
        whole = (known == 4'b1111);
      end
      if (any_err) ref_rd_errs++;
      t = known_tags(bkt, rd_ok, int'(way));
      // A bad partner is left out of the pair's bit like one that could not be read
      mate_ok = !mate_err && !is_bad(bkt, mate);
      mate_live = t[mate].valid && t[mate].disp;
      after = t;
      old = rec_at(bkt, way);
      if (q.op == FOP_DELETE) begin
        after[way].valid = 1'b0;
        write_bucket(bkt, way, 1'b0, '0, after, whole, own_only, whole ? 4'b0000 : ~known, own_fail,
                     other_fail);
        if (own_fail) begin
          ftab_rsp_t x;
          x = base_rsp(q, FST_WR_ERR);
          x.way = way;
          x.rec = '0;
          x.rec.body.gen = t[way].gen;
          x.rec.disp = t[way].disp;
          add(p, x, 1);
          if (mate_ok && mate_live) hint[bkt][way[1]] = 1'b1;
        end else begin
          if (mate_ok) hint[bkt][way[1]] = mate_live;
          add(p, base_rsp(q, FST_DONE), 0);
        end
      end else begin
        ftab_rsp_t x;
        bit disp;
        logic [GEN_W-1:0] gen;
        flow_rec_t rec;
        x = base_rsp(q, FST_DONE);
        x.way = way;
        x.rec = old;
        // A free way has no victim
        if (old.body.valid) begin
          add(p, x, 1, 0, 0, '0, rec_care(bkt, way));
          ref_replaced++;
        end
        disp = (q.home_way != way);
        gen = t[way].gen + 1'b1;
        after[way].valid = 1'b1;
        after[way].disp = disp;
        after[way].gen = gen;
        rec = ref_new(q.key, gen, disp);
        write_bucket(bkt, way, 1'b1, rec, after, whole, own_only, whole ? 4'b0000 : ~known, own_fail,
                     other_fail);
        if (own_fail) begin
          x = base_rsp(q, FST_WR_ERR);
          x.way = way;
          x.rec = rec;
          add(p, x, 1, 0, 1, with_top(rec, top_word(way, after)));
          if (mate_ok ? (disp || mate_live) : disp) hint[bkt][way[1]] = 1'b1;
        end else begin
          if (mate_ok) hint[bkt][way[1]] = disp || mate_live;
          else if (disp) hint[bkt][way[1]] = 1'b1;
          x = base_rsp(q, FST_INSERTED);
          x.way = way;
          x.rec = rec;
          add(p, x, 1);
          ref_inserts++;
        end
      end
      if (own_fail || other_fail) ref_wr_errs++;
      // A failed read of a marked bucket leaves every directory of the bucket stale
      if (own_only) begin
        for (int x = 0; x < TAB_WAYS; x++) mark_stale(bkt, x);
      end
    endfunction

    function void ref_walk(ftab_req_t q, pending_c p);
      int bkt;
      bit any_err;
      bkt = int'(q.bucket);
      op_beats = 8;
      any_err = 0;
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (way_rd_err(bkt, w)) begin
          any_err = 1;
        end else if (rec_at(bkt, w).body.valid && !is_bad(bkt, w)) begin
          ftab_rsp_t x;
          x = base_rsp(q, FST_HIT);
          x.way = way_t'(w);
          x.rec = rec_at(bkt, w);
          add(p, x, 1, 1, 0, '0, rec_care(bkt, w));
        end
      end
      add(p, base_rsp(q, any_err ? FST_RD_ERR : FST_DONE), 0);
      if (any_err) ref_rd_errs++;
    endfunction

    // The oldest burst expected under a key, which has one
    function wr_burst_t take_burst(int key);
      wr_burst_t b;
      b = wr_expect[key].pop_front();
      if (wr_expect[key].size() == 0) wr_expect.delete(key);
      wr_open--;
      return b;
    endfunction

    // A write-back's answer has left
    function void wb_retire(int bucket, int way);
      int k;
      k = bucket * TAB_WAYS + way;
      if (wb_live.exists(k)) begin
        if (wb_live[k].size() != 0) void'(wb_live[k].pop_front());
        if (wb_live[k].size() == 0) wb_live.delete(k);
      end
    endfunction
  endclass

  ftab_ref_c rm = new();

  // Error injection, seen by the memory models and the reference model alike
  function automatic void inject_rd(int port, longint unsigned addr);
    if (trace_bucket >= 0) $display("%0d read error on port %0d at %h", cycle, port, addr);
    if (port == 0) begin
      u_mem0.inject_rd_err(addr);
      rm.rd_err0[addr] = 1'b1;
    end else begin
      u_mem1.inject_rd_err(addr);
      rm.rd_err1[addr] = 1'b1;
    end
  endfunction

  function automatic void inject_wr(int port, longint unsigned addr);
    if (trace_bucket >= 0) $display("%0d write error on port %0d at %h", cycle, port, addr);
    if (port == 0) begin
      u_mem0.inject_wr_err(addr);
      rm.wr_err0[addr] = 1'b1;
    end else begin
      u_mem1.inject_wr_err(addr);
      rm.wr_err1[addr] = 1'b1;
    end
  endfunction

  function automatic void clear_errs();
    u_mem0.clear_errors();
    u_mem1.clear_errors();
    rm.rd_err0.delete();
    rm.rd_err1.delete();
    rm.wr_err0.delete();
    rm.wr_err1.delete();
  endfunction

  // Response checking
  function automatic bit same(expect_t e, ftab_rsp_t x);
    if (x.status != e.rsp.status || x.op != e.rsp.op || x.tag != e.rsp.tag ||
        x.bucket != e.rsp.bucket)
      return 0;
    if (e.check_rec && x.way != e.rsp.way) return 0;
    if (e.check_rec && ((x.rec ^ e.rsp.rec) & e.care) != '0 &&
        !(e.has_alt && ((x.rec ^ e.alt_rec) & e.care) == '0))
      return 0;
    if (e.rsp.status == FST_FULL &&
        (x.victim_order != e.rsp.victim_order || x.way_valid != e.rsp.way_valid))
      return 0;
    return 1;
  endfunction

  // Answers of both channels; a write-back answer in the same cycle is checked first
  always @(posedge clk) begin
    if (rst_n && wb_rsp_valid && wb_rsp_ready) begin
      if (wb_rsp.op != FOP_WRITE) fail("answer to another request on the write-back channel");
      check_rsp(wb_rsp, 1'b1);
    end
    if (rst_n && rsp_valid && rsp_ready) begin
      if (rsp.op == FOP_WRITE) fail("write-back answered on the request channel");
      check_rsp(rsp, 1'b0);
    end
  end

  task automatic check_rsp(ftab_rsp_t rsp, bit write_back);
    begin
      int t;
      pending_c p;
      int k;
      t = (write_back ? TAGS : 0) + int'(rsp.tag);
      if (write_back && wb_by_bucket) t = WB_BY_BUCKET + int'(rsp.bucket);
      last_progress = cycle;
      rsp_count++;
      if (int'(rsp.bucket) == trace_bucket) begin
        $display("%0d answer %s way %0d tag %0d", cycle, rsp.status.name(), rsp.way, t);
      end
      if (!pend.exists(t)) begin
        fail($sformatf("response for idle tag %0d status %s", t, rsp.status.name()));
      end else begin
        p = pend[t];
        if (bucket_order[p.bucket].size() == 0 || bucket_order[p.bucket][0] != t) begin
          fail($sformatf(
               "tag %0d (%s %s) answered out of order in bucket %0d",
               t,
               p.op.name(),
               rsp.status.name(),
               p.bucket
               ));
        end
        k = -1;
        for (int i = 0; i < p.items.size(); i++) begin
          if (k < 0 && (p.items[i].walk_hit || i == 0 || !p.items[0].walk_hit)) begin
            if (p.items[i].walk_hit == (rsp.status == FST_HIT && p.op == FOP_WALK) && same(
                    p.items[i], rsp
                )) begin
              k = i;
            end
          end
          if (!p.items[i].walk_hit) break;
        end
        if (k >= 0 && p.items[k].has_alt &&
            ((rsp.rec ^ p.items[k].rsp.rec) & p.items[k].care) != '0) begin
          alt_answers[rsp.status.name()]++;
        end
        if (k < 0) begin
          fail($sformatf(
               "tag %0d op %s bucket %0d: unexpected %s way %0d, expected %s way %0d",
               t,
               p.op.name(),
               p.bucket,
               rsp.status.name(),
               rsp.way,
               p.items[0].rsp.status.name(),
               p.items[0].rsp.way
               ));
          $display("  answered key port_lo %0d, taken at %0d, bucket order head %0d of %0d",
                   rsp.rec.body.key.port_lo, p.start, bucket_order[p.bucket][0],
                   bucket_order[p.bucket].size());
          if (rsp.status == p.items[0].rsp.status && rsp.rec != p.items[0].rsp.rec) begin
            $display("  record answered %h", rsp.rec);
            $display("  record expected %h", p.items[0].rsp.rec);
          end
          p.items.delete();
        end else begin
          p.items.delete(k);
        end
        if (p.items.size() == 0) begin
          latency_sum += cycle - p.start;
          latency_n++;
          last_latency = int'(cycle - p.start);
          void'(bucket_order[p.bucket].pop_front());
          if (p.op == FOP_WRITE) rm.wb_retire(p.bucket, p.way);
          pend.delete(t);
          if (flow_of_tag.exists(t)) begin
            flow_open.delete(flow_of_tag[t]);
            flow_of_tag.delete(t);
          end
          if (t >= WB_BY_BUCKET) begin
            open_wb--;
          end else if (t >= TAGS) begin
            free_wb_tags.push_back(t - TAGS);
            open_wb--;
          end else begin
            free_tags.push_back(t);
            open_req--;
          end
        end
      end
    end
  endtask

  // Counters
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_inc[CNT_TAB_INSERT]) dut_inserts++;
      if (cnt_inc[CNT_TAB_REPLACED]) dut_replaced++;
      if (cnt_inc[CNT_MEM_RD_ERR]) dut_rd_errs++;
      if (cnt_inc[CNT_MEM_WR_ERR]) dut_wr_errs++;
      if (cnt_inc[CNT_BAD_PLACE_FULL]) begin
        dut_bad_full++;
        $display("%0d bad-place table full counted", cycle);
      end
      if (evt_valid && evt_ready) begin
        last_evt = evt;
        evt_count++;
        if (evt.body.etype != EVT_MEM_ERROR) fail("event of another type than memory error");
        if (evt.body.status[2]) evt_write++;
        if (evt.body.status[3]) evt_full++;
        if (evt.body.status[1:0] > 2'd1) fail("memory-error event names no table port");
        else evt_port[evt.body.status[0]]++;
      end
    end
  end

  // Write bursts of each port, checked in bucket order against the bursts the model expects.
  // Initialization bursts are left out.
  typedef struct {
    axi_a_t a;
    bit init;
  } aw_seen_t;

  aw_seen_t aw_seen0[$];
  aw_seen_t aw_seen1[$];
  axi_w_t w_seen0[$];
  axi_w_t w_seen1[$];
  longint unsigned wr_checked = 0;

  function automatic void check_burst(int port, aw_seen_t a, axi_w_t beats[4]);
    int key;
    wr_burst_t e;
    if (a.init) return;
    key = int'(a.a.addr >> 8) * 2 + port;
    if (!rm.wr_expect.exists(key)) begin
      fail($sformatf("unexpected write burst on port %0d at %h, %0d beats", port, a.a.addr,
                     int'(a.a.len) + 1));
      return;
    end
    e = rm.take_burst(key);
    wr_checked++;
    if (longint'(a.a.addr) != e.addr || int'(a.a.len) != e.last - e.first) begin
      fail($sformatf("write burst on port %0d at %h with %0d beats, expected %h with %0d", port,
                     a.a.addr, int'(a.a.len) + 1, e.addr, e.last - e.first + 1));
      return;
    end
    for (int i = 0; i <= e.last - e.first && i < 4; i++) begin
      logic [DATA_W-1:0] mask;
      for (int j = 0; j < KEEP_W; j++) mask[8*j+:8] = {8{e.strb[e.first+i][j]}};
      mask &= e.care[e.first+i];
      if (beats[i].strb != e.strb[e.first+i]) begin
        fail($sformatf("write burst on port %0d at %h, beat %0d strobes %h, expected %h", port,
                       a.a.addr, i, beats[i].strb, e.strb[e.first+i]));
      end else if ((beats[i].data & mask) != (e.data[e.first+i] & mask)) begin
        fail($sformatf("write burst on port %0d at %h, beat %0d data differs", port, a.a.addr, i));
        $display("  written  %h", beats[i].data & mask);
        $display("  expected %h", e.data[e.first+i] & mask);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen0.delete();
      aw_seen1.delete();
      w_seen0.delete();
      w_seen1.delete();
    end else begin
      if (aw_valid[0] && aw_ready[0]) aw_seen0.push_back('{aw[0], init_busy});
      if (aw_valid[1] && aw_ready[1]) aw_seen1.push_back('{aw[1], init_busy});
      if (w_valid[0] && w_ready[0]) w_seen0.push_back(w[0]);
      if (w_valid[1] && w_ready[1]) w_seen1.push_back(w[1]);
      while (aw_seen0.size() != 0 && w_seen0.size() > int'(aw_seen0[0].a.len)) begin
        axi_w_t beats[4];
        aw_seen_t a;
        a = aw_seen0.pop_front();
        for (int i = 0; i <= int'(a.a.len); i++) begin
          axi_w_t beat;
          beat = w_seen0.pop_front();
          if (i < 4) beats[i] = beat;
        end
        check_burst(0, a, beats);
      end
      while (aw_seen1.size() != 0 && w_seen1.size() > int'(aw_seen1[0].a.len)) begin
        axi_w_t beats[4];
        aw_seen_t a;
        a = aw_seen1.pop_front();
        for (int i = 0; i <= int'(a.a.len); i++) begin
          axi_w_t beat;
          beat = w_seen1.pop_front();
          if (i < 4) beats[i] = beat;
        end
        check_burst(1, a, beats);
      end
    end
  end

  // Event back-pressure, short enough that no event is dropped
  always @(posedge clk) begin
    evt_ready <= ($urandom_range(3) != 0);
  end

  // Response backpressure. The context manager takes every write-back answer at once, and only
  // the write-back tests hold them back.
  int wb_rsp_stall_percent = 0;

  always @(posedge clk) begin
    rsp_ready <= ($urandom_range(99) >= rsp_stall_percent);
    wb_rsp_ready <= ($urandom_range(99) >= wb_rsp_stall_percent);
  end

  // Watchdog
  longint unsigned max_cycles = 3_000_000;
  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: cycle limit %0d reached", max_cycles);
    if (rst_n && pend.size() != 0 && cycle - last_progress > 20000) begin
      $display(
          "busy %0d i1 %0b park %0b go %0b i2 %0b fire %0b free %0b rdpend %0d/%0d wrpend %0d/%0d",
          $countones(u_dut.state.busy), u_dut.u_issue.i1_valid_r, u_dut.i1_park, u_dut.i1_go,
          u_dut.u_issue.i2_valid_r, u_dut.i2_fire, u_dut.u_issue.free_avail,
          $countones(u_dut.state.rd_pend[0]), $countones(u_dut.state.rd_pend[1]),
          $countones(u_dut.state.wr_pend[0]), $countones(u_dut.state.wr_pend[1]));
      $display("i1 op %s bucket %0d live %h", u_dut.i1_op_r.req.op.name(),
               u_dut.i1_op_r.req.bucket, u_dut.u_issue.i1_live);
      for (int e = 0; e < 2 ** AXI_ID_W; e++) begin
        if (u_dut.state.busy[e]) begin
          $display(
              "entry %0d bucket %0d park %0b next %0b wphase %0b dep %0b rdp %0b%0b wrp %0b%0b",
              e, u_dut.state.bucket[e], u_dut.state.park[e], u_dut.state.next_valid[e], u_dut.state.wphase[e],
              u_dut.state.dep_valid[e], u_dut.state.rd_pend[1][e], u_dut.state.rd_pend[0][e],
              u_dut.state.wr_pend[1][e], u_dut.state.wr_pend[0][e]);
        end
      end
      $fatal(1, "watchdog: no response for 20000 cycles with %0d requests open", pend.size());
    end
  end

  // Driver
  // Requests are driven at the falling edge; the monitor takes them at the rising edge.
  // Write-backs go on their own channel, and each channel takes one request at a time here.
  task automatic send(ftab_req_t q);
    if (q.op == FOP_WRITE && wb_by_bucket) begin
      q.tag = '0;
    end else if (q.op == FOP_WRITE) begin
      wait (free_wb_tags.size() != 0);
      q.tag = TM_W'(free_wb_tags.pop_front());
    end else begin
      wait (free_tags.size() != 0);
      q.tag = TM_W'(free_tags.pop_front());
    end
    while ($urandom_range(99) < req_gap_percent) @(negedge clk);
    if (q.op == FOP_WRITE) begin
      while (wb_valid) @(negedge clk);
      wb <= q;
      wb_valid <= 1'b1;
      do @(negedge clk); while (wb_valid);
    end else begin
      while (req_valid) @(negedge clk);
      req <= q;
      req_valid <= 1'b1;
      do @(negedge clk); while (req_valid);
    end
  endtask

  longint unsigned taken_at[int];

  function automatic int tag_key(ftab_req_t q);
    if (q.op == FOP_WRITE && wb_by_bucket) return WB_BY_BUCKET + int'(q.bucket);
    return (q.op == FOP_WRITE ? TAGS : 0) + int'(q.tag);
  endfunction

  function automatic void accept(ftab_req_t q);
    pending_c p;
    int key;
    key = tag_key(q);
    if (int'(q.bucket) == trace_bucket) begin
      $display("%0d take %s key %0d way %0d port_lo %0d home %0d hint %b", cycle, q.op.name(), key,
               q.way, (q.op == FOP_WRITE) ? q.rec.body.key.port_lo : q.key.port_lo, q.home_way,
               rm.hint[trace_bucket]);
      for (int w = 0; w < TAB_WAYS; w++) begin
        $display("    way %0d valid %0b disp %0b gen %0d port_lo %0d bad %0b stale %0b top %h", w,
                 rm.rec_at(trace_bucket, w).body.valid, rm.rec_at(trace_bucket, w).disp,
                 rm.rec_at(trace_bucket, w).body.gen, rm.rec_at(trace_bucket, w).body.key.port_lo,
                 rm.is_bad(trace_bucket, w), rm.stale.exists(trace_bucket * TAB_WAYS + w),
                 rm.rec_at(trace_bucket, w)[REC_W-1-:TOP_BITS]);
      end
    end
    taken_at[key] = cycle;
    p = new();
    p.bucket = int'(q.bucket);
    p.op = q.op;
    p.start = cycle;
    rm.ref_apply(q, p);
    pend[key] = p;
    bucket_order[p.bucket].push_back(key);
    if (key >= TAGS) open_wb++;
    else open_req++;
    req_count++;
    last_progress = cycle;
  endfunction

  // A write-back taken in the same cycle as a request is the earlier of the two
  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      accept(wb);
      wb_valid <= 1'b0;
    end
    if (rst_n && req_valid && req_ready) begin
      accept(req);
      req_valid <= 1'b0;
    end
  end

  function automatic bit mems_idle();
    return u_mem0.idle() && u_mem1.idle() && u_wide0.idle() && u_wide1.idle();
  endfunction

  // A hit is answered before the other port's beats are back, and an insert before its writes,
  // so the memories must go quiet and every expected write burst must have been seen
  task automatic drain();
    int quiet;
    quiet = 0;
    while (pend.size() != 0 || !mems_idle() || rm.wr_open != 0) begin
      @(posedge clk);
      if (pend.size() == 0 && mems_idle() && rm.wr_open != 0) quiet++;
      else quiet = 0;
      if (quiet > 2000) begin
        fail($sformatf("%0d expected write bursts never sent", rm.wr_open));
        foreach (rm.wr_expect[k]) begin
          $display("  port %0d at %h, %0d beats", rm.wr_expect[k][0].port, rm.wr_expect[k][0].addr,
                   rm.wr_expect[k][0].last - rm.wr_expect[k][0].first + 1);
        end
        rm.wr_expect.delete();
        rm.wr_open = 0;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic ftab_req_t mk(ftab_op_e op, int bucket, int n = 0, int way = 0);
    ftab_req_t q;
    q = '0;
    q.op = op;
    q.bucket = bucket_t'(bucket);
    q.key = rm.key_of(bucket, n);
    q.home_way = rm.home_of(n);
    q.way = way_t'(way);
    return q;
  endfunction

  // A write-back of a stored flow with new state and time
  // With reuse, the engine has raised the generation for a reuse of the flow's ports.
  function automatic ftab_req_t mk_write(int bucket, int way, flow_state_e state, int seen,
                                         bit reuse = 0);
    ftab_req_t q;
    flow_rec_t rec;
    q = mk(FOP_WRITE, bucket, 0, way);
    rec = rm.rec_at(bucket, way);
    if (reuse) rec.body.gen = rec.body.gen + 1'b1;
    rec.body.state = state;
    rec.body.last_seen = 32'(seen);
    rec.body.dirs[0].pkts = rec.body.dirs[0].pkts + 1;
    rec.body.first_seen = 32'($urandom);
    q.rec = rec;
    return q;
  endfunction

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void ref_clear();
    rm.img.delete();
    rm.hint.delete();
    rm.bad.delete();
    rm.stale.delete();
    rm.dead.delete();
    rm.wr_expect.delete();
    rm.wr_open = 0;
    rm.wb_live.delete();
    rm.dir_x.delete();
    pend.delete();
    bucket_order.delete();
    free_tags.delete();
    for (int t = 0; t < TAGS; t++) free_tags.push_back(t);
    free_wb_tags.delete();
    for (int t = 0; t < TAGS; t++) free_wb_tags.push_back(t);
  endfunction

  task automatic table_init(int log2);
    longint unsigned wr0;
    longint unsigned t0;
    cfg.table_log2 = 5'(log2);
    wr0 = u_mem0.wr_beats + u_mem1.wr_beats;
    t0 = cycle;
    @(posedge clk);
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    @(posedge clk);
    if (!init_busy) fail("initialization did not start");
    while (init_busy) begin
      if (req_ready) fail("request accepted during initialization");
      @(posedge clk);
    end
    if (!init_done) fail("initialization done not raised");
    if (u_mem0.wr_beats + u_mem1.wr_beats - wr0 != longint'(8) << log2) begin
      fail($sformatf(
           "initialization wrote %0d beats for %0d buckets",
           u_mem0.wr_beats + u_mem1.wr_beats - wr0,
           1 << log2
           ));
    end
    $display("init: %0d buckets in %0d cycles", 1 << log2, cycle - t0);
    rm.hint.delete();
    rm.bad.delete();
    rm.stale.delete();
    rm.dead.delete();
    if (bad_full) fail("bad-place full status still set after initialization");
    // A bucket whose initialization write failed is read whole, with the failed port's ways bad
    // and still holding what they held
    for (int bkt = 0; bkt < (1 << log2); bkt++) begin
      bit [1:0] port_err;
      port_err = '0;
      for (int a = 0; a < 256; a += 64) begin
        if (rm.beat_wr_err(0, longint'(bkt) * 256 + longint'(a))) port_err[0] = 1'b1;
        if (rm.beat_wr_err(1, longint'(bkt) * 256 + longint'(a))) port_err[1] = 1'b1;
      end
      for (int w = 0; w < TAB_WAYS; w++) begin
        if (!port_err[w/2]) begin
          rm.img.delete(bkt * TAB_WAYS + w);
          rm.dir_x.delete(bkt * TAB_WAYS + w);
        end
      end
      if (port_err != '0) begin
        rm.hint[bkt] = 2'b11;
        rm.ref_wr_errs++;
        for (int w = 0; w < TAB_WAYS; w++) if (port_err[w/2]) rm.mark_bad(bkt, w);
      end
    end
  endtask

  function automatic void set_latency(int lo, int hi);
    u_mem0.set_latency(lo, hi);
    u_mem1.set_latency(lo, hi);
  endfunction

  // Random traffic over a few buckets so that operations collide
  task automatic random_ops(int count, int buckets, int keys, bit writes = 1);
    for (int i = 0; i < count; i++) begin
      int bkt;
      int n;
      int way;
      int pct;
      ftab_req_t q;
      bkt = $urandom_range(buckets - 1) * 5;
      rm.ref_bucket(bkt);
      n   = $urandom_range(keys - 1);
      way = $urandom_range(3);
      pct = $urandom_range(99);
      if (pct < 35) begin
        q = mk(FOP_LOOKUP, bkt, n);
      end else if (pct < 63) begin
        q = mk(FOP_LOOKUP_INSERT, bkt, n);
      end else if (pct < 78) begin
        q = mk(FOP_LOOKUP, bkt, n);
        if (writes) begin
          for (int k = 0; k < TAB_WAYS; k++) begin
            if (rm.rec_at(bkt, (way + k) % 4).body.valid) begin
              q = mk_write(bkt, (way + k) % 4, flow_state_e'($urandom_range(4)),
                           $urandom_range(50), $urandom_range(7) == 0);
              break;
            end
          end
        end
      end else if (pct < 88) begin
        q = mk(FOP_DELETE, bkt, 0, way);
      end else if (pct < 94) begin
        bit present;
        present = 0;
        for (int k = 0; k < TAB_WAYS; k++) begin
          if (rm.rec_at(bkt, k).body.valid && rm.rec_at(bkt, k).body.key == rm.key_of(bkt, n))
            present = 1;
        end
        q = present ? mk(FOP_LOOKUP, bkt, n) : mk(FOP_REPLACE, bkt, n, way);
      end else begin
        q = mk(FOP_WALK, bkt);
      end
      send(q);
    end
  endtask

  // Read commands taken by the memories, counted apart from the beats that come back
  longint unsigned ar_count = 0;
  always @(posedge clk) begin
    for (int q = 0; q < 2; q++) if (rst_n && ar_valid[q] && ar_ready[q]) ar_count++;
  end

  function automatic longint unsigned rd_beats();
    return u_mem0.rd_beats + u_mem1.rd_beats + u_wide0.rd_beats + u_wide1.rd_beats;
  endfunction

  // One request alone; returns the read beats it caused, which must be those of the model when
  // nothing else was in flight. last_rounds holds the model's read round trips.
  int last_rounds = 0;

  task automatic single(ftab_req_t q, output longint unsigned beats);
    longint unsigned b0;
    longint unsigned want;
    bit alone;
    bit known;
    int rd0;
    int wr0;
    int ref_rd0;
    int ref_wr0;
    alone = (pend.size() == 0 && mems_idle());
    b0 = rd_beats();
    rd0 = dut_rd_errs;
    wr0 = dut_wr_errs;
    ref_rd0 = rm.ref_rd_errs;
    ref_wr0 = rm.ref_wr_errs;
    send(q);
    want = rm.op_beats;
    known = rm.beats_known;
    last_rounds = rm.rounds;
    drain();
    beats = rd_beats() - b0;
    if (alone && (dut_rd_errs - rd0 != rm.ref_rd_errs - ref_rd0 ||
                  dut_wr_errs - wr0 != rm.ref_wr_errs - ref_wr0)) begin
      fail($sformatf("%s of bucket %0d counted %0d read and %0d write errors, the model %0d and %0d",
                     q.op.name(), int'(q.bucket), dut_rd_errs - rd0, dut_wr_errs - wr0,
                     rm.ref_rd_errs - ref_rd0, rm.ref_wr_errs - ref_wr0));
    end
    if (alone && known && beats != want) begin
      fail($sformatf("%s of bucket %0d read %0d beats, the model %0d", q.op.name(), int'(q.bucket),
                     beats, want));
    end
  endtask

  task automatic expect_beats(string what, longint unsigned got, longint unsigned want);
    if (got != want) fail($sformatf("%s read %0d beats, expected %0d", what, got, want));
    else $display("%s: %0d beats", what, got);
  endtask

  // Tests
  task automatic test_random(int count);
    int wr_errs;
    set_latency(8, 220);
    u_mem0.stall_percent = 10;
    u_mem1.stall_percent = 10;
    rsp_stall_percent = 20;
    req_gap_percent = 20;
    table_init(4);
    // Beats that fail every write for the whole run, so bad places come and go under traffic
    if ($value$plusargs("wr_errs=%d", wr_errs)) begin
      for (int i = 0; i < wr_errs; i++) begin
        int way;
        way = $urandom_range(3);
        inject_wr(way / 2, rm.way_addr($urandom_range(2) * 5, way) + 64 * $urandom_range(1));
      end
    end
    random_ops(count / 2, 3, 10);
    rsp_stall_percent = 0;
    req_gap_percent   = 0;
    random_ops(count / 2, 3, 10);
    drain();
  endtask

  // Every write on one port fails for a while. The buckets are as many as the bad-place table
  // holds, because which bucket finds it full depends on the order of operations on different
  // buckets, which is free.
  task automatic test_wr_bursts(int count);
    set_latency(8, 220);
    rsp_stall_percent = 20;
    table_init(7);
    for (int port = 0; port < 2; port++) begin
      for (int b = 0; b < 16; b++) begin
        for (int a = 0; a < 256; a += 64) inject_wr(port, longint'(b * 5) * 256 + longint'(a));
      end
      random_ops(count, 16, 10);
      drain();
      clear_errs();
      // A requester writes back only flows it holds, so no write-backs follow the burst. A random
      // one could restore a deleted flow whose place was bad and copy it.
      random_ops(count, 16, 10, 1'b0);
      drain();
    end
    if (bad_full) fail("the bad-place table was found full");
  endtask

  task automatic test_hint();
    longint unsigned beats;
    table_init(4);
    // X (home 0) and Y (home 1) fill pair 0, Z (home 0) goes to way 2 and sets only pair 1's bit
    single(mk(FOP_LOOKUP_INSERT, 2, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 2, 1), beats);
    single(mk(FOP_LOOKUP_INSERT, 2, 4), beats);
    if (rm.rec_at(2, 2).body.key != rm.key_of(2, 4) || rm.hint[2] != 2'b10)
      fail("displaced case not set up");
    single(mk(FOP_LOOKUP, 2, 4), beats);
    expect_beats("lookup of Z displaced into pair 1", beats, 6);
    single(mk(FOP_LOOKUP, 2, 0), beats);
    expect_beats("lookup of X in its home way", beats, 6);
    // Deleting Z clears pair 1's bit
    single(mk(FOP_DELETE, 2, 0, 2), beats);
    single(mk(FOP_LOOKUP, 2, 0), beats);
    expect_beats("lookup of X after deleting Z", beats, 2);
    single(mk(FOP_LOOKUP, 2, 4), beats);
    expect_beats("lookup of deleted Z", beats, 2);
    // Two displaced flows in pair 1: the bit stays until both are gone
    single(mk(FOP_LOOKUP_INSERT, 2, 8), beats);
    single(mk(FOP_LOOKUP_INSERT, 2, 5), beats);
    if (rm.hint[2] != 2'b10) fail("two displaced flows not set up");
    single(mk(FOP_DELETE, 2, 0, 2), beats);
    single(mk(FOP_LOOKUP, 2, 5), beats);
    expect_beats("lookup of second displaced flow", beats, 6);
    single(mk(FOP_DELETE, 2, 0, 3), beats);
    single(mk(FOP_LOOKUP, 2, 1), beats);
    expect_beats("lookup after both displaced flows deleted", beats, 2);
    // A flow displaced into its partner way sets its own pair's bit, which stays while it lives
    single(mk(FOP_DELETE, 2, 0, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 2, 5), beats);
    if (rm.hint[2] != 2'b01) fail("partner displacement not set up");
    single(mk(FOP_LOOKUP, 2, 5), beats);
    expect_beats("lookup of a flow displaced into its partner way", beats, 4);
    single(mk(FOP_DELETE, 2, 0, 1), beats);
    single(mk(FOP_LOOKUP, 2, 5), beats);
    expect_beats("same lookup after deleting the partner", beats, 4);
    single(mk(FOP_DELETE, 2, 0, 0), beats);
    single(mk(FOP_LOOKUP, 2, 5), beats);
    expect_beats("same lookup after deleting the flow", beats, 2);
  endtask

  task automatic test_full();
    longint unsigned beats;
    table_init(4);
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 7, n), beats);
    single(mk_write(7, 0, FST_OPEN, 30), beats);
    single(mk_write(7, 1, FST_CLOSED, 40), beats);
    single(mk_write(7, 2, FST_OPEN, 10), beats);
    single(mk_write(7, 3, FST_RESET, 40), beats);
    single(mk(FOP_LOOKUP_INSERT, 7, 5), beats);
    expect_beats("insert into a full bucket", beats, 8);
    // Replace the first victim, way 1, then find the new flow there
    single(mk(FOP_REPLACE, 7, 5, 1), beats);
    single(mk(FOP_LOOKUP, 7, 5), beats);
    single(mk(FOP_LOOKUP, 7, 1), beats);
    single(mk(FOP_WALK, 7), beats);
    expect_beats("walk", beats, 8);
    // Equal times and states order by way
    for (int w = 0; w < 4; w++) single(mk_write(7, w, FST_OPEN, 5), beats);
    single(mk(FOP_LOOKUP_INSERT, 7, 6), beats);
  endtask

  task automatic test_errors();
    longint unsigned beats;
    table_init(4);
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 3, n), beats);
    for (int n = 0; n < 2; n++) single(mk(FOP_LOOKUP_INSERT, 9, n), beats);
    // Read errors on each port
    inject_rd(0, rm.way_addr(3, 0) + 64);
    single(mk(FOP_LOOKUP, 3, 0), beats);
    single(mk(FOP_LOOKUP, 3, 1), beats);
    single(mk(FOP_WALK, 3), beats);
    single(mk(FOP_DELETE, 3, 0, 1), beats);
    inject_rd(1, rm.way_addr(3, 3));
    single(mk(FOP_LOOKUP, 3, 3), beats);
    single(mk(FOP_REPLACE, 3, 13, 3), beats);
    single(mk(FOP_LOOKUP_INSERT, 3, 6), beats);
    clear_errs();
    // Write errors on each port
    inject_wr(0, rm.way_addr(9, 1));
    single(mk_write(9, 1, FST_CLOSED, 9), beats);
    single(mk(FOP_LOOKUP, 9, 1), beats);
    single(mk(FOP_DELETE, 9, 0, 1), beats);
    inject_wr(1, rm.way_addr(9, 2) + 64);
    single(mk(FOP_LOOKUP_INSERT, 9, 2), beats);
    single(mk(FOP_LOOKUP, 9, 2), beats);
    single(mk(FOP_LOOKUP_INSERT, 9, 6), beats);
    single(mk(FOP_DELETE, 9, 0, 0), beats);
    clear_errs();
    // Errors under random traffic
    set_latency(8, 200);
    // A lookup answered from a write in flight reads no memory, so writes stay out while reads fail
    for (int i = 0; i < 12; i++) begin
      int bkt;
      int way;
      bit rd_err;
      bkt = $urandom_range(2) * 5;
      way = $urandom_range(3);
      rd_err = $urandom_range(1);
      if (rd_err) begin
        if (way < 2) inject_rd(0, rm.way_addr(bkt, way) + 64 * $urandom_range(1));
        else inject_rd(1, rm.way_addr(bkt, way) + 64 * $urandom_range(1));
      end else begin
        if (way < 2) inject_wr(0, rm.way_addr(bkt, way) + 64 * $urandom_range(1));
        else inject_wr(1, rm.way_addr(bkt, way) + 64 * $urandom_range(1));
      end
      random_ops(150, 3, 10, !rd_err);
      drain();
      clear_errs();
    end
  endtask

  // Write-back of a flow that the table lost to a failed insert, built as the requester would
  function automatic ftab_req_t mk_restore(int bucket, int n, int way, int seen);
    ftab_req_t q;
    q = mk(FOP_WRITE, bucket, n, way);
    q.rec = rm.ref_new(rm.key_of(bucket, n), rm.rec_at(bucket, way).body.gen + 1'b1,
                       way != int'(rm.home_of(n)));
    q.rec.body.last_seen = 32'(seen);
    q.rec.body.dirs[1].pkts = 32'd3;
    return q;
  endfunction

  function automatic int dut_bad_places();
    int n = 0;
    for (int e = 0; e < mly_ftab_pkg::BAD_ENTRIES; e++) begin
      if (u_dut.u_bad.valid_r[e]) n += $countones(u_dut.u_bad.ways_r[e]);
    end
    return n;
  endfunction

  function automatic int dut_bad_entries();
    int n = 0;
    for (int e = 0; e < mly_ftab_pkg::BAD_ENTRIES; e++) if (u_dut.u_bad.valid_r[e]) n++;
    return n;
  endfunction

  // Bad places, and entries of the bad-location table, which stale directories hold as well
  task automatic expect_bad(string what, int count);
    if (rm.bad.size() != count) begin
      fail($sformatf("%s: model holds %0d bad places, expected %0d", what, rm.bad.size(), count));
    end
    if (dut_bad_places() != count) begin
      fail($sformatf("%s: table holds %0d bad places, expected %0d", what, dut_bad_places(), count
           ));
    end
    if (dut_bad_entries() != rm.bad_buckets()) begin
      fail($sformatf("%s: table has %0d entries in use, the model %0d", what, dut_bad_entries(),
                     rm.bad_buckets()));
    end
  endtask

  // Record of a way as the memory holds it
  function automatic flow_rec_t mem_rec(int bucket, int way);
    longint unsigned addr;
    addr = rm.way_addr(bucket, way);
    if (way < 2) return {u_mem0.peek_beat(addr + 64), u_mem0.peek_beat(addr)};
    return {u_mem1.peek_beat(addr + 64), u_mem1.peek_beat(addr)};
  endfunction

  // Every way of the bucket in memory equals the model's image
  function automatic void check_memory(string what, int bucket);
    for (int w = 0; w < TAB_WAYS; w++) begin
      if (((mem_rec(bucket, w) ^ rm.rec_at(bucket, w)) & rm.rec_care(bucket, w)) != '0) begin
        fail($sformatf("%s: way %0d of bucket %0d in memory differs from the model", what, w,
                       bucket));
        $display("  memory %h", mem_rec(bucket, w));
        $display("  model  %h", rm.rec_at(bucket, w));
      end
    end
  endfunction

  // The top word of every way in memory holds the bucket's directory: entry k of way w holds
  // valid, displaced bit and generation of way w ^ (k + 1) as that way's own record has them.
  // Bad places are not written and stale directories may be wrong, so they are left out, and so
  // are the entries describing a bad place.
  function automatic void check_dirs(string what, int bucket);
    check_memory(what, bucket);
    for (int w = 0; w < TAB_WAYS; w++) begin
      flow_rec_t rec;
      if (rm.is_bad(bucket, w) || rm.stale.exists(bucket * TAB_WAYS + w)) continue;
      rec = mem_rec(bucket, w);
      for (int k = 0; k < DIR_ENTRIES; k++) begin
        int other;
        other = w ^ (k + 1);
        if (rm.is_bad(bucket, other)) continue;
        if (rm.dir_x.exists(bucket * TAB_WAYS + w) && rm.dir_x[bucket*TAB_WAYS+w][k]) continue;
        // The generation of a valid way's entry may be older than the way's own
        if (rec.dir[k].valid != mem_rec(bucket, other).body.valid ||
            rec.dir[k].disp != mem_rec(bucket, other).disp ||
            (!rec.dir[k].valid && rec.dir[k].gen != mem_rec(bucket, other).body.gen)) begin
          fail($sformatf("%s: directory entry %0d of way %0d in bucket %0d is %h, way %0d holds %h",
                         what, k, w, bucket, rec.dir[k], other, rm.tag_of(mem_rec(bucket, other))));
        end
      end
    end
  endfunction

  task automatic test_bad();
    longint unsigned beats;
    ftab_req_t q;
    table_init(4);
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 3, n), beats);
    single(mk_write(3, 2, FST_CLOSED, 7), beats);

    // Port 0: a failed write-back, then every operation on the place
    inject_wr(0, rm.way_addr(3, 1));
    single(mk_write(3, 1, FST_OPEN, 20), beats);
    clear_errs();
    expect_bad("failed write-back", 1);
    single(mk(FOP_LOOKUP, 3, 1), beats);
    single(mk(FOP_WALK, 3), beats);
    single(mk(FOP_LOOKUP_INSERT, 3, 5), beats);
    expect_beats("insert whose home way is bad", beats, 8);
    single(mk(FOP_REPLACE, 3, 5, 1), beats);
    expect_beats("replace of a bad way", beats, 8);
    single(mk_write(3, 1, FST_OPEN, 21), beats);
    expect_bad("write-back after the failure", 0);
    single(mk(FOP_LOOKUP, 3, 1), beats);

    // Port 1: a failed insert loses the new flow until its write-back
    table_init(4);
    single(mk(FOP_LOOKUP_INSERT, 5, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 5, 1), beats);
    inject_wr(1, rm.way_addr(5, 2) + 64);
    single(mk(FOP_LOOKUP_INSERT, 5, 4), beats);
    clear_errs();
    expect_bad("failed displaced insert", 1);
    // The failed insert still sets the pair's bit, which the restored flow needs
    single(mk(FOP_LOOKUP, 5, 4), beats);
    expect_beats("lookup of the lost displaced flow", beats, 6);
    single(mk(FOP_REPLACE, 5, 12, 2), beats);
    single(mk_restore(5, 4, 2, 30), beats);
    expect_bad("write-back of the lost flow", 0);
    single(mk(FOP_LOOKUP, 5, 4), beats);
    expect_beats("lookup of the restored displaced flow", beats, 6);
    single(mk(FOP_LOOKUP_INSERT, 5, 8), beats);

    // Port 1: a failed replace, then a delete of the place
    inject_wr(1, rm.way_addr(5, 3));
    single(mk(FOP_REPLACE, 5, 13, 3), beats);
    clear_errs();
    expect_bad("failed replace", 1);
    single(mk(FOP_LOOKUP, 5, 8), beats);
    single(mk(FOP_LOOKUP, 5, 13), beats);
    single(mk(FOP_DELETE, 5, 0, 3), beats);
    expect_bad("delete of the bad place", 0);
    single(mk(FOP_LOOKUP_INSERT, 5, 13), beats);

    // Port 0: a failed delete leaves the old flow unreachable, and a replace of a free way
    inject_wr(0, rm.way_addr(5, 0) + 64);
    single(mk(FOP_DELETE, 5, 0, 0), beats);
    clear_errs();
    expect_bad("failed delete", 1);
    single(mk(FOP_LOOKUP, 5, 0), beats);
    single(mk(FOP_DELETE, 5, 0, 0), beats);
    single(mk(FOP_REPLACE, 5, 16, 0), beats);
    expect_bad("after the second delete", 0);

    // A lookup parked behind a failed write-back reads the bucket and misses the place
    table_init(4);
    single(mk(FOP_LOOKUP_INSERT, 6, 0), beats);
    set_latency(60, 60);
    inject_wr(0, rm.way_addr(6, 0));
    fork
      send(mk_write(6, 0, FST_OPEN, 40));
      begin
        repeat (3) @(negedge clk);
        send(mk(FOP_LOOKUP, 6, 0));
      end
    join
    drain();
    clear_errs();
    expect_bad("write-back with a parked lookup", 1);
    fork
      send(mk_write(6, 0, FST_OPEN, 41));
      begin
        repeat (3) @(negedge clk);
        send(mk(FOP_LOOKUP, 6, 0));
      end
    join
    drain();
    expect_bad("repaired with a parked lookup", 0);

    // A delete that cannot read its place leaves it reading as empty
    table_init(4);
    single(mk(FOP_LOOKUP_INSERT, 4, 0), beats);
    inject_rd(0, rm.way_addr(4, 0) + 64);
    single(mk(FOP_DELETE, 4, 0, 0), beats);
    clear_errs();
    expect_bad("delete that could not read its place", 1);
    single(mk(FOP_LOOKUP, 4, 0), beats);
    single(mk(FOP_DELETE, 4, 0, 0), beats);
    expect_bad("second delete", 0);

    // Full table: a failed place in a seventeenth bucket marks that bucket bad until initialization
    table_init(5);
    for (int b = 0; b < 17; b++) single(mk(FOP_LOOKUP_INSERT, b, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 0, 1), beats);
    for (int b = 0; b < 16; b++) inject_wr(0, rm.way_addr(b, 0));
    inject_wr(0, rm.way_addr(0, 1));
    for (int b = 0; b < 16; b++) single(mk_write(b, 0, FST_OPEN, 50 + b), beats);
    expect_bad("sixteen failed places", 16);
    single(mk_write(0, 1, FST_OPEN, 70), beats);
    expect_bad("a second place of a listed bucket", 17);
    if (bad_full) fail("bad-place full status set with room left");
    inject_wr(0, rm.way_addr(16, 0));
    single(mk_write(16, 0, FST_OPEN, 71), beats);
    expect_bad("a place that found no room", 17);
    if (!bad_full) fail("bad-place full status not set");
    single(mk(FOP_LOOKUP, 16, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 16, 1), beats);
    single(mk(FOP_LOOKUP, 0, 1), beats);
    single(mk(FOP_LOOKUP, 15, 0), beats);
    clear_errs();
    single(mk_write(7, 0, FST_OPEN, 72), beats);
    expect_bad("one place repaired", 16);
    single(mk_write(16, 0, FST_OPEN, 73), beats);
    single(mk(FOP_LOOKUP, 16, 0), beats);
    single(mk(FOP_LOOKUP, 7, 0), beats);
    if (!bad_full) fail("bad-place full status not kept");
    // Initialization forgets every bad place and the status
    table_init(5);
    expect_bad("after initialization", 0);
  endtask

  task automatic test_init();
    longint unsigned beats;
    // Stale data in the memories, then initialization clears every bucket of the configured size
    for (int bkt = 0; bkt < 64; bkt++) begin
      u_mem0.poke_beat(longint'(bkt) * 256 + 64, {DATA_W{1'b1}});
      u_mem1.poke_beat(longint'(bkt) * 256 + 192, {DATA_W{1'b1}});
    end
    table_init(6);
    for (int bkt = 0; bkt < 64; bkt++) begin
      for (int a = 0; a < 256; a += 64) begin
        if (u_mem0.peek_beat(
                longint'(bkt * 256) + longint'(a)
            ) != '0 || u_mem1.peek_beat(
                longint'(bkt * 256) + longint'(a)
            ) != '0) begin
          fail($sformatf("bucket %0d not cleared", bkt));
        end
      end
    end
    single(mk(FOP_WALK, 17), beats);
    single(mk(FOP_LOOKUP, 63, 0), beats);
    expect_beats("lookup after initialization", beats, 2);
    // A failed initialization write leaves the bucket to be read whole
    inject_wr(1, longint'(5) * 256 + 64);
    table_init(4);
    clear_errs();
    expect_bad("failed initialization write on port 1", 2);
    single(mk(FOP_LOOKUP, 5, 0), beats);
    expect_beats("lookup of a bucket whose initialization failed", beats, 8);
    // Its failed ways are never taken by an insert, the other port's are
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 5, n), beats);
    inject_wr(0, longint'(9) * 256);
    inject_wr(1, longint'(9) * 256 + 128);
    table_init(4);
    clear_errs();
    expect_bad("failed initialization writes on both ports", 4);
    single(mk(FOP_LOOKUP_INSERT, 9, 1), beats);
    single(mk(FOP_LOOKUP, 9, 1), beats);
  endtask

  task automatic test_latency();
    longint unsigned beats;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(4);
    single(mk(FOP_LOOKUP_INSERT, 4, 0), beats);
    $display("latency: insert into a free home way %0d cycles, overhead %0d cycles", last_latency,
             last_latency - LAT_400NS);
    if (last_latency - LAT_400NS > 24) fail("insert overhead above 24 cycles");
    single(mk(FOP_LOOKUP, 4, 0), beats);
    $display("latency: hit %0d cycles, overhead %0d cycles over the %0d-cycle memory latency",
             last_latency, last_latency - LAT_400NS, LAT_400NS);
    if (last_latency - LAT_400NS > 12) fail("hit overhead above 12 cycles");
    single(mk(FOP_LOOKUP, 4, 1), beats);
    $display("latency: miss %0d cycles, overhead %0d cycles", last_latency,
             last_latency - LAT_400NS);
    if (last_latency - LAT_400NS > 12) fail("miss overhead above 12 cycles");
    single(mk(FOP_LOOKUP_INSERT, 4, 4), beats);
    $display("latency: insert whose home way is taken and partner not read %0d cycles, %0s",
             last_latency, $sformatf("overhead %0d cycles (%0d beats)", last_latency - LAT_400NS,
                                     beats));
    if (last_latency - LAT_400NS > 24) fail("insert overhead above 24 cycles per read");
    single(mk(FOP_LOOKUP, 4, 4), beats);
    $display("latency: hit on a displaced flow %0d cycles, overhead %0d cycles (%0d beats)",
             last_latency, last_latency - LAT_400NS, beats);
    single(mk(FOP_LOOKUP, 4, 8), beats);
    $display("latency: miss with pair 0 read whole %0d cycles, overhead %0d cycles (%0d beats)",
             last_latency, last_latency - LAT_400NS, beats);
    if (last_latency - LAT_400NS > 12) fail("miss overhead above 12 cycles");

    // A full bucket is read whole before the answer, a second round trip
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 6, n), beats);
    single(mk(FOP_LOOKUP_INSERT, 6, 4), beats);
    $display("latency: insert into a full bucket %0d cycles, overhead %0d cycles over two reads",
             last_latency, last_latency - 2 * LAT_400NS);
    expect_beats("insert into a full bucket", beats, 8);
    if (last_latency - 2 * LAT_400NS > 48) fail("insert overhead above 24 cycles per read");
  endtask

  // Request b of a pair, sent gap cycles after request a was taken
  task automatic send_pair(ftab_req_t a, ftab_req_t b, int gap);
    longint unsigned t0;
    send(a);
    t0 = cycle;
    while (cycle - t0 < longint'(gap)) @(negedge clk);
    send(b);
  endtask

  // The case is set up as meant when the model holds flow n in the way
  function automatic void expect_key(string what, int bucket, int way, int n);
    flow_rec_t rec;
    rec = rm.rec_at(bucket, way);
    if (!rec.body.valid || rec.body.key != rm.key_of(bucket, n))
      fail($sformatf("%s: model has no flow %0d in way %0d of bucket %0d", what, n, way, bucket));
  endfunction

  // Pair 0 of bucket b full: flow 1 in way 1 and flow 5 (home 1) displaced into way 0. With
  // stale set, the top words of pair 1 fail on the way, so the bucket trusts no directory.
  task automatic fill_pair(int b, bit stale);
    longint unsigned beats;
    single(mk(FOP_LOOKUP_INSERT, b, 1), beats);
    if (stale) inject_wr(1, longint'(b) * 256 + 64);
    single(mk(FOP_LOOKUP_INSERT, b, 5), beats);
    clear_errs();
    expect_key("order", b, 0, 5);
    if (rm.marked(b) != stale) fail($sformatf("order: bucket %0d marked %0b", b, rm.marked(b)));
  endtask

  // Insert C (flow 0, home 0), then r gap cycles after C was taken. C takes way 2, from way 0's
  // directory in one round trip, or after reading pair 1 in a second when the bucket is marked.
  task automatic order_pair(int b, ftab_req_t r, int gap, bit stale);
    longint unsigned b0;
    longint unsigned t0;
    longint unsigned want;
    int rounds;
    b0 = rd_beats();
    send(mk(FOP_LOOKUP_INSERT, b, 0));
    want = rm.op_beats;
    rounds = rm.rounds;
    t0 = cycle;
    while (cycle - t0 < longint'(gap)) @(negedge clk);
    send(r);
    want += rm.op_beats;
    drain();
    if (rounds != (stale ? 2 : 1)) fail($sformatf("order: model gives C %0d round trips", rounds));
    if (rd_beats() - b0 != want) begin
      fail($sformatf("order: C and %s of bucket %0d read %0d beats, the model %0d", r.op.name(), b,
                     rd_beats() - b0, want));
    end
  endtask

  // Requests of one bucket behind an insert, which takes one round trip with a trusted directory
  // and two in a marked bucket. The model applies them in arrival order, and the monitor checks
  // each answer and the order per bucket.
  task automatic test_order();
    longint unsigned beats;
    int gaps[4] = '{1, 16, 145, 200};
    set_latency(LAT_400NS, LAT_400NS);
    table_init(6);
    foreach (gaps[i]) begin
      for (int stale = 0; stale < 2; stale++) begin
        int b;
        b = 10 * i + 5 * stale;

        // D (home 2) waits for C and takes way 3
        fill_pair(b, stale);
        order_pair(b, mk(FOP_LOOKUP_INSERT, b, 2), gaps[i], stale);
        expect_key("insert order", b, 2, 0);
        expect_key("insert order", b, 3, 2);

        // A delete of the way C takes clears C again
        fill_pair(b + 1, stale);
        order_pair(b + 1, mk(FOP_DELETE, b + 1, 0, 2), gaps[i], stale);
        if (rm.rec_at(b + 1, 2).body.valid) fail("delete behind an insert: model keeps way 2");
        single(mk(FOP_LOOKUP, b + 1, 0), beats);

        // A replace of that way returns C as the old flow
        fill_pair(b + 2, stale);
        order_pair(b + 2, mk(FOP_REPLACE, b + 2, 6, 2), gaps[i], stale);
        expect_key("replace behind an insert", b + 2, 2, 6);

        // A lookup of C must see it
        fill_pair(b + 3, stale);
        order_pair(b + 3, mk(FOP_LOOKUP, b + 3, 0), gaps[i], stale);
        expect_key("lookup behind an insert", b + 3, 2, 0);
      end

      // Partner not read: C (home 0) takes way 1 from way 0's directory, so D (home 1) goes to
      // the other pair
      single(mk(FOP_LOOKUP_INSERT, 10 * i + 4, 0), beats);
      send_pair(mk(FOP_LOOKUP_INSERT, 10 * i + 4, 4), mk(FOP_LOOKUP_INSERT, 10 * i + 4, 1), gaps[i]);
      drain();
      expect_key("partner insert order", 10 * i + 4, 1, 4);
      expect_key("partner insert order", 10 * i + 4, 2, 1);
    end
  endtask

  // Round trips of the last request sent alone, from its latency at the fixed memory latency
  task automatic expect_rounds(string what, int rounds, longint unsigned beats,
                               longint unsigned beats_want);
    $display("dir: %s %0d cycles (%0d beats)", what, last_latency, beats);
    expect_beats($sformatf("dir: %s", what), beats, beats_want);
    if (rounds == 1 && last_latency - LAT_400NS > 24) begin
      fail($sformatf("dir: %s took %0d cycles, more than one round trip", what, last_latency));
    end
    if (rounds == 2 && (last_latency < 2 * LAT_400NS || last_latency - 2 * LAT_400NS > 48)) begin
      fail($sformatf("dir: %s took %0d cycles, not two round trips", what, last_latency));
    end
  endtask

  // The model holds flow n in the way with generation gen
  function automatic void expect_flow(string what, int bucket, int way, int n, int gen);
    flow_rec_t rec;
    rec = rm.rec_at(bucket, way);
    expect_key(what, bucket, way, n);
    if (rec.body.gen != 8'(gen) || rec.disp != (way != int'(rm.home_of(n)))) begin
      fail($sformatf("%s: model has generation %0d, displaced %0b in way %0d of bucket %0d", what,
                     rec.body.gen, rec.disp, way, bucket));
    end
  endfunction

  // Inserts that choose their way from the home way's directory, the directories in memory after
  // every kind of change, and marked buckets that are read whole until their directories are
  // written again
  task automatic test_dir();
    longint unsigned beats;
    ftab_req_t q;
    int events;
    int writes;
    int counted;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(5);

    // Home way taken, partner not read: the partner's generation plus one, in one round trip
    single(mk(FOP_LOOKUP_INSERT, 3, 0), beats);
    for (int i = 0; i < 3; i++) begin
      single(mk(FOP_LOOKUP_INSERT, 3, 1), beats);
      single(mk(FOP_DELETE, 3, 0, 1), beats);
    end
    check_dirs("partner generation", 3);
    if (rm.hint[3] != 2'b00 || rm.rec_at(3, 1).body.gen != 8'd3) fail("partner case not set up");
    single(mk(FOP_LOOKUP_INSERT, 3, 4), beats);
    expect_rounds("insert beside its unread partner", 1, beats, 2);
    expect_flow("insert beside its unread partner", 3, 1, 4, 4);
    check_dirs("insert beside its unread partner", 3);

    // Home pair full, other pair not read: the lower free way of the other pair
    for (int n = 0; n < 3; n++) single(mk(FOP_LOOKUP_INSERT, 4, n), beats);
    single(mk(FOP_DELETE, 4, 0, 2), beats);
    if (rm.hint[4] != 2'b00) fail("other pair case not set up");
    single(mk(FOP_LOOKUP_INSERT, 4, 4), beats);
    expect_rounds("insert into the other pair, both free", 1, beats, 2);
    expect_flow("insert into the other pair, both free", 4, 2, 4, 2);
    check_dirs("insert into the other pair, both free", 4);
    for (int n = 0; n < 3; n++) single(mk(FOP_LOOKUP_INSERT, 5, n), beats);
    single(mk(FOP_LOOKUP_INSERT, 5, 4), beats);
    expect_rounds("insert into the other pair, lower way taken", 1, beats, 2);
    expect_flow("insert into the other pair, lower way taken", 5, 3, 4, 1);
    check_dirs("insert into the other pair, lower way taken", 5);

    // Every change of a way rewrites the directories, and a write-back leaves them alone
    for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, 6, n), beats);
    check_dirs("four inserts", 6);
    single(mk(FOP_DELETE, 6, 0, 1), beats);
    check_dirs("delete of way 1", 6);
    single(mk(FOP_REPLACE, 6, 6, 2), beats);
    check_dirs("replace of way 2", 6);
    single(mk(FOP_LOOKUP_INSERT, 6, 5), beats);
    check_dirs("insert into way 1 again", 6);
    single(mk(FOP_DELETE, 6, 0, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 6, 4), beats);
    check_dirs("delete and insert of way 0", 6);
    single(mk(FOP_REPLACE, 6, 9, 3), beats);
    check_dirs("replace of way 3 by a displaced flow", 6);
    q = mk_write(6, 2, FST_CLOSED, 12);
    q.rec.dir = '0;
    single(q, beats);
    check_dirs("write-back with a zero directory", 6);
    single(mk(FOP_LOOKUP, 6, 6), beats);
    single(mk(FOP_DELETE, 6, 0, 3), beats);
    single(mk(FOP_WALK, 6), beats);
    check_dirs("delete of the displaced flow", 6);

    // A write-back raises the generation of a valid way and leaves the directories with the
    // older one, and the delete and the insert after it go by the way's own
    single(mk(FOP_LOOKUP_INSERT, 10, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 10, 1), beats);
    single(mk_write(10, 1, FST_OPEN, 5, 1'b1), beats);
    check_dirs("write-back of a reused flow", 10);
    if (mem_rec(10, 1).body.gen != 8'd2 || mem_rec(10, 0).dir[0].gen != 8'd1) begin
      fail($sformatf("write-back of a reused flow: way 1 holds generation %0d, way 0's entry %0d",
                     mem_rec(10, 1).body.gen, mem_rec(10, 0).dir[0].gen));
    end
    single(mk(FOP_LOOKUP, 10, 1), beats);
    single(mk(FOP_DELETE, 10, 0, 1), beats);
    check_dirs("delete of the reused flow", 10);
    single(mk(FOP_LOOKUP_INSERT, 10, 4), beats);
    expect_rounds("insert after the reused flow", 1, beats, 2);
    expect_flow("insert after the reused flow", 10, 1, 4, 3);
    check_dirs("insert after the reused flow", 10);

    // A failed top-word write on the other port: the insert is answered as inserted, one event,
    // then the bucket is read whole once and its directories are right again
    single(mk(FOP_LOOKUP_INSERT, 7, 0), beats);
    inject_wr(1, longint'(7) * 256 + 64);
    events = evt_count;
    writes = evt_write;
    counted = dut_wr_errs;
    single(mk(FOP_LOOKUP_INSERT, 7, 1), beats);
    clear_errs();
    repeat (8) @(posedge clk);
    expect_flow("insert whose top words failed", 7, 1, 1, 1);
    if (evt_count - events != 1 || evt_write - writes != 1 || dut_wr_errs - counted != 1) begin
      fail($sformatf("failed top words: %0d events (%0d writes), %0d write errors counted",
                     evt_count - events, evt_write - writes, dut_wr_errs - counted));
    end else if (last_evt.body.status != 4'b0101 || last_evt.body.flow_id.bucket != bucket_t'(7) ||
                 last_evt.body.flow_id.way != way_t'(1) || last_evt.body.flow_id.gen != 8'd1) begin
      fail($sformatf("failed top words: event status %b, flow %0d way %0d generation %0d",
                     last_evt.body.status, last_evt.body.flow_id.bucket, last_evt.body.flow_id.way,
                     last_evt.body.flow_id.gen));
    end
    if (!rm.marked(7)) fail("failed top words: model trusts the bucket");
    expect_bad("failed top words", 0);
    single(mk(FOP_LOOKUP_INSERT, 7, 4), beats);
    expect_rounds("insert after failed top words", 2, beats, 8);
    expect_flow("insert after failed top words", 7, 2, 4, 1);
    check_dirs("insert after failed top words", 7);
    if (rm.marked(7)) fail("failed top words: model still marks the bucket");
    expect_bad("directories written again", 0);
    single(mk(FOP_LOOKUP_INSERT, 7, 8), beats);
    expect_rounds("next insert", 1, beats, 6);
    expect_flow("next insert", 7, 3, 8, 1);
    check_dirs("next insert", 7);

    // A write-back that restores a bad place leaves its directory stale, so the next insert reads
    // the bucket whole
    single(mk(FOP_LOOKUP_INSERT, 8, 0), beats);
    inject_wr(1, longint'(8) * 256);
    single(mk(FOP_LOOKUP_INSERT, 8, 2), beats);
    clear_errs();
    expect_bad("failed insert", 1);
    single(mk(FOP_LOOKUP_INSERT, 8, 3), beats);
    expect_rounds("insert beside a bad place", 2, beats, 8);
    expect_flow("insert beside a bad place", 8, 3, 3, 1);
    single(mk_restore(8, 2, 2, 30), beats);
    expect_bad("restored place", 0);
    if (!rm.marked(8)) fail("restored place: model trusts the bucket");
    single(mk(FOP_LOOKUP_INSERT, 8, 4), beats);
    expect_rounds("insert after a restored place", 2, beats, 8);
    expect_flow("insert after a restored place", 8, 1, 4, 1);
    check_dirs("insert after a restored place", 8);
    expect_bad("directories written again", 0);
    single(mk(FOP_DELETE, 8, 0, 1), beats);
    expect_beats("delete in the repaired bucket", beats, 4);
    single(mk(FOP_LOOKUP_INSERT, 8, 8), beats);
    expect_rounds("insert in the repaired bucket", 1, beats, 2);
    expect_flow("insert in the repaired bucket", 8, 1, 8, 2);
    check_dirs("insert in the repaired bucket", 8);

    // An error on a beat without strobes fails its whole burst: the record of way 0 with the top
    // word of way 1, then a delete's top words of pair 0
    inject_wr(0, longint'(9) * 256 + 128);
    single(mk(FOP_LOOKUP_INSERT, 9, 0), beats);
    clear_errs();
    expect_bad("insert whose burst fails on a beat without strobes", 1);
    single(mk(FOP_LOOKUP_INSERT, 9, 2), beats);
    single(mk_restore(9, 0, 0, 40), beats);
    single(mk(FOP_LOOKUP_INSERT, 9, 1), beats);
    check_dirs("restored after a failed burst", 9);
    expect_bad("restored after a failed burst", 0);
    inject_wr(0, longint'(9) * 256 + 128);
    single(mk(FOP_DELETE, 9, 0, 0), beats);
    clear_errs();
    expect_bad("delete whose burst fails on a beat without strobes", 1);
    single(mk(FOP_DELETE, 9, 0, 0), beats);
    check_dirs("second delete", 9);
    expect_bad("second delete", 0);

    // Deletes in a marked bucket that cannot read the partner, the other pair or both, and a
    // replace that cannot read the partner: each counts one read error and writes its own way
    // alone
    for (int c = 0; c < 4; c++) begin
      int b;
      b = 11 + c;
      for (int n = 0; n < 3; n++) single(mk(FOP_LOOKUP_INSERT, b, n), beats);
      inject_wr(0, longint'(b) * 256 + 64);
      single(mk(FOP_LOOKUP_INSERT, b, 4), beats);
      clear_errs();
      if (!rm.marked(b) || rm.bad.size() != 0) fail("delete in a marked bucket: not set up");
      if (c != 1) inject_rd(0, rm.way_addr(b, 0));
      if (c == 1 || c == 2) inject_rd(1, rm.way_addr(b, 2));
      single(mk(c == 3 ? FOP_REPLACE : FOP_DELETE, b, 7, 1), beats);
      clear_errs();
      single(mk(FOP_DELETE, b, 0, 2), beats);
      if (rm.marked(b)) fail("delete in a marked bucket: model still marks the bucket");
      check_dirs("delete in a marked bucket", b);
    end
  endtask

  // One request that must be taken within limit cycles. A request that is not taken fails the
  // run, and the answers are let through so that it can go in and the run can end.
  task automatic send_within(ftab_req_t q, int limit, string what);
    bit taken;
    longint unsigned t0;
    taken = 1'b0;
    fork
      begin
        send(q);
        taken = 1'b1;
      end
    join_none
    t0 = cycle;
    while (!taken && cycle - t0 < longint'(limit)) @(negedge clk);
    if (!taken) begin
      fail($sformatf("%s: bucket %0d not taken in %0d cycles", what, int'(q.bucket), limit));
      rsp_stall_percent = 0;
      wait (taken);
    end
  endtask

  // The table's answers are held back, as when the context manager waits for its engines, and a
  // write-back of bucket 3 is in flight. Requests of every kind queue on bucket 3, and then
  // requests of other buckets must still be taken and sent to memory. Taking no answer until
  // the last of them is in is what the context manager does while its drain waits for room in
  // the request queue.
  task automatic test_park();
    longint unsigned beats;
    longint unsigned b0;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(6);
    for (int n = 0; n < 3; n++) single(mk(FOP_LOOKUP_INSERT, 3, n), beats);

    // Fill the answer path, then start the write-back whose completion waits behind it
    rsp_stall_percent = 100;
    for (int i = 0; i < 6; i++) send(mk(FOP_LOOKUP, 20 + i, 0));
    repeat (400) @(negedge clk);
    send(mk_write(3, 0, FST_OPEN, 40));
    repeat (400) @(negedge clk);

    // Every kind of request parks on bucket 3, a write-back among them
    send_within(mk(FOP_LOOKUP_INSERT, 3, 5), 100, "insert behind a write");
    send_within(mk_write(3, 1, FST_CLOSED, 41), 100, "write-back behind an insert");
    send_within(mk(FOP_LOOKUP, 3, 5), 100, "lookup behind a write-back");
    send_within(mk(FOP_DELETE, 3, 0, 2), 100, "delete");
    send_within(mk(FOP_REPLACE, 3, 6, 2), 100, "replace");
    send_within(mk(FOP_WALK, 3), 100, "walk");
    send_within(mk_write(3, 0, FST_OPEN, 42), 100, "second write-back");
    send_within(mk(FOP_LOOKUP, 3, 0), 100, "lookup behind the second write-back");

    // Other buckets go to memory meanwhile
    b0 = ar_count;
    for (int i = 0; i < 16; i++) begin
      send_within(mk(FOP_LOOKUP_INSERT, 30 + i, i), 100, "insert of another bucket");
    end
    send_within(mk_write(3, 2, FST_OPEN, 43), 100, "write-back of the busy bucket");
    repeat (400) @(negedge clk);
    if (ar_count - b0 < 16) begin
      fail($sformatf(
           "%0d reads sent for 16 inserts of free buckets while answers were held", ar_count - b0));
    end
    $display("park: %0d entries parked, %0d reads sent for other buckets",
             $countones(u_dut.state.park), ar_count - b0);
    rsp_stall_percent = 0;
    drain();
    expect_key("park", 3, 3, 5);
    expect_key("park", 3, 2, 6);
  endtask

  // Bucket of throughput flow f, scattered like a keyed hash
  function automatic int flow_bucket(int f, int spread);
    logic [31:0] h;
    h = 32'(f) * 32'h9e37_79b1;
    h = h ^ (h >> 15);
    h = h * 32'h85eb_ca77;
    h = h ^ (h >> 13);
    return int'(h % 32'(spread));
  endfunction

  // Flows placed in the full-size table through the memory models, as inserts would place them
  bit placed[];

  // Hint words of the placed flows, loaded into each bank of the hint RAM (banks of 16 tiles)
  localparam int unsigned HINT_WORDS = (1 << TAB_LOG2_MAX) / 16;
  localparam int unsigned HINT_BANK_WORDS = (HINT_WORDS < 32768) ? HINT_WORDS : 32768;
  logic [31:0] hint_image[HINT_WORDS];
  event hint_load;

  for (genvar b = 0; b < HINT_WORDS / HINT_BANK_WORDS; b++) begin : g_hint_load
    always @(hint_load) begin
      for (int a = 0; a < HINT_BANK_WORDS; a++) begin
        u_dut.u_issue.u_bits.u_hint.g_bank[b].u_ram.mem[a] = hint_image[b*HINT_BANK_WORDS+a];
      end
    end
  end

  task automatic place_flows(int flows, int spread);
    int skipped;
    int displaced;
    skipped = 0;
    displaced = 0;
    placed = new[flows];
    for (int word = 0; word < (1 << TAB_LOG2_MAX) / 16; word++)
      hint_image[word] = '0;
    for (int f = 0; f < flows; f++) begin
      int bkt;
      int home;
      int pick;
      flow_rec_t rec;
      bkt  = flow_bucket(f, spread);
      home = int'(rm.home_of(f));
      pick = -1;
      if (!rm.rec_at(bkt, home).body.valid) pick = home;
      else if (!rm.rec_at(bkt, home ^ 1).body.valid) pick = home ^ 1;
      else if (!rm.rec_at(bkt, (home ^ 2) & 2).body.valid) pick = (home ^ 2) & 2;
      else if (!rm.rec_at(bkt, (home ^ 2) | 1).body.valid) pick = (home ^ 2) | 1;
      if (pick < 0) begin
        skipped++;
        continue;
      end
      rec = rm.ref_new(rm.key_of(bkt, f), 8'd1, pick != home);
      rec.body.last_seen = 32'(f);
      rm.set_rec(bkt, pick, rec);
      rm.ref_bucket(bkt);
      if (pick != home) begin
        rm.hint[bkt][pick/2] = 1'b1;
        displaced++;
      end
      placed[f] = 1'b1;
    end
    // Placed records carry the directory of their bucket. The top words of free ways are left
    // zero, which no lookup can tell apart, to keep the memories small.
    foreach (rm.img[k]) begin
      int bkt;
      int way;
      tags_t tags;
      flow_rec_t rec;
      longint unsigned addr;
      bkt = k / TAB_WAYS;
      way = k % TAB_WAYS;
      for (int w = 0; w < TAB_WAYS; w++) tags[w] = rm.tag_of(rm.rec_at(bkt, w));
      rec = rm.with_top(rm.img[k], rm.top_word(way, tags));
      rm.img[k] = rec;
      addr = rm.way_addr(bkt, way);
      if (way < 2) begin
        u_wide0.poke_beat(addr, rec[DATA_W-1:0]);
        u_wide0.poke_beat(addr + 64, rec[REC_W-1:DATA_W]);
      end else begin
        u_wide1.poke_beat(addr, rec[DATA_W-1:0]);
        u_wide1.poke_beat(addr + 64, rec[REC_W-1:DATA_W]);
      end
    end
    foreach (rm.hint[bkt]) begin
      if (rm.hint[bkt] != 2'b00) begin
        hint_image[bkt>>4][2*(bkt%16)+:2] = rm.hint[bkt];
      end
    end
    ->hint_load;
    @(negedge clk);
    $display("placed %0d flows in %0d buckets, %0d outside their home way, %0d left out",
             flows - skipped, spread, displaced, skipped);
  endtask

  // Way of a placed flow, from the model
  function automatic int placed_way(int f, int spread);
    for (int w = 0; w < TAB_WAYS; w++) begin
      if (rm.rec_at(flow_bucket(f, spread), w).body.key == rm.key_of(flow_bucket(f, spread), f))
        return w;
    end
    return 0;
  endfunction

  function automatic longint unsigned wr_beats();
    return u_mem0.wr_beats + u_mem1.wr_beats + u_wide0.wr_beats + u_wide1.wr_beats;
  endfunction

  // Write-backs of placed flows, one per lookup sent, none to a bucket with an operation open
  int lookups_sent;

  task automatic wb_stream(int count, int flows, int spread);
    for (int i = 0; i < count; i++) begin
      int f;
      wait (free_wb_tags.size() != 0 && lookups_sent > i);
      do
      f = $urandom_range(flows - 1);
      while (!placed[f] || flow_open.exists(
          flow_bucket(f, spread)
      ));
      flow_open[flow_bucket(f, spread)] = 1'b1;
      flow_of_tag[TAGS+free_wb_tags[0]] = flow_bucket(f, spread);
      send(mk_write(flow_bucket(f, spread), placed_way(f, spread), FST_OPEN, i));
    end
  endtask

  task automatic test_throughput(int count, int flows, bit full_size);
    longint unsigned t0;
    longint unsigned b0;
    longint unsigned w0;
    longint unsigned wb_open_sum;
    int wb_open_max;
    bit with_wb;
    longint unsigned open_sum;
    longint unsigned open_n;
    int open_max;
    bit measuring;
    int spread;
    set_latency(LAT_400NS, LAT_400NS);
    if (full_size) begin
      // No initialization of 4 Mi buckets: every way the lookups read is placed or reads as zero
      spread = 1 << TAB_LOG2_MAX;
      cfg.table_log2 = 5'(TAB_LOG2_MAX);
      place_flows(flows, spread);
    end else begin
      table_init(16);
      if (!$value$plusargs("buckets=%d", spread)) spread = 65536;
      for (int f = 0; f < flows; f++) send(mk(FOP_LOOKUP_INSERT, flow_bucket(f, spread), f));
      drain();
      placed = new[flows];
      foreach (placed[f]) placed[f] = 1'b1;
    end
    open_sum = 0;
    open_n = 0;
    open_max = 0;
    wb_open_sum = 0;
    wb_open_max = 0;
    measuring = 1;
    fork
      begin
        while (measuring) begin
          @(posedge clk);
          open_sum += longint'(open_req);
          open_n++;
          if (open_req > open_max) open_max = open_req;
          wb_open_sum += longint'(open_wb);
          if (open_wb > wb_open_max) wb_open_max = open_wb;
        end
      end
    join_none
    if (!$value$plusargs("gap=%d", req_gap_percent)) req_gap_percent = 0;
    with_wb = $test$plusargs("wb");
    lookups_sent = 0;
    t0 = cycle;
    b0 = rd_beats();
    w0 = wr_beats();
    // One write-back of another placed flow per lookup, as at target 1 where almost every miss
    // evicts a dirty line
    if (with_wb) begin
      fork
        wb_stream(count, flows, spread);
      join_none
    end
    // Never two lookups of one bucket at a time, as with the context manager at full table size
    for (int i = 0; i < count; i++) begin
      int f;
      wait (free_tags.size() != 0);
      do
      f = $urandom_range(flows - 1);
      while (!placed[f] || flow_open.exists(
          flow_bucket(f, spread)
      ));
      flow_open[flow_bucket(f, spread)] = 1'b1;
      flow_of_tag[free_tags[0]] = flow_bucket(f, spread);
      send(mk(FOP_LOOKUP, flow_bucket(f, spread), f));
      lookups_sent++;
    end
    drain();
    measuring = 0;
    $display("throughput: %0d lookups in %0d cycles, %0.3f per cycle", count, cycle - t0,
             real'(count) / real'(cycle - t0));
    $display("throughput: lookups in flight %0.1f on average, %0d at most",
             real'(open_sum) / real'(open_n), open_max);
    $display("throughput: %0.3f beats per lookup", real'(rd_beats() - b0) / real'(count));
    if (with_wb) begin
      $display("throughput: write-backs in flight %0.1f on average, %0d at most, %0d write beats",
               real'(wb_open_sum) / real'(open_n), wb_open_max, wr_beats() - w0);
    end
    if (full_size) begin
      if (real'(count) / real'(cycle - t0) < 0.8) fail("fewer than 0.8 lookups per cycle");
    end else if (open_max < 128) begin
      fail("fewer than 128 lookups in flight");
    end
  endtask


  // A write-back and a request offered together, which must both be taken in one cycle
  task automatic send_both(ftab_req_t w, ftab_req_t r);
    wait (free_tags.size() != 0 && free_wb_tags.size() != 0);
    w.tag = TM_W'(free_wb_tags.pop_front());
    r.tag = TM_W'(free_tags.pop_front());
    while (wb_valid || req_valid) @(negedge clk);
    wb <= w;
    wb_valid <= 1'b1;
    req <= r;
    req_valid <= 1'b1;
    do @(negedge clk); while (wb_valid || req_valid);
    if (taken_at[tag_key(w)] != taken_at[tag_key(r)]) begin
      fail($sformatf(
           "write-back and %s of bucket %0d not taken in one cycle", r.op.name(), int'(r.bucket)));
    end
  endtask

  // Random traffic on both channels at once. Write-backs go to ways 0 and 1 while they hold a
  // flow, and the request thread deletes and replaces only ways 2 and 3, so every write-back
  // carries the valid bit, generation and displaced bit that its way holds when it is taken. Its
  // directory may be older than the one in memory.
  task automatic dual_ops(int count, int buckets, int keys);
    bit wb_done;
    wb_done = 1'b0;
    fork
      begin
        for (int i = 0; i < count / 3; i++) begin
          int bkt;
          int way;
          bkt = $urandom_range(buckets - 1) * 5;
          rm.ref_bucket(bkt);
          way = $urandom_range(1);
          if (!rm.rec_at(bkt, way).body.valid) way ^= 1;
          if (rm.rec_at(bkt, way).body.valid) begin
            send(mk_write(bkt, way, flow_state_e'($urandom_range(4)), $urandom_range(50),
                          $urandom_range(7) == 0));
          end else begin
            @(negedge clk);
          end
        end
        wb_done = 1'b1;
      end
      begin
        for (int i = 0; i < count; i++) begin
          int bkt;
          int n;
          int pct;
          bkt = $urandom_range(buckets - 1) * 5;
          rm.ref_bucket(bkt);
          n   = $urandom_range(keys - 1);
          pct = $urandom_range(99);
          if (pct < 40) send(mk(FOP_LOOKUP, bkt, n));
          else if (pct < 75) send(mk(FOP_LOOKUP_INSERT, bkt, n));
          else if (pct < 85) send(mk(FOP_DELETE, bkt, 0, 2 + $urandom_range(1)));
          else if (pct < 93) begin
            // A flow already in the bucket is looked up instead, so no key is stored twice
            bit present;
            present = 0;
            for (int w = 0; w < TAB_WAYS; w++) begin
              if (rm.rec_at(bkt, w).body.valid && rm.rec_at(bkt, w).body.key == rm.key_of(bkt, n))
                present = 1;
            end
            if (present) send(mk(FOP_LOOKUP, bkt, n));
            else send(mk(FOP_REPLACE, bkt, n, 2 + $urandom_range(1)));
          end else send(mk(FOP_WALK, bkt));
        end
      end
    join
    wait (wb_done);
  endtask

  // Two requests in one cycle on one bucket and on one record, then random traffic on both
  // channels. The model applies the write-back first.
  task automatic test_two_lane(int count);
    longint unsigned beats;
    longint unsigned b0;
    flow_rec_t old_rec;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(6);
    for (int b = 7; b <= 14; b++) begin
      single(mk(FOP_LOOKUP_INSERT, b, 0), beats);
      single(mk(FOP_LOOKUP_INSERT, b, 1), beats);
    end

    // One record: the lookup is answered from the write data and reads nothing
    b0 = rd_beats();
    send_both(mk_write(7, 0, FST_OPEN, 40), mk(FOP_LOOKUP, 7, 0));
    drain();
    if (rd_beats() != b0) fail($sformatf("forwarded lookup read %0d beats", rd_beats() - b0));
    if (rm.rec_at(7, 0).body.last_seen != 32'd40) fail("model missed the write-back");

    // One record, lookup-insert: it reads after the write and finds the new record
    send_both(mk_write(8, 0, FST_CLOSED, 41), mk(FOP_LOOKUP_INSERT, 8, 0));
    drain();

    // One bucket, other records
    send_both(mk_write(9, 0, FST_OPEN, 42), mk(FOP_LOOKUP_INSERT, 9, 2));
    send_both(mk_write(10, 0, FST_OPEN, 43), mk(FOP_DELETE, 10, 0, 1));
    send_both(mk_write(11, 1, FST_OPEN, 44), mk(FOP_REPLACE, 11, 6, 0));
    send_both(mk_write(12, 0, FST_OPEN, 45), mk(FOP_WALK, 12));
    send_both(mk_write(13, 1, FST_OPEN, 46), mk(FOP_LOOKUP, 13, 0));
    drain();
    expect_key("insert beside a write-back", 9, 2, 2);
    if (rm.rec_at(10, 1).body.valid) fail("delete beside a write-back: model keeps way 1");
    expect_key("replace beside a write-back", 11, 0, 6);

    // A request one cycle ahead of the write-back sees the old record, one behind sees the new
    for (int gap = 0; gap < 3; gap++) begin
      old_rec = rm.rec_at(14, 0);
      send_pair(mk(FOP_LOOKUP, 14, 0), mk_write(14, 0, FST_OPEN, 50 + gap), gap);
      send_pair(mk_write(14, 1, FST_OPEN, 60 + gap), mk(FOP_LOOKUP, 14, 1), gap);
      send_pair(mk(FOP_LOOKUP_INSERT, 14, 4 + gap), mk_write(14, 0, FST_OPEN, 70 + gap), gap);
      drain();
    end
    if (rm.rec_at(14, 0).body.key != old_rec.body.key)
      fail("two lanes: way 0 of bucket 14 changed");

    // Port 0 takes write addresses slowly, so write-backs wait in the lane for a job place while
    // a lookup of the last one's record is taken behind it
    u_mem0.stall_percent = 90;
    for (int k = 0; k < 3; k++) begin
      for (int b = 7; b <= 13; b++) send(mk_write(b, 1, FST_OPEN, 80 + b));
      send_pair(mk_write(7, 0, FST_OPEN, 90 + k), mk(FOP_LOOKUP, 7, 0), k);
      send_pair(mk_write(8, 1, FST_OPEN, 90 + k), mk(FOP_LOOKUP_INSERT, 8, 1), k);
    end
    drain();
    u_mem0.stall_percent = 0;

    // Random traffic over three buckets on both channels with random latency and stalls
    set_latency(8, 220);
    u_mem0.stall_percent = 10;
    u_mem1.stall_percent = 10;
    rsp_stall_percent = 20;
    req_gap_percent = 20;
    table_init(4);
    dual_ops(count / 2, 3, 10);
    rsp_stall_percent = 0;
    req_gap_percent   = 0;
    dual_ops(count / 2, 3, 10);
    drain();
  endtask

  // A lookup of a bucket with a write-back of one of its ways in flight reads the other ways at
  // once and takes the write's record for that way, so it takes one round trip and is answered
  // after the write-back. Flows 0 to 3 sit in their home ways 0 to 3.
  task automatic beside(ftab_req_t w, ftab_req_t r, string what, int beats_want);
    longint unsigned b0;
    b0 = rd_beats();
    send_both(w, r);
    drain();
    $display("beside: %s %0d cycles, overhead %0d cycles (%0d beats)", what, last_latency,
             last_latency - LAT_400NS, rd_beats() - b0);
    if (last_latency - LAT_400NS > 24) fail($sformatf("beside: %s above the miss bound", what));
    expect_beats($sformatf("beside: %s", what), rd_beats() - b0, beats_want);
  endtask

  task automatic test_beside();
    longint unsigned beats;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(6);
    for (int b = 20; b < 24; b++) begin
      for (int n = 0; n < 4; n++) single(mk(FOP_LOOKUP_INSERT, b, n), beats);
    end
    beside(mk_write(20, 0, FST_OPEN, 100), mk(FOP_LOOKUP, 20, 1), "hit on the same port", 2);
    beside(mk_write(20, 0, FST_OPEN, 101), mk(FOP_LOOKUP, 20, 2), "hit on the other port", 2);
    beside(mk_write(20, 0, FST_OPEN, 102), mk(FOP_LOOKUP, 20, 0), "hit on the written way", 0);
    beside(mk_write(21, 2, FST_OPEN, 103), mk(FOP_LOOKUP, 21, 6), "miss, home way written", 0);
    beside(mk_write(21, 2, FST_OPEN, 104), mk(FOP_LOOKUP, 21, 5), "miss", 2);

    // A displaced flow: flows 0 and 4 in pair 0, the lookup reads around the written way
    single(mk(FOP_LOOKUP_INSERT, 24, 0), beats);
    single(mk(FOP_LOOKUP_INSERT, 24, 4), beats);
    expect_key("beside", 24, 1, 4);
    beside(mk_write(24, 1, FST_OPEN, 105), mk(FOP_LOOKUP, 24, 0), "hit beside a displaced flow",
           2);
    beside(mk_write(24, 0, FST_OPEN, 106), mk(FOP_LOOKUP, 24, 4), "displaced hit", 2);
    beside(mk_write(24, 0, FST_OPEN, 107), mk(FOP_LOOKUP, 24, 8), "miss beside a displaced flow",
           2);

    // A failed write-back marks its place bad, and the lookup of its flow misses
    inject_wr(1, rm.way_addr(22, 3));
    beside(mk_write(22, 3, FST_OPEN, 108), mk(FOP_LOOKUP, 22, 3), "failed write of the flow", 0);
    beside(mk_write(22, 3, FST_OPEN, 109), mk(FOP_LOOKUP, 22, 2), "hit beside a failed write", 2);
    clear_errs();
    beside(mk_write(22, 3, FST_OPEN, 110), mk(FOP_LOOKUP, 22, 3), "repaired place", 0);
    inject_rd(0, rm.way_addr(23, 1));
    beside(mk_write(23, 0, FST_OPEN, 111), mk(FOP_LOOKUP, 23, 1), "read error", 2);
    clear_errs();

    // Many buckets at once with random latency, so that hits come before and after the writes
    // and both read ports hold more than one waiting hit
    set_latency(8, 220);
    for (int round = 0; round < 20; round++) begin
      for (int b = 20; b < 24; b++) begin
        int way;
        int n;
        way = $urandom_range(3);
        n = (b == 24) ? 0 : $urandom_range(7);
        send(mk_write(b, way, FST_OPEN, 200 + round));
        send(mk(FOP_LOOKUP, b, n));
      end
      for (int b = 30; b < 62; b++) begin
        if (round == 0) single(mk(FOP_LOOKUP_INSERT, b, b % 4), beats);
        if (round == 0) single(mk(FOP_LOOKUP_INSERT, b, (b + 1) % 4), beats);
      end
      for (int b = 30; b < 62; b++) begin
        send(mk_write(b, b % 4, FST_OPEN, 300 + round));
        send(mk(FOP_LOOKUP, b, (b + 1) % 4));
      end
      drain();
    end
  endtask

  // Write-back answers are held until every write-back entry is busy, and lookups of other
  // buckets must still flow at the full rate
  task automatic test_wb_full();
    localparam int unsigned WB_FLOWS = 300;
    localparam int unsigned LOOKUPS = 2000;
    localparam int unsigned LOOKUP_BUCKETS = 1000;
    longint unsigned beats;
    longint unsigned t0;
    int wb_busy;
    int open_lookups;
    bit wb_sent;
    set_latency(LAT_400NS, LAT_400NS);
    table_init(12);
    for (int b = 0; b < WB_FLOWS; b++) send(mk(FOP_LOOKUP_INSERT, b, 0));
    // Home ways spread over both ports
    for (int b = 0; b < LOOKUP_BUCKETS; b++) send(mk(FOP_LOOKUP_INSERT, 1000 + b, b % 4));
    drain();

    wb_by_bucket = 1'b1;
    wb_rsp_stall_percent = 100;
    wb_sent = 1'b0;
    fork
      begin
        for (int b = 0; b < WB_FLOWS; b++) send(mk_write(b, 0, FST_OPEN, b));
        wb_sent = 1'b1;
      end
    join_none
    repeat (600) @(negedge clk);
    wb_busy = $countones(u_dut.state.busy[2**AXI_ID_W-1:2**(AXI_ID_W-1)]);
    if (wb_busy != 2 ** (AXI_ID_W - 1) || wb_ready) begin
      fail($sformatf("%0d write-back entries busy, channel ready %0b", wb_busy, wb_ready));
    end

    // Lookups flow meanwhile
    t0 = cycle;
    for (int i = 0; i < LOOKUPS; i++) begin
      send(mk(FOP_LOOKUP, 1000 + i % LOOKUP_BUCKETS, (i % LOOKUP_BUCKETS) % 4));
    end
    do begin
      @(negedge clk);
      open_lookups = 0;
      foreach (pend[t]) if (pend[t].op == FOP_LOOKUP) open_lookups++;
    end while (open_lookups != 0);
    $display("wb_full: %0d lookups in %0d cycles, %0.3f per cycle, %0d write-back entries busy",
             LOOKUPS, cycle - t0, real'(LOOKUPS) / real'(cycle - t0),
             $countones(u_dut.state.busy[2**AXI_ID_W-1:2**(AXI_ID_W-1)]));
    if (real'(LOOKUPS) / real'(cycle - t0) < 0.8) fail("lookups below 0.8 per cycle");
    if (wb_sent) fail("write-backs were all taken while their answers were held");
    wb_rsp_stall_percent = 0;
    wait (wb_sent);
    drain();
    wb_by_bucket = 1'b0;
  endtask

  // The request table is full and new requests wait for an entry when an insert finishes and
  // wakes the lookup (then a write-back) parked behind it. The woken one must go to memory first.
  longint unsigned wake_b_at = 0;
  longint unsigned wake_ar_at = 0;
  int wake_bucket = -1;
  logic [AXI_ID_W-1:0] wake_aw_id;
  bit wake_aw_seen = 1'b0;
  // The insert's bursts on both ports, and their responses in so far
  int wake_aw_n = 0;
  int wake_b_n = 0;

  always @(posedge clk) begin
    if (rst_n && wake_bucket >= 0) begin
      for (int q = 0; q < 2; q++) begin
        if (aw_valid[q] && aw_ready[q] && int'(aw[q].addr >> 8) == wake_bucket) begin
          if (!wake_aw_seen || (aw[q].id == wake_aw_id && wake_b_at == 0)) begin
            wake_aw_id = aw[q].id;
            wake_aw_n++;
          end else if (wake_b_at != 0 && wake_ar_at == 0) begin
            wake_ar_at = cycle;
          end
          wake_aw_seen = 1'b1;
        end
        if (b_valid[q] && b_ready[q] && wake_aw_seen && b[q].id == wake_aw_id && wake_b_at == 0)
        begin
          wake_b_n++;
          if (wake_b_n == wake_aw_n) wake_b_at = cycle;
        end
        if (ar_valid[q] && ar_ready[q] && int'(ar[q].addr >> 8) == wake_bucket &&
            wake_b_at != 0 && wake_ar_at == 0) begin
          wake_ar_at = cycle;
        end
      end
    end
  end

  task automatic test_wake();
    set_latency(LAT_400NS, LAT_400NS);
    table_init(11);
    for (int v = 0; v < 2; v++) begin
      wake_bucket = 5 + v;
      wake_b_at = 0;
      wake_ar_at = 0;
      wake_aw_seen = 1'b0;
      wake_aw_n = 0;
      wake_b_n = 0;

      // The insert X keeps its entry until its write is in, and P parks behind it. Inserts into
      // free buckets are answered a round trip before their entries free, so a stream of them
      // fills the request table with few tags open and new requests wait for an entry.
      fork
        begin
          send(mk(FOP_LOOKUP_INSERT, wake_bucket, 1));
          if (v == 0) send(mk(FOP_LOOKUP, wake_bucket, 1));
          else send(mk_write(wake_bucket, 1, FST_OPEN, 7));
          for (int i = 0; i < 600; i++) send(mk(FOP_LOOKUP_INSERT, 100 + 600 * v + i, 0));
        end
        begin
          repeat (290) @(negedge clk);
          if ($countones(
                  u_dut.state.busy[2**(AXI_ID_W-1)-1:0]
              ) != 2 ** (AXI_ID_W - 1) || req_ready) begin
            fail("request table not full with a request waiting");
          end
        end
      join
      drain();
      $display("wake: last write response of the insert at %0d (%0d bursts), woken request sent at %0d",
               wake_b_at, wake_aw_n, wake_ar_at);
      if (wake_aw_n != 2) fail($sformatf("wake: the insert sent %0d write bursts", wake_aw_n));
      if (wake_ar_at == 0 || wake_ar_at - wake_b_at > 16) begin
        fail("woken request sent nothing within 16 cycles of the insert's write response");
      end
    end
    wake_bucket = -1;
  endtask

  task automatic test_reset();
    ftab_req_t q;
    ftab_req_t q2;
    set_latency(8, 200);
    table_init(4);
    fork
      random_ops(400, 3, 10);
      begin
        repeat (600) @(posedge clk);
      end
    join_any
    disable fork;
    req_valid <= 1'b0;
    wb_valid  <= 1'b0;
    // Reset in mid-traffic drops every operation in flight
    @(negedge clk);
    rst_n <= 1'b0;
    req_valid <= 1'b0;
    wb_valid <= 1'b0;
    @(negedge clk);
    if (req_ready || wb_ready) fail("request ready while in reset");
    repeat (3) @(negedge clk);
    if (req_ready || wb_ready || rsp_valid || wb_rsp_valid || ar_valid != '0 || aw_valid != '0 ||
        w_valid != '0) begin
      fail("port active in reset");
    end
    ref_clear();
    // A write-back and a request offered in the first cycle after reset are taken at once
    q = mk(FOP_WRITE, 1, 0, 2);
    q.rec = '0;
    q.tag = TM_W'(free_wb_tags.pop_front());
    wb <= q;
    wb_valid <= 1'b1;
    q2 = mk(FOP_LOOKUP, 1, 0);
    q2.tag = TM_W'(free_tags.pop_front());
    req <= q2;
    req_valid <= 1'b1;
    rst_n <= 1'b1;
    @(negedge clk);
    if (!pend.exists(tag_key(q)) || !pend.exists(tag_key(q2))) begin
      fail("request not taken in the first cycle after reset");
    end
    drain();
    table_init(4);
    random_ops(400, 3, 10);
    drain();
  endtask

  initial begin
    string test;
    int count;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    wb_valid = 1'b0;
    wb = '0;
    init_start = 1'b0;
    cfg = '0;
    cfg.table_log2 = 5'd4;
    if (!$value$plusargs("test=%s", test)) test = "random";
    wide = (test == "full_size");
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    if (!$value$plusargs("trace_bucket=%d", trace_bucket)) trace_bucket = -1;
    if (!$value$plusargs("count=%d", count)) count = 4000;
    process::self().srandom(seed_value);
    u_mem0.seed(64'(seed_value) * 64'h9e37_79b9 + 1);
    u_mem1.seed(64'(seed_value) * 64'h7f4a_7c15 + 2);
    ref_clear();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test)
      "random": test_random(count);
      "hint": test_hint();
      "full": test_full();
      "errors": test_errors();
      "init": test_init();
      "bad": test_bad();
      "wr_bursts": test_wr_bursts(count);
      "latency": test_latency();
      "throughput": test_throughput(count, 2000, 1'b0);
      "full_size": test_throughput(count, 1_000_000, 1'b1);
      "reset": test_reset();
      "order": test_order();
      "park": test_park();
      "two_lane": test_two_lane(count);
      "wb_full": test_wb_full();
      "wake": test_wake();
      "beside": test_beside();
      "dir": test_dir();
      default: $fatal(1, "unknown test %s", test);
    endcase
    drain();
    if (pend.size() != 0) fail("requests left open");
    repeat (8) @(posedge clk);
    if (!wide) begin
      bit seen[int];
      foreach (rm.img[k]) seen[k/TAB_WAYS] = 1'b1;
      foreach (seen[bkt]) check_memory("end of test", bkt);
    end
    if (rm.dir_x_used != 0) begin
      $display("NOTE: the model took %0d ways from directory entries the unit document leaves open",
               rm.dir_x_used);
    end
    if (rm.stale_full != 0) begin
      $display("NOTE: %0d stale directory marks found the bad-location table full", rm.stale_full);
    end
    if (test != "reset") begin
      if (dut_inserts != rm.ref_inserts) begin
        fail($sformatf("insert counter %0d, expected %0d", dut_inserts, rm.ref_inserts));
      end
      if (dut_replaced != rm.ref_replaced) begin
        fail($sformatf("replaced counter %0d, expected %0d", dut_replaced, rm.ref_replaced));
      end
      if (dut_rd_errs != rm.ref_rd_errs) begin
        fail($sformatf("read error counter %0d, expected %0d", dut_rd_errs, rm.ref_rd_errs));
      end
      if (dut_wr_errs != rm.ref_wr_errs) begin
        fail($sformatf("write error counter %0d, expected %0d", dut_wr_errs, rm.ref_wr_errs));
      end
      if (dut_bad_full != rm.ref_bad_full) begin
        fail($sformatf("bad-place-full counter %0d, expected %0d", dut_bad_full, rm.ref_bad_full));
      end
      if (evt_count != rm.ref_rd_errs + rm.ref_wr_errs || evt_write != rm.ref_wr_errs
          || evt_full != rm.ref_bad_full) begin
        fail($sformatf(
             "%0d memory-error events (%0d writes, %0d bad-place full), expected %0d (%0d, %0d)",
             evt_count,
             evt_write,
             evt_full,
             rm.ref_rd_errs + rm.ref_wr_errs,
             rm.ref_wr_errs,
             rm.ref_bad_full
             ));
      end
    end
    $display("%s: %0d flows replaced", test, dut_replaced);
    $display("%s: %0d requests, %0d responses, mean latency %0.1f cycles", test, req_count,
             rsp_count, (latency_n != 0) ? real'(latency_sum) / real'(latency_n) : 0.0);
    $display("%s: %0d inserts, %0d read errors, %0d write errors", test, dut_inserts, dut_rd_errs,
             dut_wr_errs);
    $display("%s: %0d memory-error events (port 0: %0d, port 1: %0d)", test, evt_count,
             evt_port[0], evt_port[1]);
    $display("%s: %0d write bursts checked", test, wr_checked);
    foreach (alt_answers[st]) begin
      $display("%s: %0d %s answers carried the second record allowed", test, alt_answers[st], st);
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
