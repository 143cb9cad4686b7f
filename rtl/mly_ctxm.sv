// Context manager. The lookup stages (mly_ctxm_lk) match each descriptor against the in-flight
// table and the context cache and join, park or dispatch it; the releaser walks parked lists when
// mly_ftab answers; retires drain entries back into the cache once mly_reasm has written its state
// back. This level connects them to the flow table's two channels, the engines and mly_reasm.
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

    output logic               o_init_done,
    output logic     [IDX_W:0] o_ift_used,
    output cnt_inc_t           o_cnt_inc
);

  localparam int unsigned DISP_DEPTH = 12;
  localparam int unsigned FQ_DEPTH = 16;
  localparam int unsigned WB_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned RETRY_DEPTH = 8;

  logic init_done;
  logic rel_loc_we;
  logic [IDX_W-1:0] rel_loc_idx;
  flow_id_t rel_loc;
  kdesc_t tm_rel_desc;

  // Decision and drain signals used across sections
  logic rel_active;
  logic rel_ending;
  rel_mode_e rel_cont_mode;
  flow_rec_t rel_cont_rec;
  flow_id_t rel_cont_flow_id;
  logic rel_r1_active;
  logic [IDX_W-1:0] rel_r1_idx;
  logic [IDX_W-1:0] d1_idx;
  logic [SET_W-1:0] d1_set;
  loc_t d1_loc;
  flow_rec_t d1_rec;
  logic d1_parked;

  // Stage 7, dispatch of a stage 4 decision
  logic p7_r;
  logic [ENGINE_W-1:0] p7_engine_r;
  dispatch_t p7_disp;

  // Free cells per engine
  logic rel_cell_valid;
  logic [IDX_W-1:0] rel_cell_idx;
  logic [ENGINE_W-1:0] best_engine;
  logic d1_free;


  // Lookup stages, table requests and answers
  logic op_valid;
  logic op_pop;
  logic op_werr;
  full_op_t full_head;
  werr_op_t werr_op_head;
  logic [NUM_ENGINES-1:0][$clog2(DISP_DEPTH+1)-1:0] disp_count;
  logic [$clog2(FQ_DEPTH+1)-1:0] fq_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] p4_job_count;
  logic hold_adm;
  logic hold_set_valid;
  logic tag_valid;
  logic search_valid;
  sig_t search_sig;
  bucket_t search_bucket;
  logic [SET_W-1:0] tag_set;
  flow_key_t p4_key;
  logic [3:0] busy_valid;
  logic [3:0][SET_W-1:0] busy_set;
  logic [IDX_W-1:0] decide_idx;
  sig_t alloc_sig;
  bucket_t alloc_bucket;
  logic [WAY_W-1:0] alloc_home;
  flow_id_t alloc_loc;
  logic hold_take;
  logic [SET_W-1:0] take_set;
  logic p4_fq_push;
  ftab_req_t p4_fq_req;
  logic p4_busy;
  logic p4_job_push;
  job_t p4_job;
  flow_rec_t werr_rec;
  logic werr_pop;
  logic hold_valid;
  logic [1:0] evict_pending;
  logic evict_room;
  flow_rec_t hold_rec;
  flow_id_t hold_id;

  // Submodules

  logic [ENTRIES-1:0] search_mask;
  logic ift_match_any;
  logic [IDX_W-1:0] ift_match_idx;
  logic [TAB_WAYS-1:0] ift_bucket_way_live;
  logic [ENTRIES-1:0] ift_bucket_loading;
  ift_state_e ift_rd_state;
  logic rel_load;
  logic rel_load_valid;
  logic [IDX_W-1:0] rel_load_idx;
  logic [IDX_W-1:0] rel_idx;
  logic p3_valid;
  logic [IDX_W-1:0] p3_idx;
  logic [SLOT_W-1:0] ift_rel_head;
  logic [CNT_W-1:0] ift_rel_count;
  logic [SLOT_W-1:0] ift_park_tail;
  logic [CNT_W-1:0] ift_park_count;

  logic claim;
  logic alloc_valid;
  logic [IDX_W-1:0] alloc_idx;
  logic alloc_live;
  logic [WAY_W-1:0] alloc_way;
  logic join_valid;
  logic [IDX_W-1:0] join_idx;
  logic victim_ref;
  logic [IDX_W-1:0] victim_idx;
  logic park_valid;
  logic [IDX_W-1:0] park_idx;
  logic park_walked;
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
  logic [IDX_W-1:0] ret_last_idx;
  logic ift_init_done;
  logic drn_valid;
  logic [IDX_W-1:0] drn_idx;
  ift_state_e drn_state;

  mly_ctxm_ift #(
      .ENTRIES(ENTRIES),
      .SLOTS  (SLOTS)
  ) u_ift (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_search_valid   (search_valid),
      .i_search_sig     (search_sig),
      .i_search_bucket  (search_bucket),
      .i_search_mask    (search_mask),
      .o_match_any      (ift_match_any),
      .o_match_idx      (ift_match_idx),
      .o_bucket_way_live(ift_bucket_way_live),
      .o_bucket_loading (ift_bucket_loading),
      .i_rd_idx         (decide_idx),
      .o_rd_state       (ift_rd_state),
      .i_rel_load       (rel_load),
      .i_rel_load_valid (rel_load_valid),
      .i_rel_load_idx   (rel_load_idx),
      .i_rel_idx        (rel_idx),
      .o_rel_head       (ift_rel_head),
      .o_rel_count      (ift_rel_count),
      .i_claim          (claim),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_idx      (alloc_idx),
      .i_alloc_sig      (alloc_sig),
      .i_alloc_bucket   (alloc_bucket),
      .i_alloc_live     (alloc_live),
      .i_alloc_way      (alloc_way),
      .i_drn_rd_idx     (d1_idx),
      .o_drn_parked     (d1_parked),
      .i_join_valid     (join_valid),
      .i_join_idx       (join_idx),
      .i_victim_valid   (victim_ref),
      .i_victim_idx     (victim_idx),
      .i_p3_valid       (p3_valid),
      .i_p3_idx         (p3_idx),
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
      .o_ret_last_idx   (ret_last_idx),
      .i_drn_valid      (drn_valid),
      .i_drn_idx        (drn_idx),
      .i_drn_state      (drn_state),
      .o_init_done      (ift_init_done),
      .o_used           (o_ift_used)
  );


  logic [CACHE_WAYS-1:0] c_p4_hit;
  logic [CACHE_WAYS-1:0] c_p4_valid;
  loc_t [CACHE_WAYS-1:0] c_p4_loc;
  logic take_valid;
  logic [$clog2(CACHE_WAYS)-1:0] take_way;
  flow_rec_t take_rec;
  logic c_fill_valid;
  logic evict_valid;
  flow_rec_t evict_rec;
  loc_t evict_loc;
  logic fill_set_full;
  logic fill_next_load;
  logic [SET_W-1:0] fill_next_set;
  logic fill_hold;

  mly_ctxm_cache #(
      .SETS(SETS),
      .WAYS(CACHE_WAYS)
  ) u_cache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lk_valid      (tag_valid),
      .i_lk_set        (tag_set),
      .i_p1_key        (p4_key),
      .o_p1_hit        (c_p4_hit),
      .o_p1_valid      (c_p4_valid),
      .o_p1_loc        (c_p4_loc),
      .i_take_maybe    (p4_busy),
      .i_take_valid    (take_valid),
      .i_take_set      (take_set),
      .i_take_way      (take_way),
      .o_take_rec      (take_rec),
      .i_fill_next_load(fill_next_load),
      .i_fill_next_set (fill_next_set),
      .o_fill_hold     (fill_hold),
      .i_fill_valid    (c_fill_valid),
      .i_fill_set      (d1_set),
      .i_fill_key      (d1_rec.body.key),
      .i_fill_loc      (d1_loc),
      .i_fill_rec      (d1_rec),
      .o_fill_evicts   (fill_set_full),
      .o_evict_valid   (evict_valid),
      .o_evict_rec     (evict_rec),
      .o_evict_loc     (evict_loc),
      .o_evict_pending (evict_pending),
      .i_walk_valid    (i_age_valid),
      .o_walk_ready    (o_age_ready),
      .i_walk_set      (i_age_set),
      .i_walk_way      (i_age_way),
      .o_walk_rvalid   (o_age_rsp_valid),
      .o_walk_live     (o_age_rsp_live),
      .o_walk_id       (o_age_rsp_id),
      .o_walk_rec      (o_age_rsp_rec)
  );




  // Lookup stages

  assign o_init_done = init_done;

  mly_ctxm_lk #(
      .CELLS      (CELLS),
      .SLOTS      (SLOTS),
      .SETS       (SETS),
      .SIG_KEEP   (SIG_KEEP),
      .DISP_DEPTH (DISP_DEPTH),
      .FQ_DEPTH   (FQ_DEPTH),
      .JOB_DEPTH  (JOB_DEPTH),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_lk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_table_log2    (i_cfg.table_log2),
      .i_time_shift    (i_cfg.time_shift),
      .i_ift_ready     (ift_init_done),
      .o_init_done     (init_done),
      .i_hold_adm      (hold_adm),
      .i_hold_set_valid(hold_set_valid),
      .i_hold_set      (d1_set),
      .i_desc_valid    (i_desc_valid),
      .o_desc_ready    (o_desc_ready),
      .i_desc          (i_desc),
      .i_disp_count    (disp_count),
      .i_fq_count      (fq_count),
      .i_job_count     (p4_job_count),
      .i_op_valid      (op_valid),
      .i_op_werr       (op_werr),
      .i_full_op       (full_head),
      .i_werr_op       (werr_op_head),
      .o_op_pop        (op_pop),
      .i_werr_rec      (werr_rec),
      .o_tag_valid     (tag_valid),
      .o_tag_set       (tag_set),
      .o_search_valid  (search_valid),
      .o_search_sig    (search_sig),
      .o_search_bucket (search_bucket),
      .o_search_mask   (search_mask),
      .i_ift_match_any (ift_match_any),
      .i_ift_match_idx (ift_match_idx),
      .i_ift_way_live  (ift_bucket_way_live),
      .i_ift_loading   (ift_bucket_loading),
      .o_p4_key        (p4_key),
      .o_p3_valid      (p3_valid),
      .o_p3_idx        (p3_idx),
      .i_cache_hit     (c_p4_hit),
      .i_cache_valid   (c_p4_valid),
      .i_cache_loc     (c_p4_loc),
      .o_busy_valid    (busy_valid),
      .o_busy_set      (busy_set),
      .o_decide_idx    (decide_idx),
      .i_ift_state     (ift_rd_state),
      .i_hold_valid    (hold_valid),
      .i_hold_rec      (hold_rec),
      .i_hold_id       (hold_id),
      .o_hold_take     (hold_take),
      .o_take_valid    (take_valid),
      .o_take_set      (take_set),
      .o_take_way      (take_way),
      .i_take_rec      (take_rec),
      .o_best_engine   (best_engine),
      .i_free_a        (d1_free),
      .i_free_a_idx    (d1_idx),
      .i_free_b        (rel_cell_valid),
      .i_free_b_idx    (rel_cell_idx),
      .i_park_count    (ift_park_count),
      .i_park_tail     (ift_park_tail),
      .o_park_slot     (park_slot),
      .i_rel_valid     (rel_valid),
      .i_rel_peek      (victim_ref),
      .i_rel_slot      (ift_rel_head),
      .o_rel_next      (tm_next),
      .o_rel_desc      (tm_rel_desc),
      .i_rel_active    (rel_active),
      .i_rel_idx       (rel_idx),
      .i_rel_ending    (rel_ending),
      .i_cont_mode     (rel_cont_mode),
      .i_cont_rec      (rel_cont_rec),
      .i_cont_flow_id  (rel_cont_flow_id),
      .i_r1_active     (rel_r1_active),
      .i_r1_idx        (rel_r1_idx),
      .o_claim         (claim),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_idx     (alloc_idx),
      .o_alloc_sig     (alloc_sig),
      .o_alloc_bucket  (alloc_bucket),
      .o_alloc_live    (alloc_live),
      .o_alloc_way     (alloc_way),
      .o_alloc_home    (alloc_home),
      .o_alloc_loc     (alloc_loc),
      .o_join_valid    (join_valid),
      .o_join_idx      (join_idx),
      .o_park_valid    (park_valid),
      .o_park_idx      (park_idx),
      .o_park_walked   (park_walked),
      .o_werr_pop      (werr_pop),
      .o_fq_push       (p4_fq_push),
      .o_fq_req        (p4_fq_req),
      .o_p4_busy       (p4_busy),
      .o_job_push      (p4_job_push),
      .o_job           (p4_job),
      .o_p7_valid      (p7_r),
      .o_p7_engine     (p7_engine_r),
      .o_p7_disp       (p7_disp)
  );

  // Flow-table channels and release jobs
  logic d1_fq_push;
  logic d1_fq_acc;
  ftab_req_t d1_fq_req;
  logic job_any;
  job_t job_head;
  logic rel_job_ready;
  logic d1_job_push;
  job_t d1_job;
  logic d1_job_ready;

  mly_ctxm_tab #(
      .ENTRIES   (ENTRIES),
      .FQ_DEPTH  (FQ_DEPTH),
      .WB_DEPTH  (WB_DEPTH),
      .JOB_DEPTH (JOB_DEPTH),
      .WB_CREDITS(WB_CREDITS)
  ) u_tab (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_p4_req_push    (p4_fq_push),
      .i_p4_req         (p4_fq_req),
      .i_p4_busy        (p4_busy),
      .o_req_count      (fq_count),
      .i_p4_job_push    (p4_job_push),
      .i_p4_job         (p4_job),
      .o_p4_job_count   (p4_job_count),
      .o_op_valid       (op_valid),
      .o_op_werr        (op_werr),
      .o_full_op        (full_head),
      .o_werr_op        (werr_op_head),
      .i_op_pop         (op_pop),
      .i_werr_pop       (werr_pop),
      .o_werr_rec       (werr_rec),
      .i_evict_valid    (evict_valid),
      .i_evict_rec      (evict_rec),
      .i_evict_loc      (evict_loc),
      .i_hold_take      (hold_take),
      .i_evict_pending  (evict_pending),
      .o_evict_room     (evict_room),
      .o_hold_valid     (hold_valid),
      .o_hold_rec       (hold_rec),
      .o_hold_id        (hold_id),
      .i_drain_req_push (d1_fq_push),
      .i_drain_req      (d1_fq_req),
      .o_drain_req_acc  (d1_fq_acc),
      .i_drain_job_push (d1_job_push),
      .i_drain_job      (d1_job),
      .o_drain_job_ready(d1_job_ready),
      .o_job_valid      (job_any),
      .i_job_ready      (rel_job_ready),
      .o_job            (job_head),
      .o_req_valid      (o_ftab_req_valid),
      .i_req_ready      (i_ftab_req_ready),
      .o_req            (o_ftab_req),
      .i_rsp_valid      (i_ftab_rsp_valid),
      .o_rsp_ready      (o_ftab_rsp_ready),
      .i_rsp            (i_ftab_rsp),
      .o_wb_valid       (o_ftab_wb_valid),
      .i_wb_ready       (i_ftab_wb_ready),
      .o_wb             (o_ftab_wb),
      .i_wb_rsp_valid   (i_ftab_wb_rsp_valid),
      .o_wb_rsp_ready   (o_ftab_wb_rsp_ready),
      .i_wb_rsp         (i_ftab_wb_rsp)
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
      .i_park_same     (park_walked),
      .o_ift_load      (rel_load),
      .o_ift_load_valid(rel_load_valid),
      .o_ift_load_idx  (rel_load_idx),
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
      .o_victim_ref    (victim_ref),
      .o_victim_idx    (victim_idx),
      .o_job_active    (rel_active),
      .o_job_ending    (rel_ending),
      .o_cont_mode     (rel_cont_mode),
      .o_cont_rec      (rel_cont_rec),
      .o_cont_flow_id  (rel_cont_flow_id),
      .o_r1_active     (rel_r1_active),
      .o_r1_idx        (rel_r1_idx)
  );

  // Dispatch queues, retires and frames
  logic drain_ready;
  logic ret_end_flow;
  flow_rec_t ret_rec;

  mly_ctxm_ret #(
      .CELLS     (CELLS),
      .DISP_DEPTH(DISP_DEPTH)
  ) u_ret (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_p7_valid      (p7_r),
      .i_p7_engine     (p7_engine_r),
      .i_p7_disp       (p7_disp),
      .i_rel_valid     (rel_disp_valid),
      .i_rel_engine    (rel_disp_engine),
      .i_rel_disp      (rel_disp),
      .o_rel_ok        (rel_disp_ok),
      .o_disp_count    (disp_count),
      .o_disp_valid    (o_disp_valid),
      .i_disp_ready    (i_disp_ready),
      .o_disp          (o_disp),
      .i_ret_valid     (i_ret_valid),
      .o_ret_ready     (o_ret_ready),
      .i_ret           (i_ret),
      .i_drain_ready   (drain_ready),
      .o_ret_valid     (ret_valid),
      .o_ret_idx       (ret_idx),
      .o_ret_end_flow  (ret_end_flow),
      .o_ret_rec       (ret_rec),
      .i_rel_free_valid(rel_free_valid),
      .i_rel_free      (rel_free),
      .o_rel_free_ok   (rel_free_ok),
      .o_ps_free_valid (o_ps_free_valid),
      .i_ps_free_ready (i_ps_free_ready),
      .o_ps_free       (o_ps_free)
  );

  // Drains
  drain_rec_t drain_rec;
  logic [IFT_W-1:0] d1_idx_w;
  logic [IFT_W-1:0] drn_idx_w;
  logic [IFT_W-1:0] drain_slot;
  assign drain_rec.end_flow = ret_end_flow;
  assign drain_rec.rec = ret_rec;
  assign d1_idx = IDX_W'(d1_idx_w);
  assign drn_idx = IDX_W'(drn_idx_w);
  assign o_drain_slot = drain_slot;

  mly_ctxm_drain #(
      .SET_W  (SET_W),
      .ENTRIES(ENTRIES)
  ) u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rec_valid     (ret_valid),
      .i_rec_idx       (IFT_W'(ret_idx)),
      .i_valid         (ret_last),
      .o_ready         (drain_ready),
      .i_idx           (IFT_W'(ret_last_idx)),
      .i_rec           (drain_rec),
      .o_reasm_valid   (o_drain_valid),
      .i_reasm_ready   (i_drain_ready),
      .o_reasm_slot    (drain_slot),
      .i_done_valid    (i_drain_done_valid),
      .o_done_ready    (o_drain_done_ready),
      .i_done_slot     (IFT_W'(i_drain_done_slot)),
      .i_done_lost     (i_drain_done_lost),
      .i_alloc_we      (alloc_valid && alloc_live),
      .i_alloc_idx     (IFT_W'(alloc_idx)),
      .i_alloc_loc     (alloc_loc),
      .i_rel_we        (rel_loc_we),
      .i_rel_idx       (IFT_W'(rel_loc_idx)),
      .i_rel_loc       (rel_loc),
      .i_home_we       (alloc_valid),
      .i_home_idx      (IFT_W'(alloc_idx)),
      .i_home          (alloc_home),
      .o_idx           (d1_idx_w),
      .i_parked        (d1_parked),
      .i_busy_valid    (busy_valid),
      .i_busy_set      (busy_set),
      .i_fill_hold     (fill_hold),
      .i_fill_block    (fill_set_full && !evict_room),
      .o_next_load     (fill_next_load),
      .o_next_set      (fill_next_set),
      .o_fq_push       (d1_fq_push),
      .o_fq_req        (d1_fq_req),
      .i_fq_acc        (d1_fq_acc),
      .o_job_push      (d1_job_push),
      .o_job           (d1_job),
      .i_job_ready     (d1_job_ready),
      .o_fill_valid    (c_fill_valid),
      .o_fill_set      (d1_set),
      .o_fill_loc      (d1_loc),
      .o_fill_rec      (d1_rec),
      .o_drn_valid     (drn_valid),
      .o_drn_idx       (drn_idx_w),
      .o_drn_state     (drn_state),
      .o_free          (d1_free),
      .o_hold_adm      (hold_adm),
      .o_hold_set_valid(hold_set_valid)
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

  // A flow holds at most one entry, so its context sits in at most one engine. Entries may share
  // a signature, so the check is on the full key.
  logic alloc_dup;
  always_comb begin
    alloc_dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if ((u_ift.state_r[i] != IFT_FREE) && (u_lk.u_key.mem[i][KEY_W-1:0] == u_lk.p4_q.desc.key)) begin
        alloc_dup = 1'b1;
      end
    end
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_valid |-> !alloc_dup);
  // A descriptor in the releaser's dispatch stage holds a reference, so its entry cannot drain
  a_no_drain_under_r1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_last |-> !(rel_r1_active && (rel_r1_idx == ret_last_idx)));
`endif

endmodule
