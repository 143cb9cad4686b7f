// Context manager. Stage 0 reads the in-flight signature CAM and the cache tags, stage 1 encodes the
// match and compares the tags, and stage 2 decides on the entry state as it stands: join a live
// context, park behind a loading one, move a cached record to an engine, or park and ask mly_ftab.
// Retires, drains and releases run beside the lookup, and a drain waits only for its own cache set.
module mly_ctxm
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned CELLS   = CELLS_PER_ENGINE,
    parameter  int unsigned SLOTS   = TM_SLOTS,
    parameter  int unsigned SETS    = CACHE_SETS,
    // Signature bits kept from each hash half; unit builds narrow it so that flows collide often
    parameter  int unsigned SIG_KEEP = SIG_HALF_W,
    // Write-backs in flight, each with a place for its failure. The memory round trip is 144 cycles
    // at 400 ns, and mly_ftab and the queues add about 40, so one write-back per cycle needs 184.
    parameter  int unsigned WB_CREDITS = 192,
    localparam int unsigned ENTRIES = NUM_ENGINES * CELLS,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned CNT_W   = $clog2(SLOTS + 1),
    localparam int unsigned SET_W   = $clog2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the table size is used here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptors from mly_embr
    input  logic   i_desc_valid,
    output logic   o_desc_ready,
    input  kdesc_t i_desc,

    // Flow table, requests and write-backs
    output logic      o_ftab_req_valid,
    input  logic      i_ftab_req_ready,
    output ftab_req_t o_ftab_req,
    input  logic      i_ftab_rsp_valid,
    output logic      o_ftab_rsp_ready,
    input  ftab_rsp_t i_ftab_rsp,
    output logic      o_ftab_wb_valid,
    input  logic      i_ftab_wb_ready,
    output ftab_req_t o_ftab_wb,
    input  logic      i_ftab_wb_rsp_valid,
    output logic      o_ftab_wb_rsp_ready,
    input  ftab_rsp_t i_ftab_wb_rsp,

    // Engines
    output logic      [NUM_ENGINES-1:0] o_disp_valid,
    input  logic      [NUM_ENGINES-1:0] i_disp_ready,
    output dispatch_t [NUM_ENGINES-1:0] o_disp,
    input  logic      [NUM_ENGINES-1:0] i_ret_valid,
    output logic      [NUM_ENGINES-1:0] o_ret_ready,
    input  retire_t   [NUM_ENGINES-1:0] i_ret,

    // Frames freed here
    output logic     o_ps_free_valid,
    input  logic     i_ps_free_ready,
    output ps_free_t o_ps_free,

    // Cache lines for the age walk
    input  logic                  i_age_valid,
    output logic                  o_age_ready,
    input  logic      [SET_W-1:0] i_age_set,
    input  way_t                  i_age_way,
    output logic                  o_age_rsp_valid,
    output logic                  o_age_rsp_live,
    output flow_id_t              o_age_rsp_id,
    output flow_rec_t             o_age_rsp_rec,

    // Drains of the out-of-order path's state
    output logic             o_drain_valid,
    input  logic             i_drain_ready,
    output logic [IFT_W-1:0] o_drain_slot,
    input  logic             i_drain_done_valid,
    output logic             o_drain_done_ready,
    input  logic [IFT_W-1:0] i_drain_done_slot,
    input  logic             i_drain_done_lost,

    output logic             o_init_done,
    output logic [IDX_W:0]   o_ift_used,
    output cnt_inc_t         o_cnt_inc
);

  localparam int unsigned DISP_DEPTH = 8;
  localparam int unsigned FQ_DEPTH = 16;
  localparam int unsigned WB_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned RETRY_DEPTH = 4;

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

  // Declarations

  logic init_done;
  logic tm_init_done;

  lk_t adm;
  logic adm_valid;
  logic room_ok;
  logic room_op;
  logic room_disp;
  logic room_desc;
  logic desc_plain;
  logic room_retry;
  logic replay_go;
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
  logic p1_behind;
  logic p2_behind_r;
  logic [IDX_W:0] p1_start_r;

  logic p1_r;
  lk_t p1_q;
  logic p2_r;
  lk_t p2_q;
  logic [CACHE_WAYS-1:0] p2_cache_hit_r;
  loc_t [CACHE_WAYS-1:0] p2_cache_loc_r;
  logic [CACHE_WAYS-1:0] p2_cache_valid_r;
  logic p2_match_r;
  logic [IDX_W-1:0] p2_match_idx_r;
  logic [TAB_WAYS-1:0] p2_bucket_way_live_r;
  logic p2_bucket_loading_r;

  // Decision history for the same-flow interlock
  logic h1_r;
  flow_key_t h1_key_r;
  logic [IDX_W-1:0] h1_idx_r;
  logic h2_r;
  flow_key_t h2_key_r;
  logic [IDX_W-1:0] h2_idx_r;
  logic [1:0] h_alloc_r;
  logic [1:0] h_live_r;
  bucket_t [1:0] h_bucket_r;
  logic [1:0][WAY_W-1:0] h_way_r;
  logic recent_loading;

  // Decision and drain signals used across sections
  logic [IDX_W-1:0] decide_idx;
  logic walker_on;
  logic rel_active;
  logic rel_r1_active;
  logic [IDX_W-1:0] rel_r1_idx;
  logic orphan;
  logic [IDX_W-1:0] d1_idx;
  logic loc_re;
  logic [IFT_W-1:0] loc_raddr;
  logic [SET_W-1:0] d1_set;
  loc_t d1_loc;
  flow_rec_t d1_rec;
  logic [CNT_W-1:0] d1_count;

  // Stage 3, dispatch of a stage 2 decision
  logic p3_r;
  logic [ENGINE_W-1:0] p3_engine_r;
  dispatch_t p3_disp_r;
  logic p3_from_cache_r;
  logic p3_from_hold_r;
  flow_rec_t p3_hold_rec_r;

  // Free cells per engine
  logic rel_cell_valid;
  logic [IDX_W-1:0] rel_cell_idx;
  logic [IDX_W-1:0] cells_alloc_idx;
  logic [ENGINE_W-1:0] best_engine;
  logic [CELL_W+2:0] total_free;
  logic cells_init_done;
  logic d1_free;


  // Submodules

  logic [ENTRIES-1:0] ift_match;
  logic [TAB_WAYS-1:0] ift_bucket_way_live;
  logic [ENTRIES-1:0] ift_bucket_loading;
  ift_state_e ift_rd_state;
  logic [IDX_W-1:0] rel_idx;
  logic [SLOT_W-1:0] ift_rel_head;
  logic [CNT_W-1:0] ift_rel_count;
  logic [SLOT_W-1:0] ift_park_tail;
  logic [CNT_W-1:0] ift_park_count;
  logic [WAY_W-1:0] ift_home;
  logic [WAY_W-1:0] full_home;

  logic alloc_valid;
  logic [IDX_W-1:0] alloc_idx;
  logic alloc_live;
  logic [WAY_W-1:0] alloc_way;
  logic join_valid;
  logic [IDX_W-1:0] join_idx;
  logic park_valid;
  logic [IDX_W-1:0] park_idx;
  logic [SLOT_W-1:0] park_slot;
  logic fill_valid;
  logic fill_loc_valid;
  logic [WAY_W-1:0] fill_way;
  logic rel_valid;
  logic rel_tracked;
  logic [SLOT_W-1:0] tm_next;
  logic ret_valid;
  logic [IDX_W-1:0] ret_idx;
  logic ret_last;
  logic drn_valid;
  logic [IDX_W-1:0] drn_idx;
  ift_state_e drn_state;

  mly_ctxm_ift #(
      .ENTRIES(ENTRIES),
      .SLOTS  (SLOTS)
  ) u_ift (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_search_valid   (adm_valid),
      .i_search_sig     (signature(adm.desc.h1[31:16], adm.desc.h2[31:16])),
      .i_search_bucket  (adm.bucket),
      .o_match          (ift_match),
      .o_bucket_way_live(ift_bucket_way_live),
      .o_bucket_loading (ift_bucket_loading),
      .i_rd_idx         (decide_idx),
      .o_rd_state       (ift_rd_state),
      .i_rel_idx        (rel_idx),
      .o_rel_head       (ift_rel_head),
      .o_rel_count      (ift_rel_count),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_idx      (alloc_idx),
      .i_alloc_sig      (signature(p2_q.desc.h1[31:16], p2_q.desc.h2[31:16])),
      .i_alloc_bucket   (p2_q.bucket),
      .i_alloc_live     (alloc_live),
      .i_alloc_way      (alloc_way),
      .i_alloc_home     (p2_q.desc.h2[WAY_W-1:0]),
      .i_drn_rd_idx     (d1_idx),
      .o_drn_home       (ift_home),
      .i_full_idx       (p2_q.tag),
      .o_full_home      (full_home),
      .o_drn_count      (d1_count),
      .i_join_valid     (join_valid),
      .i_join_idx       (join_idx),
      .i_park_valid     (park_valid),
      .i_park_idx       (park_idx),
      .i_park_slot      (park_slot),
      .o_park_tail      (ift_park_tail),
      .o_park_count     (ift_park_count),
      .i_fill_valid     (fill_valid),
      .i_fill_idx       (rel_idx),
      .i_fill_loc_valid (fill_loc_valid),
      .i_fill_way       (fill_way),
      .i_rel_valid      (rel_valid),
      .i_rel_next       (tm_next),
      .i_rel_tracked    (rel_tracked),
      .i_ret_valid      (ret_valid),
      .i_ret_idx        (ret_idx),
      .o_ret_last       (ret_last),
      .i_drn_valid      (drn_valid),
      .i_drn_idx        (drn_idx),
      .i_drn_state      (drn_state),
      .o_used           (o_ift_used)
  );

  logic [CNT_W-1:0] tm_free;
  kdesc_t tm_rel_desc;

  mly_ctxm_tm #(
      .SLOTS(SLOTS)
  ) u_tm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (tm_init_done),
      .o_free_count(tm_free),
      .i_park_valid(park_valid),
      .i_park_desc (p2_q.desc),
      .i_link_valid(ift_park_count != '0 && !(alloc_valid && alloc_idx == park_idx)),
      .i_link_tail (ift_park_tail),
      .o_park_slot (park_slot),
      .i_rel_valid (rel_valid),
      .i_rel_slot  (ift_rel_head),
      .o_rel_next  (tm_next),
      .o_rel_desc  (tm_rel_desc)
  );

  logic [CACHE_WAYS-1:0] c_p1_hit;
  logic [CACHE_WAYS-1:0] c_p1_valid;
  loc_t [CACHE_WAYS-1:0] c_p1_loc;
  logic take_valid;
  logic [$clog2(CACHE_WAYS)-1:0] take_way;
  flow_rec_t take_rec;
  logic c_fill_valid;
  logic evict_valid;
  flow_rec_t evict_rec;
  loc_t evict_loc;
  logic fill_set_full;

  mly_ctxm_cache #(
      .SETS(SETS),
      .WAYS(CACHE_WAYS)
  ) u_cache (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lk_valid   (adm_valid),
      .i_lk_set     (adm.set),
      .i_p1_key     (p1_q.desc.key),
      .o_p1_hit     (c_p1_hit),
      .o_p1_valid   (c_p1_valid),
      .o_p1_loc     (c_p1_loc),
      .i_take_valid (take_valid),
      .i_take_set   (p2_q.set),
      .i_take_way   (take_way),
      .o_take_rec   (take_rec),
      .i_fill_valid (c_fill_valid),
      .i_fill_set   (d1_set),
      .i_fill_key   (d1_rec.body.key),
      .i_fill_loc   (d1_loc),
      .i_fill_rec   (d1_rec),
      .o_fill_evicts(fill_set_full),
      .o_evict_valid(evict_valid),
      .o_evict_rec  (evict_rec),
      .o_evict_loc  (evict_loc),
      .i_walk_valid (i_age_valid),
      .o_walk_ready (o_age_ready),
      .i_walk_set   (i_age_set),
      .i_walk_way   (i_age_way),
      .o_walk_rvalid(o_age_rsp_valid),
      .o_walk_live  (o_age_rsp_live),
      .o_walk_id    (o_age_rsp_id),
      .o_walk_rec   (o_age_rsp_rec)
  );

  mly_ctxm_cells #(
      .CELLS(CELLS)
  ) u_cells (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (cells_init_done),
      .i_alloc      (alloc_valid),
      .o_best_engine(best_engine),
      .o_alloc_idx  (cells_alloc_idx),
      .o_total_free (total_free),
      .i_free_a     (d1_free),
      .i_free_a_idx (d1_idx),
      .i_free_b     (rel_cell_valid),
      .i_free_b_idx (rel_cell_idx)
  );


  // Keys and locations of the entries

  flow_key_t key_rd;
  logic [IDX_W-1:0] p1_key_addr;
  logic [IDX_W-1:0] p1_match_idx;
  logic p1_match;
  logic loc_we;
  logic [IDX_W-1:0] loc_widx;
  flow_id_t loc_wdata;
  flow_id_t loc_rd;
  logic rel_loc_we;
  logic [IDX_W-1:0] rel_loc_idx;
  flow_id_t rel_loc;
  flow_id_t p2_hit_loc;

  mly_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(ENTRIES)
  ) u_key (
      .i_clk  (i_clk),
      .i_we   (alloc_valid),
      .i_waddr(alloc_idx),
      .i_wdata(p2_q.desc.key),
      .i_re   (p1_r),
      .i_raddr(p1_key_addr),
      .o_rdata(key_rd)
  );

  assign loc_we = (alloc_valid && alloc_live) || rel_loc_we;
  assign loc_widx = (alloc_valid && alloc_live) ? alloc_idx : rel_loc_idx;
  assign loc_wdata = (alloc_valid && alloc_live) ? p2_hit_loc : rel_loc;

  mly_ram_1r1w #(
      .WIDTH(FLOW_ID_W),
      .DEPTH(ENTRIES)
  ) u_loc (
      .i_clk  (i_clk),
      .i_we   (loc_we),
      .i_waddr(loc_widx),
      .i_wdata(loc_wdata),
      .i_re   (loc_re),
      .i_raddr(IDX_W'(loc_raddr)),
      .o_rdata(loc_rd)
  );

  // Admission

  logic op_valid;
  lk_t op_head;
  logic op_pop;
  logic [NUM_ENGINES-1:0][$clog2(DISP_DEPTH+1)-1:0] disp_count;
  logic [$clog2(FQ_DEPTH+1)-1:0] fq_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] p2_job_count;
  logic hold_adm;
  bucket_t bucket_mask;
  lk_t desc_lk;

  assign init_done   = tm_init_done && cells_init_done;
  assign o_init_done = init_done;
  assign bucket_mask = bucket_t'((64'd1 << i_cfg.table_log2) - 64'd1);

  // Room for the worst case of everything in the stages. Operations never park or take an entry,
  // so a full transaction memory cannot hold back the answer that empties it.
  always_comb begin
    room_op   = (32'(fq_count) + 5 <= FQ_DEPTH) && (32'(p2_job_count) + 3 <= JOB_DEPTH);
    room_disp = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (32'(disp_count[e]) + 5 > DISP_DEPTH) begin
        room_disp = 1'b0;
      end
    end
    room_ok = room_op && room_disp && (32'(tm_free) >= 4) && (32'(total_free) >= 4);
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
  // the retry queue for itself and the two ahead of it.
  assign replay_go  = retry_valid && !(p1_r && p1_q.replay) && !(p2_r && p2_q.replay);
  assign room_retry = 32'(retry_count) + 3 <= RETRY_DEPTH;

  always_comb begin
    replay_lk = '0;
    replay_lk.lop = LOP_DESC;
    replay_lk.desc = retry_desc;
    replay_lk.bucket = bucket_t'(retry_desc.h1) & bucket_mask;
    replay_lk.set = SET_W'(replay_lk.bucket);
    replay_lk.replay = 1'b1;
  end

  assign adm_valid = init_done && !hold_adm && (op_valid ? room_op :
      (replay_go ? room_ok : (room_desc && i_desc_valid)));
  assign adm = op_valid ? op_head : (replay_go ? replay_lk : desc_lk);
  assign op_pop = adm_valid && op_valid;
  assign o_desc_ready = init_done && !hold_adm && room_desc && !op_valid && !replay_go;

  // Stage 1: encode the match, compare the cache

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= 1'b0;
    end else begin
      p1_r <= adm_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_valid) begin
      p1_q <= adm;
      p1_start_r <= (!op_valid && replay_go) ? retry_start : '0;
    end
  end

  // A lookup again after a collision skips the entries it has already compared
  logic [ENTRIES-1:0] p1_search;

  assign p1_search = ift_match & ({ENTRIES{1'b1}} << p1_start_r);

  always_comb begin
    p1_match = |p1_search;
    p1_match_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (p1_search[i]) begin
        p1_match_idx = IDX_W'(i);
      end
    end
  end

  // A descriptor goes behind an older one of its flow that waits to look up again
  assign p1_behind = (p1_q.lop == LOP_DESC) && !p1_q.replay
      && (retry_cmp_hit || (retry_push && (p2_q.desc.key == p1_q.desc.key)));

  assign p1_key_addr = (p1_q.lop == LOP_DESC) ? p1_match_idx : p1_q.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_r <= 1'b0;
    end else begin
      p2_r <= p1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_r) begin
      p2_q <= p1_q;
      p2_cache_hit_r <= c_p1_hit;
      p2_cache_valid_r <= c_p1_valid;
      p2_cache_loc_r <= c_p1_loc;
      p2_match_r <= p1_match;
      p2_match_idx_r <= p1_match_idx;
      p2_bucket_way_live_r <= ift_bucket_way_live;
      p2_bucket_loading_r <= |(ift_bucket_loading & ~(ENTRIES'(1) << p1_q.tag));
      p2_behind_r <= p1_behind;
    end
  end

  // Stage 2: decide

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
  logic [CACHE_WAYS-1:0] loc_cached;
  logic [TAB_WAYS-1:0] excluded;
  logic cand_valid;
  way_t cand_way;
  logic full_fail;
  logic werr_victim;
  logic p2_fq_push;
  ftab_req_t p2_fq_req;
  logic p2_job_push;
  job_t p2_job;
  flow_rec_t werr_rec;
  logic werr_pop;
  // Evicted record waiting for its write
  logic hold_valid;
  logic hold_next;
  flow_rec_t hold_rec;
  flow_id_t hold_id;

  assign fwd1 = h1_r && (h1_key_r == p2_q.desc.key);
  assign fwd2 = h2_r && (h2_key_r == p2_q.desc.key);
  assign cam_ok = p2_match_r && (key_rd == p2_q.desc.key);
  assign collision = p2_match_r && !cam_ok && !fwd1 && !fwd2;
  assign untracked = p2_q.desc.no_lookup || (p2_q.desc.kind == KIND_EXC);

  always_comb begin
    if (fwd1) begin
      decide_idx = h1_idx_r;
    end else if (fwd2) begin
      decide_idx = h2_idx_r;
    end else begin
      decide_idx = p2_match_idx_r;
    end
  end

  assign entry_hit = (fwd1 || fwd2 || cam_ok) && (ift_rd_state != IFT_FREE);
  assign cache_hit = |p2_cache_hit_r;
  assign hold_hit  = hold_valid && (hold_rec.body.key == p2_q.desc.key);

  always_comb begin
    take_way = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (p2_cache_hit_r[w]) begin
        take_way = $clog2(CACHE_WAYS)'(w);
      end
    end
    p2_hit_loc = (hold_hit && !cache_hit) ? hold_id : p2_cache_loc_r[take_way].flow_id;
  end

  wire p2_desc = p2_r && (p2_q.lop == LOP_DESC);

  // A signature that matched another flow's entry looks up again from the next entry on, so a
  // collision never loses a descriptor or joins it to the wrong flow
  assign retry_now = p2_desc && !untracked && (collision || p2_behind_r);
  assign retry_push = retry_now && !p2_q.replay;
  assign retry_restart = retry_now && p2_q.replay;
  assign retry_pop = p2_desc && p2_q.replay && !retry_now;
  // A descriptor sent behind an older one of its flow searches from entry 0 again, because the
  // older one may take an entry below its collision
  assign retry_next_start = (collision && !p2_behind_r) ? ((IDX_W + 1)'(p2_match_idx_r) + 1'b1) : '0;

  mly_ctxm_retry #(
      .DEPTH  (RETRY_DEPTH),
      .ENTRIES(ENTRIES)
  ) u_retry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (retry_push),
      .i_push_desc    (p2_q.desc),
      .i_push_start   (retry_next_start),
      .o_head_valid   (retry_valid),
      .o_head_desc    (retry_desc),
      .o_head_start   (retry_start),
      .i_pop          (retry_pop),
      .i_restart      (retry_restart),
      .i_restart_start(retry_next_start),
      .i_cmp_key      (p1_q.desc.key),
      .o_cmp_hit      (retry_cmp_hit),
      .o_count        (retry_count)
  );

  assign d_untracked = p2_desc && untracked;
  // A live entry whose parked descriptors are still leaving through the releaser takes a new
  // descriptor into its list, so it cannot overtake them on the way to the engine
  assign walker_on = (rel_active && (rel_idx == decide_idx)) || (rel_r1_active && (rel_r1_idx == decide_idx));
  assign d_join = p2_desc && !untracked && !retry_now && entry_hit && (ift_rd_state == IFT_LIVE)
      && !walker_on;
  assign d_park = p2_desc && !untracked && !retry_now && entry_hit
      && ((ift_rd_state != IFT_LIVE) || walker_on);
  assign d_alloc = p2_desc && !untracked && !retry_now && !entry_hit;

  assign alloc_valid = d_alloc;
  assign alloc_idx = cells_alloc_idx;
  assign alloc_live = cache_hit || hold_hit;
  assign alloc_way = p2_hit_loc.way;
  assign take_valid = d_alloc && cache_hit;
  assign join_valid = d_join;
  assign join_idx = decide_idx;
  assign park_valid = d_park || (d_alloc && !alloc_live);
  assign park_idx = d_alloc ? alloc_idx : decide_idx;


  // Victim filter for a full bucket
  always_comb begin
    for (int w = 0; w < TAB_WAYS; w++) begin
      loc_cached[w] = 1'b0;
      for (int c = 0; c < CACHE_WAYS; c++) begin
        if (p2_cache_valid_r[c] && (p2_cache_loc_r[c].flow_id.bucket == p2_q.bucket)
            && (32'(p2_cache_loc_r[c].flow_id.way) == w)) begin
          loc_cached[w] = 1'b1;
        end
      end
      // A record waiting in the hold register is still on chip
      if (hold_valid && (hold_id.bucket == p2_q.bucket) && (32'(hold_id.way) == w)) begin
        loc_cached[w] = 1'b1;
      end
      // Allocations of the last two cycles were not yet seen by this operation's search
      for (int h = 0; h < 2; h++) begin
        if (h_alloc_r[h] && h_live_r[h] && (h_bucket_r[h] == p2_q.bucket) && (32'(h_way_r[h]) == w))
        begin
          loc_cached[w] = 1'b1;
        end
      end
      excluded[w] = !p2_q.way_valid[w] || p2_bucket_way_live_r[w] || loc_cached[w];
    end
    cand_valid = 1'b0;
    cand_way   = '0;
    for (int k = TAB_WAYS - 1; k >= 0; k--) begin
      if (!excluded[p2_q.victim_order[k]]) begin
        cand_valid = 1'b1;
        cand_way   = p2_q.victim_order[k];
      end
    end
  end

  assign recent_loading = (h_alloc_r[0] && !h_live_r[0] && (h_bucket_r[0] == p2_q.bucket))
      || (h_alloc_r[1] && !h_live_r[1] && (h_bucket_r[1] == p2_q.bucket));
  assign full_fail = p2_r && (p2_q.lop == LOP_FULL)
      && (!cand_valid || p2_bucket_loading_r || recent_loading);
  assign werr_pop = p2_r && (p2_q.lop == LOP_WERR);
  assign werr_victim = werr_pop && !p2_bucket_way_live_r[p2_q.way] && !loc_cached[p2_q.way];

  // Table request of the decision
  always_comb begin
    p2_fq_push = 1'b0;
    p2_fq_req = '0;
    p2_fq_req.tag = TM_W'(park_idx);
    p2_fq_req.bucket = p2_q.bucket;
    p2_fq_req.home_way = p2_q.desc.h2[WAY_W-1:0];
    p2_fq_req.key = p2_q.desc.key;
    if (d_alloc && !alloc_live) begin
      p2_fq_push = 1'b1;
      p2_fq_req.op = (p2_q.desc.may_insert || (p2_q.desc.kind == KIND_CMD
          && p2_q.desc.cmd.op == CMD_INSERT)) ? FOP_LOOKUP_INSERT : FOP_LOOKUP;
    end else if (p2_r && (p2_q.lop == LOP_FULL) && !full_fail) begin
      p2_fq_push = 1'b1;
      p2_fq_req.op = FOP_REPLACE;
      p2_fq_req.tag = TM_W'(p2_q.tag);
      p2_fq_req.way = cand_way;
      p2_fq_req.key = key_rd;
      // An operation carries no descriptor, so the new flow's home way comes from its entry. The
      // table sets the displaced bit and the hint from it.
      p2_fq_req.home_way = full_home;
    end else if (werr_victim) begin
      // A flow ended after a failed write gives up its place, which also clears the bad mark
      p2_fq_push = 1'b1;
      p2_fq_req.op = FOP_DELETE;
      p2_fq_req.way = p2_q.way;
    end
  end

  // A descriptor that parks onto a live entry whose last descriptor is still in the releaser's
  // dispatch stage has no walk to take it, so it gets a walk of its own
  assign orphan = d_park && (ift_rd_state == IFT_LIVE);

  // Release job of the decision
  always_comb begin
    p2_job_push = full_fail || werr_victim || orphan;
    p2_job = '0;
    p2_job.mode = orphan ? REL_JOIN : (full_fail ? REL_INSERT_FAIL : REL_WERR_END);
    p2_job.idx = orphan ? IFT_W'(decide_idx) : IFT_W'(p2_q.tag);
    p2_job.fill = full_fail;
    p2_job.rec = werr_rec;
    p2_job.flow_id.bucket = p2_q.bucket;
    p2_job.flow_id.way = p2_q.way;
    p2_job.flow_id.gen = werr_rec.body.gen;
  end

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
    if (!i_rst_n) begin
      h_alloc_r <= '0;
    end else begin
      h_alloc_r <= {h_alloc_r[0], d_alloc};
    end
  end

  always_ff @(posedge i_clk) begin
    h_live_r <= {h_live_r[0], alloc_live};
    h_bucket_r <= {h_bucket_r[0], p2_q.bucket};
    h_way_r <= {h_way_r[0], alloc_way};
    h1_key_r <= p2_q.desc.key;
    h1_idx_r <= d_alloc ? alloc_idx : decide_idx;
    h2_key_r <= h1_key_r;
    h2_idx_r <= h1_idx_r;
  end

  // Stage 3: dispatch a join, a cache hit or an untracked descriptor

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_r <= 1'b0;
    end else begin
      p3_r <= d_join || d_untracked || (d_alloc && alloc_live);
    end
  end

  always_ff @(posedge i_clk) begin
    p3_disp_r.desc <= p2_q.desc;
    p3_disp_r.ecell <= d_join ? decide_idx[CELL_W-1:0] : alloc_idx[CELL_W-1:0];
    p3_disp_r.load <= d_join ? LOAD_JOIN : (d_untracked ? LOAD_UNTRACKED : LOAD_RECORD);
    p3_disp_r.flow_id <= p2_hit_loc;
    p3_disp_r.rec <= '0;
    p3_engine_r <= d_join ? decide_idx[IDX_W-1:CELL_W] : best_engine;
    p3_from_cache_r <= d_alloc && cache_hit;
    p3_from_hold_r <= d_alloc && !cache_hit && hold_hit;
    p3_hold_rec_r <= hold_rec;
  end

  dispatch_t p3_disp;
  always_comb begin
    p3_disp = p3_disp_r;
    if (p3_from_cache_r) begin
      p3_disp.rec = take_rec;
    end else if (p3_from_hold_r) begin
      p3_disp.rec = p3_hold_rec_r;
    end
  end

  // Requests to the flow table

  logic d1_fq_push;
  logic d1_fq_acc;
  ftab_req_t d1_fq_req;

  // A write frees its credit when answered, or when its failure leaves the lookup stages
  logic wr_done;
  logic wb_done;
  logic [$clog2(WB_CREDITS+1)-1:0] wr_out;
  assign wr_done = werr_pop || wb_done;


  mly_ctxm_treq #(
      .DEPTH     (FQ_DEPTH),
      .WB_DEPTH  (WB_DEPTH),
      .WR_CREDITS(WB_CREDITS)
  ) u_treq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_p2_push    (p2_fq_push),
      .i_p2_req     (p2_fq_req),
      .i_evict_valid(evict_valid),
      .i_evict_rec  (evict_rec),
      .i_evict_loc  (evict_loc),
      .i_hold_take  (d_alloc && !cache_hit && hold_hit),
      .o_hold_next  (hold_next),
      .o_hold_valid (hold_valid),
      .o_hold_rec   (hold_rec),
      .o_hold_id    (hold_id),
      .i_wr_done    (wr_done),
      .o_wr_out     (wr_out),
      .i_drain_push (d1_fq_push),
      .i_drain_req  (d1_fq_req),
      .o_drain_acc  (d1_fq_acc),
      .o_req_valid  (o_ftab_req_valid),
      .i_req_ready  (i_ftab_req_ready),
      .o_req        (o_ftab_req),
      .o_count      (fq_count),
      .o_wb_valid   (o_ftab_wb_valid),
      .i_wb_ready   (i_ftab_wb_ready),
      .o_wb         (o_ftab_wb)
  );

  // Responses of the flow table and release jobs

  logic op_werr;
  logic [$clog2(WB_CREDITS+1)-1:0] werr_count;
  full_op_t full_head;
  werr_op_t werr_op_head;
  logic job_any;
  job_t job_head;
  logic rel_job_ready;
  logic d1_job_push;
  job_t d1_job;
  logic d1_job_ready;

  // Operation for the lookup stages
  always_comb begin
    op_head = '0;
    if (op_werr) begin
      op_head.lop = LOP_WERR;
      op_head.tag = IDX_W'(werr_op_head.idx);
      op_head.bucket = werr_op_head.bucket;
      op_head.way = werr_op_head.way;
    end else begin
      op_head.lop = LOP_FULL;
      op_head.tag = IDX_W'(full_head.idx);
      op_head.bucket = full_head.bucket;
      op_head.victim_order = full_head.victim_order;
      op_head.way_valid = full_head.way_valid;
    end
    op_head.set = SET_W'(op_head.bucket);
  end

  mly_ctxm_rsp #(
      .DEPTH   (JOB_DEPTH),
      .OP_DEPTH(WB_CREDITS),
      .ENTRIES (ENTRIES)
  ) u_rsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rsp_valid  (i_ftab_rsp_valid),
      .o_rsp_ready  (o_ftab_rsp_ready),
      .i_rsp        (i_ftab_rsp),
      .i_wb_rsp_valid(i_ftab_wb_rsp_valid),
      .o_wb_rsp_ready(o_ftab_wb_rsp_ready),
      .i_wb_rsp     (i_ftab_wb_rsp),
      .o_wb_done    (wb_done),
      .o_op_valid   (op_valid),
      .o_op_werr    (op_werr),
      .o_full_op    (full_head),
      .o_werr_op    (werr_op_head),
      .i_op_pop     (op_pop),
      .i_werr_pop   (werr_pop),
      .o_werr_rec   (werr_rec),
      .o_werr_count (werr_count),
      .i_p2_push    (p2_job_push),
      .i_p2_job     (p2_job),
      .o_p2_count   (p2_job_count),
      .i_drain_push (d1_job_push),
      .i_drain_job  (d1_job),
      .o_drain_ready(d1_job_ready),
      .o_job_valid  (job_any),
      .i_job_ready  (rel_job_ready),
      .o_job        (job_head),
      .o_rd_err     (),
      .o_wr_err     ()
  );

  logic rel_disp_valid;
  logic [ENGINE_W-1:0] rel_disp_engine;
  dispatch_t rel_disp;
  logic rel_disp_ok;
  logic rel_free_valid;
  ps_free_t rel_free;
  logic rel_free_ok;
  logic rel_cell_ok;
  logic parked_drop;
  logic insert_fail;

  mly_ctxm_rel #(
      .ENTRIES(ENTRIES),
      .SLOTS  (SLOTS)
  ) u_rel (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (job_any),
      .o_job_ready     (rel_job_ready),
      .i_job_mode      (job_head.mode),
      .i_job_idx       (IDX_W'(job_head.idx)),
      .i_job_fill      (job_head.fill),
      .i_job_rec       (job_head.rec),
      .i_job_flow_id   (job_head.flow_id),
      .i_job_engine    (best_engine),
      .i_park_same     (park_valid && (park_idx == rel_idx)),
      .o_ift_idx       (rel_idx),
      .i_ift_count     (ift_rel_count),
      .i_ift_head      (ift_rel_head),
      .o_fill_valid    (fill_valid),
      .o_fill_loc_valid(fill_loc_valid),
      .o_fill_way      (fill_way),
      .o_rel_valid     (rel_valid),
      .o_rel_tracked   (rel_tracked),
      .o_tm_slot       (),
      .i_tm_desc       (tm_rel_desc),
      .i_loc_ok        (!(alloc_valid && alloc_live)),
      .o_loc_we        (rel_loc_we),
      .o_loc_idx       (rel_loc_idx),
      .o_loc           (rel_loc),
      .o_disp_valid    (rel_disp_valid),
      .o_disp_engine   (rel_disp_engine),
      .o_disp          (rel_disp),
      .i_disp_ok       (rel_disp_ok),
      .o_free_valid    (rel_free_valid),
      .o_free          (rel_free),
      .i_free_ok       (rel_free_ok),
      .o_cell_valid    (rel_cell_valid),
      .o_cell_idx      (rel_cell_idx),
      .i_cell_ok       (rel_cell_ok),
      .o_parked_drop   (parked_drop),
      .o_insert_fail   (insert_fail),
      .o_job_active    (rel_active),
      .o_r1_active     (rel_r1_active),
      .o_r1_idx        (rel_r1_idx)
  );

  // Dispatch queues, one per engine; stage 3 goes first

  logic [NUM_ENGINES-1:0] disp_push;
  logic [NUM_ENGINES-1:0] disp_fifo_ready;
  dispatch_t [NUM_ENGINES-1:0] disp_in;

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      disp_push[e] = 1'b0;
      disp_in[e]   = rel_disp;
      if (p3_r && (32'(p3_engine_r) == e)) begin
        disp_push[e] = 1'b1;
        disp_in[e]   = p3_disp;
      end else if (rel_disp_valid && (32'(rel_disp_engine) == e) && disp_fifo_ready[e]) begin
        disp_push[e] = 1'b1;
      end
    end
  end

  assign rel_disp_ok = rel_disp_valid && disp_fifo_ready[rel_disp_engine]
      && !(p3_r && (p3_engine_r == rel_disp_engine));

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_disp
    mly_fifo #(
        .WIDTH($bits(dispatch_t)),
        .DEPTH(DISP_DEPTH)
    ) u_disp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(disp_push[e]),
        .o_ready(disp_fifo_ready[e]),
        .i_data (disp_in[e]),
        .o_valid(o_disp_valid[e]),
        .i_ready(i_disp_ready[e]),
        .o_data (o_disp[e]),
        .o_count(disp_count[e])
    );
  end

  // Retires, one per cycle

  logic [NUM_ENGINES-1:0] ret_grant;
  logic [ENGINE_W-1:0] ret_engine;
  logic ret_any;
  logic ret_accept;
  retire_t ret_q;
  logic drain_ready;
  logic free_fifo_ready;
  logic ret_free_push;

  mly_rr_arb #(
      .N(NUM_ENGINES)
  ) u_ret_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_ret_valid),
      .i_advance(ret_accept),
      .o_grant  (ret_grant),
      .o_index  (ret_engine),
      .o_valid  (ret_any)
  );

  assign ret_q = i_ret[ret_engine];
  assign ret_accept = ret_any && drain_ready && free_fifo_ready;
  assign o_ret_ready = ret_grant & {NUM_ENGINES{drain_ready && free_fifo_ready}};
  assign ret_valid = ret_accept && !ret_q.untracked;
  assign ret_idx = {ret_engine, ret_q.ecell[CELL_W-1:0]};
  assign ret_free_push = ret_accept && ret_q.free_frame;

  // Frames to free
  logic free_push;
  ps_free_t free_in;

  assign rel_free_ok = !ret_free_push && free_fifo_ready;
  assign free_push = ret_free_push || (rel_free_valid && rel_free_ok);
  assign free_in = ret_free_push ? ret_q.store_cell : rel_free;

  mly_fifo #(
      .WIDTH($bits(ps_free_t)),
      .DEPTH(4)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_fifo_ready),
      .i_data (free_in),
      .o_valid(o_ps_free_valid),
      .i_ready(i_ps_free_ready),
      .o_data (o_ps_free),
      .o_count()
  );

  // Drains
  drain_rec_t drain_rec;
  logic [2:0] busy_valid;
  logic [2:0][SET_W-1:0] busy_set;
  logic [IFT_W-1:0] d1_idx_w;
  logic [IFT_W-1:0] drn_idx_w;
  logic [IFT_W-1:0] drain_slot;
  assign drain_rec.end_flow = ret_q.end_flow;
  assign drain_rec.rec = ret_q.rec;
  assign busy_valid = {adm_valid, p1_r, p2_r};
  assign busy_set = {adm.set, p1_q.set, p2_q.set};
  assign d1_idx = IDX_W'(d1_idx_w);
  assign drn_idx = IDX_W'(drn_idx_w);
  assign o_drain_slot = drain_slot;

  mly_ctxm_drain #(
      .SET_W  (SET_W),
      .ENTRIES(ENTRIES)
  ) u_drain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (ret_last),
      .o_ready      (drain_ready),
      .i_idx        (IFT_W'(ret_idx)),
      .i_rec        (drain_rec),
      .o_reasm_valid(o_drain_valid),
      .i_reasm_ready(i_drain_ready),
      .o_reasm_slot (drain_slot),
      .i_done_valid (i_drain_done_valid),
      .o_done_ready (o_drain_done_ready),
      .i_done_slot  (IFT_W'(i_drain_done_slot)),
      .i_done_lost  (i_drain_done_lost),
      .o_loc_re     (loc_re),
      .o_loc_raddr  (loc_raddr),
      .i_loc        (loc_rd),
      .o_idx        (d1_idx_w),
      .i_count      (d1_count),
      .i_home       (ift_home),
      .i_busy_valid (busy_valid),
      .i_busy_set   (busy_set),
      .i_fill_block (fill_set_full && (take_valid || hold_next)),
      .o_fq_push    (d1_fq_push),
      .o_fq_req     (d1_fq_req),
      .i_fq_acc     (d1_fq_acc),
      .o_job_push   (d1_job_push),
      .o_job        (d1_job),
      .i_job_ready  (d1_job_ready),
      .o_fill_valid (c_fill_valid),
      .o_fill_set   (d1_set),
      .o_fill_loc   (d1_loc),
      .o_fill_rec   (d1_rec),
      .o_drn_valid  (drn_valid),
      .o_drn_idx    (drn_idx_w),
      .o_drn_state  (drn_state),
      .o_free       (d1_free),
      .o_hold_adm   (hold_adm)
  );

  assign rel_cell_ok = !d1_free;

  // Counters. Memory errors are counted by mly_ftab and untracked packets by the engine that
  // receives them, so they are not counted here.
  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[CNT_TAB_INSERT_FAIL] = insert_fail;
    o_cnt_inc[CNT_PARKED_DROP] = parked_drop;
  end

`ifndef SYNTHESIS
  // Reserved room is never overrun
  a_full_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ftab_rsp_valid && (i_ftab_rsp.status == FST_FULL) |-> o_ftab_rsp_ready);

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_disp_sva
    a_disp_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_push[e] |-> disp_fifo_ready[e]);
    a_disp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[e] && !i_disp_ready[e] |=> o_disp_valid[e] && $stable(
        o_disp[e]
    ));
  end

  // A record leaves the cache only toward an engine that has no copy of it
  a_take_new_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_valid |-> alloc_valid);
  // A flow holds at most one entry, so its context sits in at most one engine. Entries may share
  // a signature, so the check is on the full key.
  logic alloc_dup;
  always_comb begin
    alloc_dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if ((u_ift.state_r[i] != IFT_FREE) && (u_key.mem[i] == p2_q.desc.key)) begin
        alloc_dup = 1'b1;
      end
    end
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> !alloc_dup);
  // Every failed write-back still holds its credit, so the queue of failures never overflows
  a_werr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(werr_count) <= 32'(wr_out));
  a_retry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_push |-> !(retry_valid && p2_q.replay));
  a_decide_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {d_join, d_park && !d_alloc, d_alloc, d_untracked}
  ));
`endif

endmodule
