// Types and helpers shared by the flow table submodules
package mly_ftab_pkg;
  import mly_pkg::*;

  // Two tracking tables, requests and write-backs, and an entry number {table, index} that is the
  // AXI ID of every burst the entry sends
  localparam int unsigned FT_ENTRIES = 2 ** AXI_ID_W;
  localparam int unsigned FT_IDX_W = AXI_ID_W;
  localparam int unsigned TABLE_ENTRIES = FT_ENTRIES / 2;
  localparam int unsigned TABLE_IDX_W = FT_IDX_W - 1;

  // Places with a failed write
  localparam int unsigned BAD_ENTRIES = 16;
  localparam int unsigned BAD_FILTER = 1024;

  // Memory-error event status: the port, a write, and a place the bad-place table had no room for
  localparam int unsigned MERR_WRITE = 2;
  localparam int unsigned MERR_FULL = 3;

  // Hint words hold sixteen buckets of two bits
  localparam int unsigned HINT_GROUP = 16;
  localparam int unsigned HINT_GROUP_W = $clog2(HINT_GROUP);
  localparam int unsigned HINT_WORD_W = 2 * HINT_GROUP;
  localparam int unsigned HINT_LATENCY = 3;

  // Table layout on each port
  localparam int unsigned PAIR_SHIFT = 8;
  localparam int unsigned WAY_SHIFT = 7;
  localparam int unsigned BEAT_SHIFT = 6;

  // The top word of a record is its directory, displaced bit, valid and generation. Only the table
  // writes its upper four bytes. The generation byte below them is written with the way's own
  // record and by write-backs, so a port reuse's new generation reaches the table.
  localparam int unsigned TOP_W = DIR_ENTRIES * $bits(way_tag_t) + 2 + GEN_W;
  localparam int unsigned TOP_BYTES = (TOP_W - GEN_W) / 8;
  localparam logic [KEEP_W-1:0] TOP_STRB = {{TOP_BYTES{1'b1}}, {(KEEP_W - TOP_BYTES) {1'b0}}};

  typedef logic [TOP_W-1:0] top_word_t;

  typedef logic [FT_IDX_W-1:0] ft_idx_t;
  typedef logic [TABLE_IDX_W-1:0] table_idx_t;

  // Count of the other channel's operations that were taken earlier and still wait for an entry
  typedef logic [1:0] older_t;

  // Internal operation, a request or one bucket of table initialization
  typedef struct packed {
    logic init;
    ftab_req_t req;
  } ft_op_t;

  // Fields of one way that completion decisions need
  typedef struct packed {
    logic ok;
    logic valid;
    logic disp;
    logic [GEN_W-1:0] gen;
    flow_state_e state;
    logic [RTIME_W-1:0] last_seen;
    way_tag_t [DIR_ENTRIES-1:0] dir;
  } way_sum_t;

  // What a write burst sends at each of the four beat positions of a pair: a beat of the record,
  // the top word of that way, or nothing (no strobes)
  typedef enum logic [1:0] {
    WSRC_REC  = 2'd0,
    WSRC_TOP  = 2'd1,
    WSRC_NONE = 2'd2
  } wr_src_e;

  // Address, length and beat sources of one burst within a pair
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0] last_beat;
    wr_src_e [3:0] src;
    top_word_t [1:0] top;
  } wr_shape_t;

  // One write burst of up to four beats; zero bursts carry no data
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    wr_shape_t shape;
    logic zero;
    logic [1:0][KEEP_W-1:0] strb;
    logic [1:0][DATA_W-1:0] data;
  } wr_job_t;

  typedef struct packed {
    bucket_t bucket;
    logic [1:0] mask;
    logic [1:0] value;
  } hint_upd_t;

  // Marks of one bucket's ways in the bad-place table: a place whose record may be stale, and a
  // way whose directory may be stale
  typedef struct packed {
    logic [TAB_WAYS-1:0] place_set;
    logic [TAB_WAYS-1:0] place_clr;
    logic [TAB_WAYS-1:0] dir_set;
    logic [TAB_WAYS-1:0] dir_clr;
  } bad_upd_t;

  // Flags of every tracking entry, in registers because stages look at all entries at once
  typedef struct packed {
    logic [FT_ENTRIES-1:0] busy;
    logic [FT_ENTRIES-1:0] wr_class;
    logic [FT_ENTRIES-1:0] wb_wait;
    logic [FT_ENTRIES-1:0] dep_valid;
    logic [FT_ENTRIES-1:0] lk_wait;
    logic [FT_ENTRIES-1:0] rdone;
    logic [FT_ENTRIES-1:0] park;
    logic [FT_ENTRIES-1:0] next_valid;
    logic [FT_ENTRIES-1:0] next_wb;
    logic [FT_ENTRIES-1:0] hit;
    logic [FT_ENTRIES-1:0] rehit;
    logic [FT_ENTRIES-1:0] rd_err;
    logic [FT_ENTRIES-1:0] wr_err;
    logic [FT_ENTRIES-1:0][1:0] err_port;
    logic [FT_ENTRIES-1:0] wphase;
    logic [FT_ENTRIES-1:0] round2;
    logic [TABLE_ENTRIES-1:0] writer;
    logic [FT_ENTRIES-1:0] place_bad;
    bucket_t [FT_ENTRIES-1:0] bucket;
    logic [1:0][FT_ENTRIES-1:0] rd_pend;
    logic [1:0][FT_ENTRIES-1:0] wr_pend;
  } ft_state_t;

  // Entry fields that stay fixed from allocation to release, kept in register files by index
  typedef struct packed {
    logic init;
    ftab_op_e op;
    logic [TM_W-1:0] tag;
    bucket_t bucket;
    way_t home;
    way_t way;
  } ft_desc_t;

  // A lookup that reads beside a write-back of its bucket, kept under the write-back's entry
  typedef struct packed {
    table_idx_t idx;
    logic [TM_W-1:0] tag;
  } ft_dep_t;

  function automatic ft_desc_t desc_of(ft_op_t op);
    ft_desc_t desc;
    desc.init = op.init;
    desc.op = op.req.op;
    desc.tag = op.req.tag;
    desc.bucket = op.req.bucket;
    desc.home = op.req.home_way;
    desc.way = op.req.way;
    return desc;
  endfunction

  function automatic ft_op_t op_of(ft_desc_t desc);
    ft_op_t op;
    op = '0;
    op.init = desc.init;
    op.req.op = desc.op;
    op.req.tag = desc.tag;
    op.req.bucket = desc.bucket;
    op.req.home_way = desc.home;
    op.req.way = desc.way;
    return op;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] bucket_addr(bucket_t bucket);
    return AXI_ADDR_W'(bucket) << PAIR_SHIFT;
  endfunction

  // Read of one pair: both ways in four beats, one way in two, or nothing
  function automatic axi_a_t read_cmd(ft_idx_t id, bucket_t bucket, logic [1:0] ways);
    axi_a_t ar;
    ar.id   = id;
    ar.addr = bucket_addr(bucket) | ((ways == 2'b10) ? (AXI_ADDR_W'(1) << WAY_SHIFT) : '0);
    ar.len  = (ways == 2'b11) ? AXI_LEN_W'(3) : AXI_LEN_W'(1);
    return ar;
  endfunction


  // Way, generation, displaced bit and hint update of a record write, kept from the cycle the
  // write is sent until its response comes back
  typedef struct packed {
    way_t way;
    logic [GEN_W-1:0] gen;
    logic disp;
    logic [1:0] hint_mask;
    logic [1:0] hint_value;
    logic copies;
  } wr_state_t;

  // Writes of the entry files and RAMs that the completion reads
  typedef struct packed {
    logic req_desc_we;
    table_idx_t req_desc_idx;
    ft_desc_t req_desc;
    logic wb_desc_we;
    table_idx_t wb_desc_idx;
    ft_desc_t wb_desc;
    logic bad_we;
    table_idx_t bad_idx;
    logic [TAB_WAYS-1:0] bad;
    logic marked;
    logic mask_we;
    table_idx_t mask_idx;
    logic [TAB_WAYS-1:0] mask;
    logic dep_we;
    table_idx_t dep_idx;
    ft_dep_t dep;
    logic [1:0] sum_we;
    ft_idx_t [1:0] sum_idx;
    logic [1:0] sum_half;
    way_sum_t [1:0] sum_data;
    logic key_we;
    ft_idx_t key_idx;
    flow_key_t key;
    logic [RTIME_W-1:0] seen;
    logic wdata_we;
    ft_idx_t wdata_idx;
    flow_rec_t wdata;
  } ft_wr_t;

  // One completion decision: the answer, commands and entry updates it fires together
  typedef struct packed {
    ft_idx_t idx;
    logic rsp_en;
    ftab_rsp_t rsp;
    logic [1:0] ar_en;
    axi_a_t [1:0] ar;
    logic [1:0] job_en;
    wr_job_t job;
    wr_shape_t [1:0] shape;
    logic hint_en;
    hint_upd_t hint;
    logic bad_en;
    bad_upd_t bad;
    logic dep_en;
    table_idx_t dep_idx;
    logic dep_hit;
    logic wait_en;
    logic merr_en;
    flow_id_t merr_flow;
    logic [1:0] merr_port;
    logic merr_write;
    logic free_en;
    logic free_init;
    logic rd_set;
    ft_idx_t rd_idx;
    logic [1:0] rd_pend;
    logic rd_round2;
    logic wr_set;
    logic [1:0] wr_pend;
    way_t wr_way;
    logic wr_place_bad;
    logic [GEN_W-1:0] wr_gen;
    logic wr_disp;
    logic [1:0] wr_hint_mask;
    logic [1:0] wr_hint_value;
    logic wr_copies;
    logic cnt_insert;
    logic cnt_rd_err;
    logic cnt_wr_err;
    logic second_en;
    logic second_rsp_en;
    logic second_free;
    ft_idx_t second_idx;
    ftab_rsp_t second_rsp;
  } ft_act_t;

  // Read commands for the ways in a mask
  function automatic ft_act_t plan_reads(ft_act_t base, ft_idx_t id, bucket_t bucket,
                                         logic [TAB_WAYS-1:0] ways);
    ft_act_t a;
    a = base;
    for (int q = 0; q < 2; q++) begin
      logic [1:0] pair;
      pair = ways[2*q+:2];
      a.ar_en[q] = (pair != 2'b00);
      a.rd_pend[q] = (pair != 2'b00);
      a.ar[q] = read_cmd(id, bucket, pair);
    end
    return a;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Burst of the record of one way (its port is chosen by the caller), with the top word of its
  // partner when partner_top is set
  function automatic wr_shape_t record_shape(bucket_t bucket, way_t way, logic partner_top,
                                             top_word_t top);
    wr_shape_t shape;
    shape = '0;
    shape.top = {top, top};
    if (!way[0]) begin
      shape.addr = bucket_addr(bucket);
      shape.last_beat = partner_top ? 2'd3 : 2'd1;
      shape.src = {WSRC_TOP, WSRC_NONE, WSRC_REC, WSRC_REC};
    end else if (partner_top) begin
      shape.addr = bucket_addr(bucket) | (AXI_ADDR_W'(1) << BEAT_SHIFT);
      shape.last_beat = 2'd2;
      shape.src = {WSRC_REC, WSRC_REC, WSRC_TOP, WSRC_NONE};
    end else begin
      shape.addr = bucket_addr(bucket) | (AXI_ADDR_W'(1) << WAY_SHIFT);
      shape.last_beat = 2'd1;
      shape.src = {WSRC_REC, WSRC_REC, WSRC_NONE, WSRC_NONE};
    end
    return shape;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Burst of the top words of the ways of one pair that are set in ways
  function automatic wr_shape_t top_shape(bucket_t bucket, logic [1:0] ways,
                                          top_word_t [1:0] top);
    wr_shape_t shape;
    shape = '0;
    shape.top = top;
    shape.src = {WSRC_TOP, WSRC_NONE, WSRC_TOP, WSRC_NONE};
    shape.addr = bucket_addr(bucket) | (AXI_ADDR_W'(ways[0] ? 1 : 3) << BEAT_SHIFT);
    shape.last_beat = (ways == 2'b11) ? 2'd2 : 2'd0;
    return shape;
  endfunction

  // Write of a whole record into one way
  function automatic ft_act_t write_record(ft_act_t base, ft_idx_t id, bucket_t bucket, way_t way,
                                           flow_rec_t rec);
    ft_act_t a;
    a = base;
    a.job_en = way[1] ? 2'b10 : 2'b01;
    a.job.id = id;
    a.job.zero = 1'b0;
    a.job.strb = '1;
    a.job.data = rec;
    a.shape[way[1]] = record_shape(bucket, way, 1'b0, '0);
    a.wr_set = 1'b1;
    a.wr_pend = way[1] ? 2'b10 : 2'b01;
    a.wr_way = way;
    return a;
  endfunction

  // Job of one port from the shared record part and that port's shape
  function automatic wr_job_t port_job(wr_job_t rec_part, wr_shape_t shape);
    wr_job_t job;
    job = rec_part;
    job.shape = shape;
    return job;
  endfunction

  // Record burst of a whole way, as the write-back lane sends it
  function automatic wr_job_t record_job(ft_idx_t id, bucket_t bucket, way_t way, flow_rec_t rec,
                                         logic with_top);
    wr_job_t job;
    job = '0;
    job.id = id;
    job.shape = record_shape(bucket, way, 1'b0, '0);
    job.strb[0] = '1;
    job.strb[1] = with_top ? '1 : ~TOP_STRB;
    job.data = rec;
    return job;
  endfunction

  // Top word that way w of a bucket holds when the ways are as tags says
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic top_word_t top_of(way_t w, way_tag_t [TAB_WAYS-1:0] tags);
    flow_rec_t rec;
    rec = '0;
    for (int k = 0; k < DIR_ENTRIES; k++) begin
      rec.dir[k] = tags[w^WAY_W'(k+1)];
    end
    rec.disp = tags[w].disp;
    rec.body.valid = tags[w].valid;
    rec.body.gen = tags[w].gen;
    return rec[REC_W-1-:TOP_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic flow_rec_t new_record(flow_key_t key, logic [GEN_W-1:0] gen, logic disp);
    flow_rec_t rec;
    rec = '0;
    rec.disp = disp;
    rec.body.valid = 1'b1;
    rec.body.gen = gen;
    rec.body.state = FST_OPEN;
    rec.body.key = key;
    return rec;
  endfunction

  function automatic flow_rec_t seen_record(flow_rec_t rec, logic [RTIME_W-1:0] seen);
    flow_rec_t stamped;
    stamped = rec;
    stamped.body.first_seen = seen;
    stamped.body.last_seen = seen;
    return stamped;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Record with valid cleared, as a delete leaves it
  function automatic flow_rec_t cleared_record(logic [GEN_W-1:0] gen, logic disp);
    flow_rec_t rec;
    rec = '0;
    rec.disp = disp;
    rec.body.gen = gen;
    return rec;
  endfunction

  function automatic way_sum_t summarize(flow_rec_t rec, logic ok);
    way_sum_t sum;
    sum.ok = ok;
    sum.valid = rec.body.valid;
    sum.disp = rec.disp;
    sum.dir = rec.dir;
    sum.gen = rec.body.gen;
    sum.state = rec.body.state;
    sum.last_seen = rec.body.last_seen;
    return sum;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hint bits of a bucket with an update applied when it is taken and names that bucket
  function automatic logic [1:0] hint_patched(logic [1:0] bits, bucket_t bucket, logic valid,
                                              hint_upd_t upd);
    logic [1:0] result;
    result = bits;
    if (valid && upd.bucket == bucket) begin
      result = (bits & ~upd.mask) | (upd.value & upd.mask);
    end
    return result;
  endfunction

endpackage
