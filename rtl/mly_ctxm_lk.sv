// Lookup stages of the context manager. Stage 0 admits a full-bucket or write-error answer, a
// descriptor waiting after a signature collision or a new descriptor. Stage 1 reads the cache tags,
// which arrive in stage 4, stage 2 searches the in-flight signatures and stage 3 encodes the match.
// Stage 4 compares the tags and acts on the entry state as it stands: join a live context, park behind
// a loading or walked one, move a cached record to an engine, or park and ask mly_ftab. Stage 7
// dispatches what stage 4 decided, once a cached record has come out of its RAM.
module mly_ctxm_lk
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned CELLS       = CELLS_PER_ENGINE,
    parameter  int unsigned SLOTS       = TM_SLOTS,
    parameter  int unsigned SETS        = CACHE_SETS,
    parameter  int unsigned SIG_KEEP    = SIG_HALF_W,
    parameter  int unsigned DISP_DEPTH  = 8,
    parameter  int unsigned FQ_DEPTH    = 16,
    parameter  int unsigned JOB_DEPTH   = 4,
    parameter  int unsigned RETRY_DEPTH = 4,
    localparam int unsigned ENTRIES     = NUM_ENGINES * CELLS,
    localparam int unsigned IDX_W       = $clog2(ENTRIES),
    localparam int unsigned CELL_W      = $clog2(CELLS),
    localparam int unsigned CNT_W       = $clog2(SLOTS + 1),
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned SET_W       = $clog2(SETS),
    localparam int unsigned CW          = $clog2(CACHE_WAYS)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      4:0] i_table_log2,
    input  logic [      5:0] i_time_shift,
    input  logic             i_ift_ready,
    output logic             o_init_done,
    input  logic             i_hold_adm,
    input  logic             i_hold_set_valid,
    input  logic [SET_W-1:0] i_hold_set,

    // Descriptors
    input  logic   i_desc_valid,
    output logic   o_desc_ready,
    input  kdesc_t i_desc,

    // Room for everything in the stages
    input logic [NUM_ENGINES-1:0][$clog2(DISP_DEPTH+1)-1:0] i_disp_count,
    input logic [$clog2(FQ_DEPTH+1)-1:0] i_fq_count,
    input logic [$clog2(JOB_DEPTH+1)-1:0] i_job_count,

    // Full-bucket and write-error answers
    input  logic      i_op_valid,
    input  logic      i_op_werr,
    input  full_op_t  i_full_op,
    input  werr_op_t  i_werr_op,
    output logic      o_op_pop,
    input  flow_rec_t i_werr_rec,

    // Tag read of stage 1, answered in stage 4, and search of stage 2, answered in stage 3. The search
    // key is given in stage 1.
    output logic                                  o_tag_valid,
    output logic      [     SET_W-1:0]            o_tag_set,
    output logic                                  o_search_valid,
    output sig_t                                  o_search_sig,
    output bucket_t                               o_search_bucket,
    output logic      [   ENTRIES-1:0]            o_search_mask,
    input  logic                                  i_ift_match_any,
    input  logic      [     IDX_W-1:0]            i_ift_match_idx,
    input  logic      [  TAB_WAYS-1:0]            i_ift_way_live,
    input  logic      [   ENTRIES-1:0]            i_ift_loading,
    output flow_key_t                             o_p4_key,
    output logic                                  o_p3_valid,
    output logic      [     IDX_W-1:0]            o_p3_idx,
    input  logic      [CACHE_WAYS-1:0]            i_cache_hit,
    input  logic      [CACHE_WAYS-1:0]            i_cache_valid,
    input  loc_t      [CACHE_WAYS-1:0]            i_cache_loc,
    output logic      [           3:0]            o_busy_valid,
    output logic      [           3:0][SET_W-1:0] o_busy_set,

    // Entry and records read in stage 4
    output logic       [IDX_W-1:0] o_decide_idx,
    input  ift_state_e             i_ift_state,
    input  logic                   i_hold_valid,
    input  flow_rec_t              i_hold_rec,
    input  flow_id_t               i_hold_id,
    output logic                   o_hold_take,
    output logic                   o_take_valid,
    output logic       [SET_W-1:0] o_take_set,
    output logic       [   CW-1:0] o_take_way,
    input  flow_rec_t              i_take_rec,

    // Engine cells; a drain and the releaser return them
    output logic [ENGINE_W-1:0] o_best_engine,
    input  logic                i_free_a,
    input  logic [   IDX_W-1:0] i_free_a_idx,
    input  logic                i_free_b,
    input  logic [   IDX_W-1:0] i_free_b_idx,

    // Transaction memory: parks linked behind the entry's tail, releases by the releaser
    input  logic   [ CNT_W-1:0] i_park_count,
    input  logic   [SLOT_W-1:0] i_park_tail,
    output logic   [SLOT_W-1:0] o_park_slot,
    input  logic                i_rel_valid,
    input  logic                i_rel_peek,
    input  logic   [SLOT_W-1:0] i_rel_slot,
    output logic   [SLOT_W-1:0] o_rel_next,
    output kdesc_t              o_rel_desc,

    // Entries the releaser walks
    input logic                  i_rel_active,
    input logic      [IDX_W-1:0] i_rel_idx,
    input logic                  i_rel_ending,
    input rel_mode_e             i_cont_mode,
    input flow_rec_t             i_cont_rec,
    input flow_id_t              i_cont_flow_id,
    input logic                  i_r1_active,
    input logic      [IDX_W-1:0] i_r1_idx,

    // Decision
    output logic                  o_claim,
    output logic                  o_alloc_valid,
    output logic      [IDX_W-1:0] o_alloc_idx,
    output sig_t                  o_alloc_sig,
    output bucket_t               o_alloc_bucket,
    output logic                  o_alloc_live,
    output logic      [WAY_W-1:0] o_alloc_way,
    output logic      [WAY_W-1:0] o_alloc_home,
    output flow_id_t              o_alloc_loc,
    output logic                  o_join_valid,
    output logic      [IDX_W-1:0] o_join_idx,
    output logic                  o_park_valid,
    output logic      [IDX_W-1:0] o_park_idx,
    output logic                  o_park_walked,
    output logic                  o_werr_pop,
    output logic                  o_fq_push,
    output ftab_req_t             o_fq_req,
    output logic                  o_p4_busy,
    output logic                  o_job_push,
    output job_t                  o_job,

    // Stage 7
    output logic                     o_p7_valid,
    output logic      [ENGINE_W-1:0] o_p7_engine,
    output dispatch_t                o_p7_disp
);

  typedef struct packed {
    lop_e lop;
    kdesc_t desc;
    logic [IDX_W-1:0] tag;
    bucket_t bucket;
    logic [SET_W-1:0] set;
    logic [TAB_WAYS-1:0][WAY_W-1:0] victim_order;
    logic [TAB_WAYS-1:0] way_valid;
    way_t way;
    logic replay;
  } lk_t;

  // The top halves of H1 and H2, narrowed to SIG_KEEP bits each
  function automatic sig_t signature(logic [SIG_HALF_W-1:0] h1_top, logic [SIG_HALF_W-1:0] h2_top);
    sig_t sig;
    sig.hi = h1_top & SIG_HALF_W'((64'd1 << SIG_KEEP) - 64'd1);
    sig.lo = h2_top & SIG_HALF_W'((64'd1 << SIG_KEEP) - 64'd1);
    return sig;
  endfunction

  localparam int unsigned START_GROUP = 16;
  localparam int unsigned START_COPIES = (ENTRIES + START_GROUP - 1) / START_GROUP;

  logic adm_valid;
  lk_t adm;
  logic [ENTRIES-1:0] start_mask;
  logic room_ok;
  logic room_op;
  logic room_disp;
  logic room_desc;
  logic desc_plain;
  logic room_retry;
  logic replay_go;
  logic hold_desc;
  logic hold_replay;
  lk_t replay_lk;
  logic retry_valid;
  kdesc_t retry_desc;
  logic [IDX_W:0] retry_start;
  logic [$clog2(RETRY_DEPTH+1)-1:0] retry_count;
  logic retry_push;
  logic retry_pop;
  logic retry_restart;
  logic [IDX_W:0] retry_next_start;
  logic retry_cmp_hit;
  logic p3_behind;
  logic p4_behind_r;

  logic p1_r;
  lk_t p1_q;
  logic [IDX_W:0] p1_start_r;
  logic p2_r;
  lk_t p2_q;
  logic [START_COPIES-1:0][IDX_W:0] p2_start_r;
  logic p3_r;
  lk_t p3_q;
  logic p4_r;
  lk_t p4_q;
  logic p4_match_r;
  logic [IDX_W-1:0] p4_match_idx_r;
  logic [TAB_WAYS-1:0] p4_bucket_way_live_r;
  logic p4_bucket_loading_r;
  logic p4_busy_r;
  logic p4_same1_r;
  logic p4_same2_r;

  // Decision history for the same-flow interlock
  logic h1_r;
  flow_key_t h1_key_r;
  logic [IDX_W-1:0] h1_idx_r;
  logic h2_r;
  flow_key_t h2_key_r;
  logic [IDX_W-1:0] h2_idx_r;
  logic walked;
  logic walker_on;
  logic orphan;
  logic continued;

  // Stages 5 to 7
  logic [1:0] wait_valid_r;
  logic [1:0][ENGINE_W-1:0] wait_engine_r;
  dispatch_t [1:0] wait_disp_r;
  logic [1:0] wait_from_cache_r;
  logic [1:0] wait_from_hold_r;
  dispatch_t p7_disp_r;
  logic p7_from_cache_r;
  logic p7_from_hold_r;

  // Transaction memory and free cells
  logic init_done;
  logic tm_init_done;
  logic cells_init_done;
  logic [CNT_W-1:0] tm_free;
  logic [CELL_W+2:0] total_free;
  logic [IDX_W-1:0] cell_idx;

  assign init_done   = tm_init_done && cells_init_done && i_ift_ready;
  assign o_init_done = init_done;

  mly_ctxm_tm #(
      .SLOTS(SLOTS)
  ) u_tm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (tm_init_done),
      .o_free_count(tm_free),
      .i_park_valid(o_park_valid),
      .i_park_desc (p4_q.desc),
      .i_link_valid(!o_alloc_valid && (i_park_count != '0)),
      .i_link_tail (i_park_tail),
      .o_park_slot (o_park_slot),
      .i_rel_valid (i_rel_valid),
      .i_peek      (i_rel_peek),
      .i_rel_slot  (i_rel_slot),
      .o_rel_next  (o_rel_next),
      .o_rel_desc  (o_rel_desc)
  );

  mly_ctxm_cells #(
      .CELLS(CELLS)
  ) u_cells (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (cells_init_done),
      .i_alloc      (o_alloc_valid),
      .o_best_engine(o_best_engine),
      .o_alloc_idx  (cell_idx),
      .o_total_free (total_free),
      .i_free_a     (i_free_a),
      .i_free_a_idx (i_free_a_idx),
      .i_free_b     (i_free_b),
      .i_free_b_idx (i_free_b_idx)
  );

  // Keys and home ways of the entries
  flow_key_t key_rd;
  logic [WAY_W-1:0] home_rd;
  logic [RTIME_W-1:0] rtime_rd;
  logic [RTIME_W-1:0] p4_rtime;
  logic [IDX_W-1:0] p3_key_addr;
  logic [IDX_W-1:0] p3_match_idx;
  logic p3_match;

  mly_ram_1r1w #(
      .WIDTH(RTIME_W + WAY_W + KEY_W),
      .DEPTH(ENTRIES)
  ) u_key (
      .i_clk  (i_clk),
      .i_we   (o_alloc_valid),
      .i_waddr(o_alloc_idx),
      .i_wdata({p4_rtime, o_alloc_home, p4_q.desc.key}),
      .i_re   (p3_r),
      .i_raddr(p3_key_addr),
      .o_rdata({rtime_rd, home_rd, key_rd})
  );

  // Admission

  bucket_t bucket_mask;
  lk_t desc_lk;

  lk_t op_head;

  // The table size changes only while the block is idle, so its mask is taken a cycle late
  always_ff @(posedge i_clk) begin
    bucket_mask <= bucket_t'((64'd1 << i_table_log2) - 64'd1);
  end

  // Room for the worst case of everything in the stages. Operations never park or take an entry,
  // so a full transaction memory cannot hold back the answer that empties it.
  always_comb begin
    room_op   = (32'(i_fq_count) + 7 <= FQ_DEPTH) && (32'(i_job_count) + 5 <= JOB_DEPTH);
    room_disp = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (32'(i_disp_count[e]) + 9 > DISP_DEPTH) begin
        room_disp = 1'b0;
      end
    end
    room_ok = room_op && room_disp && (32'(tm_free) >= 6) && (32'(total_free) >= 6);
  end

  // A descriptor that never looks up (a SYN of the half-open table, an exception) only needs a
  // dispatch place, so a busy flow table cannot hold off a SYN flood behind it
  assign desc_plain = i_desc.no_lookup || (i_desc.kind == KIND_EXC);
  assign room_desc  = desc_plain ? room_disp : (room_ok && room_retry);


  always_comb begin
    desc_lk = '0;
    desc_lk.lop = LOP_DESC;
    desc_lk.desc = i_desc;
    desc_lk.bucket = bucket_t'(i_desc.h1) & bucket_mask;
    desc_lk.set = SET_W'(desc_lk.bucket);
  end

  // Waiting descriptors go ahead of new ones, one lookup at a time. A new descriptor needs room in
  // the retry queue for itself and the four ahead of it.
  assign replay_go  = retry_valid && !(p1_r && p1_q.replay) && !(p2_r && p2_q.replay)
      && !(p3_r && p3_q.replay) && !(p4_r && p4_q.replay);
  assign room_retry = 32'(retry_count) + 5 <= RETRY_DEPTH;

  always_comb begin
    replay_lk = '0;
    replay_lk.lop = LOP_DESC;
    replay_lk.desc = retry_desc;
    replay_lk.bucket = bucket_t'(retry_desc.h1) & bucket_mask;
    replay_lk.set = SET_W'(replay_lk.bucket);
    replay_lk.replay = 1'b1;
  end

  // A drain that waits holds back descriptors but not answers, because a failed write-back returns
  // its credit only when it leaves the stages, and an evicting fill may wait for that credit
  assign hold_desc = i_hold_adm || (i_hold_set_valid && (desc_lk.set == i_hold_set));
  assign hold_replay = i_hold_adm || (i_hold_set_valid && (replay_lk.set == i_hold_set));
  assign adm_valid = init_done && (i_op_valid ? room_op :
      (replay_go ? (!hold_replay && room_ok) : (!hold_desc && room_desc && i_desc_valid)));
  assign adm = i_op_valid ? op_head : (replay_go ? replay_lk : desc_lk);
  // Written out so that the pop does not wait on the descriptor port
  assign o_op_pop = init_done && i_op_valid && room_op;
  assign o_desc_ready = init_done && !hold_desc && room_desc && !i_op_valid && !replay_go;

  // Stages 1 and 2: wait for the tags

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= 1'b0;
      p2_r <= 1'b0;
      p3_r <= 1'b0;
    end else begin
      p1_r <= adm_valid;
      p2_r <= p1_r;
      p3_r <= p2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_valid) begin
      p1_q <= adm;
      p1_start_r <= (!i_op_valid && replay_go) ? retry_start : '0;
    end
    if (p1_r) begin
      p2_q <= p1_q;
    end
    if (p2_r) begin
      p3_q <= p2_q;
    end
  end

  // Entries a lookup again searches, from its start on. Each group of START_GROUP entries compares
  // against its own copy of the start.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (p1_r) begin
      p2_start_r <= {START_COPIES{p1_start_r}};
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      start_mask[i] = ((IDX_W + 1)'(i) >= p2_start_r[i/START_GROUP]);
    end
  end

  // Stage 3: encode the match, compare the cache

  // A lookup again after a collision skips the entries it has already compared, so the search
  // takes its start mask
  assign o_search_mask = start_mask;
  assign p3_match = i_ift_match_any;
  assign p3_match_idx = i_ift_match_idx;

  // A descriptor goes behind an older one of its flow that waits to look up again
  assign p3_behind = (p3_q.lop == LOP_DESC) && !p3_q.replay
      && (retry_cmp_hit || (retry_push && (p4_q.desc.key == p3_q.desc.key)));

  assign p3_key_addr = (p3_q.lop == LOP_DESC) ? p3_match_idx : p3_q.tag;
  assign o_p3_valid = p3_r;
  assign o_p3_idx = p3_match_idx;

  // Stage 4 may ask the table unless it is empty or holds an untracked descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_r <= 1'b0;
      p4_busy_r <= 1'b0;
    end else begin
      p4_r <= p3_r;
      p4_busy_r <= p3_r && ((p3_q.lop != LOP_DESC) || !(p3_q.desc.no_lookup
          || (p3_q.desc.kind == KIND_EXC)));
    end
  end

  // Keys for the interlock, compared a stage early: the one entering stage 4 against the one
  // leaving it and the one before
  flow_key_t p4_key_next;

  assign p4_key_next = p3_r ? p3_q.desc.key : p4_q.desc.key;

  always_ff @(posedge i_clk) begin
    p4_same1_r <= p3_r && (p3_q.desc.key == p4_q.desc.key);
    p4_same2_r <= (p4_key_next == h1_key_r);
  end

  always_ff @(posedge i_clk) begin
    if (p3_r) begin
      p4_q <= p3_q;
      p4_match_r <= p3_match;
      p4_match_idx_r <= p3_match_idx;
      p4_bucket_way_live_r <= i_ift_way_live;
      p4_bucket_loading_r <= |(i_ift_loading & ~(ENTRIES'(1) << p3_q.tag));
      p4_behind_r <= p3_behind;
    end
  end

  // Stage 4: decide

  logic fwd1;
  logic fwd2;
  logic cam_ok;
  logic entry_hit;
  logic untracked;
  logic collision;
  logic retry_now;
  logic cache_hit;
  logic hold_hit;
  logic d_join;
  logic d_park;
  logic d_alloc;
  logic d_untracked;

  assign fwd1 = h1_r && p4_same1_r;
  assign fwd2 = h2_r && p4_same2_r;
  assign cam_ok = p4_match_r && (key_rd == p4_q.desc.key);
  assign collision = p4_match_r && !cam_ok && !fwd1 && !fwd2;
  assign untracked = p4_q.desc.no_lookup || (p4_q.desc.kind == KIND_EXC);

  always_comb begin
    if (fwd1) begin
      o_decide_idx = h1_idx_r;
    end else if (fwd2) begin
      o_decide_idx = h2_idx_r;
    end else begin
      o_decide_idx = p4_match_idx_r;
    end
  end

  assign entry_hit = (fwd1 || fwd2 || cam_ok) && (i_ift_state != IFT_FREE);
  assign cache_hit = |i_cache_hit;
  assign hold_hit  = i_hold_valid && (i_hold_rec.body.key == p4_q.desc.key);

  always_comb begin
    o_take_way = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (i_cache_hit[w]) begin
        o_take_way = $clog2(CACHE_WAYS)'(w);
      end
    end
    o_alloc_loc = (hold_hit && !cache_hit) ? i_hold_id : i_cache_loc[o_take_way].flow_id;
  end

  wire p4_desc = p4_r && (p4_q.lop == LOP_DESC);

  // A signature that matched another flow's entry looks up again from the next entry on, so a
  // collision never loses a descriptor or joins it to the wrong flow
  assign retry_now = p4_desc && !untracked && (collision || p4_behind_r);
  assign retry_push = retry_now && !p4_q.replay;
  assign retry_restart = retry_now && p4_q.replay;
  assign retry_pop = p4_desc && p4_q.replay && !retry_now;
  // A descriptor sent behind an older one of its flow searches from entry 0 again, because the
  // older one may take an entry below its collision
  assign retry_next_start = (collision && !p4_behind_r) ? ((IDX_W + 1)'(p4_match_idx_r) + 1'b1) : '0;

  mly_ctxm_retry #(
      .DEPTH  (RETRY_DEPTH),
      .ENTRIES(ENTRIES)
  ) u_retry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (retry_push),
      .i_push_desc    (p4_q.desc),
      .i_push_start   (retry_next_start),
      .o_head_valid   (retry_valid),
      .o_head_desc    (retry_desc),
      .o_head_start   (retry_start),
      .i_pop          (retry_pop),
      .i_restart      (retry_restart),
      .i_restart_start(retry_next_start),
      .i_cmp_key      (p3_q.desc.key),
      .o_cmp_hit      (retry_cmp_hit),
      .o_count        (retry_count)
  );

  assign d_untracked = p4_desc && untracked;
  // A live entry whose parked descriptors are still leaving through the releaser takes a new
  // descriptor into its list, so it cannot overtake them on the way to the engine
  assign walked = i_rel_active && (i_rel_idx == o_decide_idx);
  assign walker_on = walked || (i_r1_active && (i_r1_idx == o_decide_idx));
  assign d_join = p4_desc && !untracked && !retry_now && entry_hit && (i_ift_state == IFT_LIVE)
      && !walker_on;
  assign d_park = p4_desc && !untracked && !retry_now && entry_hit
      && ((i_ift_state != IFT_LIVE) || walker_on);
  assign d_alloc = p4_desc && !untracked && !retry_now && !entry_hit;

  // Stage 4 holds a lookup and a cell is free, so the free entry may be taken
  assign o_claim = p4_busy_r && (total_free != '0);
  assign o_alloc_valid = d_alloc;
  assign o_alloc_idx = cell_idx;
  assign o_alloc_live = cache_hit || hold_hit;
  assign o_alloc_way = o_alloc_loc.way;
  assign o_take_valid = d_alloc && cache_hit;
  assign o_join_valid = d_join;
  assign o_join_idx = o_decide_idx;
  assign o_park_valid = d_park || (d_alloc && !o_alloc_live);
  assign o_park_idx = d_alloc ? o_alloc_idx : o_decide_idx;
  // A new entry is never the one being walked, so only a park onto a found entry can be
  assign o_park_walked = d_park && walked;


  // A descriptor that parks onto a live entry whose last descriptor is still in the releaser's
  // dispatch stage has no walk to take it, so it gets a walk of its own. So does one that parks
  // onto the walked entry in the cycle the walk reads its last descriptor, in the walk's mode.
  assign orphan = d_park && (i_ift_state == IFT_LIVE);
  assign continued = o_park_walked && i_rel_ending;

  // Record time of the descriptor, kept with the entry it allocates for a later replace
  assign p4_rtime = RTIME_W'(((p4_q.desc.kind == KIND_CMD) ? 64'(p4_q.desc.cmd.ts)
      : 64'(p4_q.desc.pkt.ts)) >> i_time_shift);

  mly_ctxm_full #(
      .IDX_W(IDX_W)
  ) u_full (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rtime(p4_rtime),
      .i_p4_valid(p4_r),
      .i_lop(p4_q.lop),
      .i_key(p4_q.desc.key),
      .i_home_way(p4_q.desc.h2[WAY_W-1:0]),
      .i_insert        (p4_q.desc.may_insert || (p4_q.desc.kind == KIND_CMD
          && p4_q.desc.cmd.op == CMD_INSERT)),
      .i_tag(p4_q.tag),
      .i_bucket(p4_q.bucket),
      .i_way(p4_q.way),
      .i_victim_order(p4_q.victim_order),
      .i_way_valid(p4_q.way_valid),
      .i_cache_valid(i_cache_valid),
      .i_cache_loc(i_cache_loc),
      .i_way_live(p4_bucket_way_live_r),
      .i_bucket_loading(p4_bucket_loading_r),
      .i_hold_valid(i_hold_valid),
      .i_hold_bucket(i_hold_id.bucket),
      .i_hold_way(i_hold_id.way),
      .i_entry_key(key_rd),
      .i_entry_home(home_rd),
      .i_entry_rtime(rtime_rd),
      .i_werr_rec(i_werr_rec),
      .i_alloc(d_alloc),
      .i_alloc_live(o_alloc_live),
      .i_alloc_way(o_alloc_way),
      .i_park_idx(o_park_idx),
      .i_orphan(orphan || continued),
      .i_orphan_mode(continued ? i_cont_mode : REL_JOIN),
      .i_from_desc(p4_q.lop == LOP_DESC),
      .i_cont_rec(i_cont_rec),
      .i_cont_flow_id(i_cont_flow_id),
      .i_decide_idx(o_decide_idx),
      .o_werr_pop(o_werr_pop),
      .o_fq_push(o_fq_push),
      .o_fq_req(o_fq_req),
      .o_job_push(o_job_push),
      .o_job(o_job)
  );

  // History for the interlock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h1_r <= 1'b0;
      h2_r <= 1'b0;
    end else begin
      h1_r <= d_join || d_park || d_alloc;
      h2_r <= h1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    h1_key_r <= p4_q.desc.key;
    h1_idx_r <= d_alloc ? o_alloc_idx : o_decide_idx;
    h2_key_r <= h1_key_r;
    h2_idx_r <= h1_idx_r;
  end

  // Stages 5 to 7: dispatch a join, a cache hit or an untracked descriptor. Every dispatch waits
  // for the cache RAM's three-cycle read, so a flow's descriptors reach the engine in order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
      o_p7_valid   <= 1'b0;
    end else begin
      wait_valid_r <= {wait_valid_r[0], d_join || d_untracked || (d_alloc && o_alloc_live)};
      o_p7_valid   <= wait_valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    wait_disp_r[0].desc <= p4_q.desc;
    wait_disp_r[0].ecell <= d_join ? o_decide_idx[CELL_W-1:0] : o_alloc_idx[CELL_W-1:0];
    wait_disp_r[0].load <= d_join ? LOAD_JOIN : (d_untracked ? LOAD_UNTRACKED : LOAD_RECORD);
    wait_disp_r[0].flow_id <= o_alloc_loc;
    // The held record is taken whatever the decision, and its flag picks it in stage 7
    wait_disp_r[0].rec <= i_hold_rec;
    wait_engine_r[0] <= d_join ? o_decide_idx[IDX_W-1:CELL_W] : o_best_engine;
    wait_from_cache_r[0] <= d_alloc && cache_hit;
    wait_from_hold_r[0] <= d_alloc && !cache_hit && hold_hit;
    wait_disp_r[1] <= wait_disp_r[0];
    wait_engine_r[1] <= wait_engine_r[0];
    wait_from_cache_r[1] <= wait_from_cache_r[0];
    wait_from_hold_r[1] <= wait_from_hold_r[0];
    p7_disp_r <= wait_disp_r[1];
    o_p7_engine <= wait_engine_r[1];
    p7_from_cache_r <= wait_from_cache_r[1];
    p7_from_hold_r <= wait_from_hold_r[1];
  end

  always_comb begin
    o_p7_disp = p7_disp_r;
    if (p7_from_cache_r) begin
      o_p7_disp.rec = i_take_rec;
    end else if (!p7_from_hold_r) begin
      o_p7_disp.rec = '0;
    end
  end

  // Operation for the lookup stages
  always_comb begin
    op_head = '0;
    if (i_op_werr) begin
      op_head.lop = LOP_WERR;
      op_head.tag = IDX_W'(i_werr_op.idx);
      op_head.bucket = i_werr_op.bucket;
      op_head.way = i_werr_op.way;
    end else begin
      op_head.lop = LOP_FULL;
      op_head.tag = IDX_W'(i_full_op.idx);
      op_head.bucket = i_full_op.bucket;
      op_head.victim_order = i_full_op.victim_order;
      op_head.way_valid = i_full_op.way_valid;
    end
    op_head.set = SET_W'(op_head.bucket);
  end


  // Search and cache ports
  assign o_tag_valid = p1_r;
  assign o_tag_set = p1_q.set;
  assign o_search_valid = p1_r;
  assign o_search_sig = signature(p1_q.desc.h1[31:16], p1_q.desc.h2[31:16]);
  assign o_search_bucket = p1_q.bucket;
  assign o_p4_key = p4_q.desc.key;
  assign o_busy_valid = {p1_r, p2_r, p3_r, p4_r};
  assign o_p4_busy = p4_busy_r;
  assign o_busy_set = {p1_q.set, p2_q.set, p3_q.set, p4_q.set};
  assign o_take_set = p4_q.set;
  assign o_hold_take = d_alloc && !cache_hit && hold_hit;
  assign o_alloc_sig = signature(p4_q.desc.h1[31:16], p4_q.desc.h2[31:16]);
  assign o_alloc_bucket = p4_q.bucket;
  assign o_alloc_home = p4_q.desc.h2[WAY_W-1:0];

`ifndef SYNTHESIS
  a_take_new_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid |-> o_alloc_valid);
  a_same_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4_r |-> (fwd1 == (h1_r && (h1_key_r == p4_q.desc.key)))
      && (fwd2 == (h2_r && (h2_key_r == p4_q.desc.key))));
  a_retry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_push |-> !(retry_valid && p4_q.replay));
  a_park_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_active |-> (o_park_walked == (o_park_valid && (o_park_idx == i_rel_idx))));
  a_decide_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {d_join, d_park && !d_alloc, d_alloc, d_untracked}
  ));
`endif

endmodule
