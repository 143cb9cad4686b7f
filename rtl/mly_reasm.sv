// Out-of-order path shared by the four engines. Each item reads the rows of its flow's slot, one
// slot per in-flight entry, is decided over four stages and returns its records, summary, hand-back
// and retire on the owning engine's channel. Buffered bytes are copied into 256-byte blocks of
// segment memory, and the ranges and index of a flow are loaded into its slot from its reassembly
// record on the first item that needs them and written back to it when the flow drains.
module mly_reasm
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the hole timeout, the time shift and the flow quota are used here
    input  cfg_t                       i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_ENGINES-1:0] i_rseg_valid,
    output logic     [NUM_ENGINES-1:0] o_rseg_ready,
    input  rseg_t    [NUM_ENGINES-1:0] i_rseg,
    output logic     [NUM_ENGINES-1:0] o_rret_valid,
    input  logic     [NUM_ENGINES-1:0] i_rret_ready,
    output rret_t    [NUM_ENGINES-1:0] o_rret,
    input  logic                       i_drain_valid,
    output logic                       o_drain_ready,
    input  logic     [     SLOT_W-1:0] i_drain_slot,
    output logic                       o_drain_done_valid,
    input  logic                       i_drain_done_ready,
    output logic     [     SLOT_W-1:0] o_drain_done_slot,
    output logic                       o_drain_done_lost,
    output logic                       o_rq_valid,
    input  logic                       i_rq_ready,
    output sb_req_t                    o_rq,
    input  logic                       i_rs_valid,
    input  sb_rsp_t                    i_rs,
    output logic                       o_evt_valid,
    input  logic                       i_evt_ready,
    output event_t                     o_evt,
    output cnt_inc_t                   o_cnt_inc,
    // What waiting and parked items hold of the block
    output logic                       o_share_full,
    output logic     [            8:0] o_held_entries,
    output logic     [           10:0] o_held_cells
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  // The units that take one job per item have room for the five items in flight
  localparam int unsigned ALLOC_DEPTH = 5;
  localparam int unsigned COPY_DEPTH = 8;
  localparam int unsigned META_DEPTH = 5;
  localparam int unsigned COPY_WRITES = 16;
  localparam int unsigned CMP_DEPTH = 8;
  localparam int unsigned LOAD_DEPTH = 5;
  localparam int unsigned WB_WAITS = 4;
  // Every parked frame holds at least one of the default share's 256 cells. The rest covers the
  // items in the engine queues when the share fills and commands, which hold no cell.
  localparam int unsigned PARK_DEPTH = 256 + 64;

  // Pipeline registers, from the read stage (0) to the last. The later stages read only some
  // fields of the item.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0] valid_r;
  ritem_t [STAGES:0] item_r;
  logic [STAGES:0][STATE_ADDR_W-1:0] addr_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2 inputs
  logic s2_known_r;
  logic [31:0] s2_rcv_r;
  logic [OFFSET_W-1:0] s2_off_r;
  logic [5:0] s2_processed_r;
  logic s2_untracked_r;
  logic [31:0] s2_rel_r;
  logic [31:0] s2_ack_rel_r;
  logic s2_buffered_r;
  logic s2_other_r;
  logic s2_load_r;
  logic [STAGES:0] fill_pass_r;

  // Stage 3 and 4 inputs, registered in mly_reasm_decide
  logic s4_untracked_r;
  logic s4_load_r;
  logic [RTIME_W-1:0] s4_time_r;
  logic s4_known_r;
  logic [31:0] s4_rcv_r;
  logic [OFFSET_W-1:0] s4_off_r;
  logic [5:0] s4_processed_r;
  logic s4_buffered_r;
  logic [RANGE_W-1:0] s4_old_count_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s4_start_rel_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s4_stop_rel_r;
  logic [REL_W-1:0] s4_piece_start_r;
  logic [REL_W-1:0] s4_piece_stop_r;
  logic [FLEN_W-1:0] s4_piece_skip_r;
  rout_t [OUTS-1:0] s4_outs_r;
  hrange_t [MAX_RANGES-1:0] s4_ranges_r;
  logic [RANGE_W-1:0] s4_count_r;
  logic [REL_W-1:0] s4_advance_r;
  logic s4_fin_r;
  logic s4_commit_r;
  logic s4_job_r;
  logic s4_refused_r;
  logic s4_new_bytes_r;
  logic s4_frame_used_r;
  logic [SLICES-1:0] s4_need_r;
  logic [COUNT_W-1:0] s4_need_count_r;
  logic [HELD_BLOCKS_W-1:0] s4_held_base_r;
  logic [COUNT_W-1:0] s4_other_blocks_r;
  logic s4_other_used_r;
  logic s4_job_record_r;
  logic s4_job_index_r;
  logic s4_range_drop_r;
  logic s4_quota_drop_r;
  logic s4_quota_settle_r;
  logic [MAX_RANGES-1:0] s4_released_r;
  logic s4_in_path_r;
  logic s4_trimmed_r;
  logic s4_allocate_r;
  logic s4_cmp_r;
  logic s3_overlap_r;
  logic [MAX_RANGES-1:0][CMP_LINES_W-1:0] s3_lines_r;

  // Slot state and rows
  logic state_we;
  rstate_t state_wdata;
  logic [STATES-1:0] slot_used;
  logic [IFT_ENTRIES-1:0] slot_loaded;
  logic find_hit;
  logic find_other_hit;
  logic find_loaded;
  logic [5:0] find_processed;
  logic find_untracked;
  hrange_t [MAX_RANGES-1:0] s2_ranges;
  logic [RANGE_W-1:0] s2_count;
  logic [SLICES-1:0] s2_index_valid;
  logic [COUNT_W-1:0] s2_blocks;
  logic [COUNT_W-1:0] s2_other_blocks;
  logic [RTIME_W-1:0] s2_hole_since;
  logic [SLICES-1:0] s4_index_valid;
  logic [COUNT_W-1:0] s4_blocks;
  logic s4_src_ipv6;
  logic [127:0] s4_src_addr;
  logic [BLOCK_W-1:0] s4_record_block;
  logic s4_record_ipv6;
  logic [127:0] s4_record_addr;
  logic [BLOCK_W-1:0] s4_index_block;
  logic [SLICES-1:0][BLOCK_W-1:0] s4_index;
  logic [SLICES-1:0][BLOCK_W-1:0] s4_index_next;
  logic [SLICES-1:0] s4_bad;
  logic [RTIME_W-1:0] s4_hole_since;
  logic [31:0] window_base;

  // Park memory
  logic park_push;
  rseg_t park_item;
  logic [NUM_ENGINES-1:0] park_engine;
  logic park_part_done;
  logic park_room;
  logic [IFT_ENTRIES-1:0] parked;
  logic park_cand_valid;
  rseg_t park_cand;
  logic [ENGINE_W-1:0] park_cand_engine;
  logic park_cand_part_done;
  logic park_take;
  logic park_part;
  logic park_drop;
  logic meta_done;
  logic [SLOT_ADDR_W-1:0] meta_done_slot;

  // Items that wait for a unit, as they enter it
  ritem_t wait_item;
  logic wait_start;
  logic wait_end;

  // Input side
  logic take;
  ritem_t accept_item;
  logic [STATE_ADDR_W-1:0] accept_addr;
  logic load_cand_valid;
  ritem_t load_cand;
  logic load_take;
  logic again_cand_valid;
  ritem_t again_cand;
  logic [STATE_ADDR_W-1:0] again_cand_addr;
  logic again_take;
  logic copied_cand_valid;
  ritem_t copied_cand;
  logic [STATE_ADDR_W-1:0] copied_cand_addr;
  logic copied_take;
  logic cmp_cand_valid;
  ritem_t cmp_cand;
  logic [STATE_ADDR_W-1:0] cmp_cand_addr;
  logic cmp_take;
  logic [NUM_ENGINES-1:0][RES_CNT_W-1:0] res_count;

  // Stage 4 and the output side
  logic [SLICES-1:0] done_slots;
  logic buffer_freed;
  logic [COUNT_W-1:0] own_blocks_next;
  logic [NUM_ENGINES-1:0] res_done;
  logic [NUM_ENGINES-1:0] res_push;
  rres_t result;
  logic result_empty;
  logic drain_take;

  // Record loads and write-backs
  logic [$clog2(LOAD_DEPTH+1)-1:0] load_jobs;
  logic [LOAD_DEPTH-1:0] load_lock_valid;
  logic [LOAD_DEPTH-1:0][STATE_ADDR_W-1:0] load_lock_addr;
  logic load_rq_valid;
  logic load_rq_ready;
  sb_req_t load_rq;
  logic [1:0] load_fill_used;
  rrec_t load_fill_record;
  logic [1:0][LINES_PER_BLOCK*DATA_W-1:0] load_fill_index;
  logic [SLOT_ADDR_W-1:0] wb_head_slot;
  logic wb_head_bound;
  logic [SLOT_ADDR_W-1:0] wb_slot;
  logic [1:0] wb_bound;
  logic wb_read;
  logic [SLOT_ADDR_W-1:0] wb_read_slot;
  logic wb_read_done;
  logic wb_idle;
  rrec_t wb_record;
  logic [1:0][LINES_PER_BLOCK*DATA_W-1:0] wb_index;
  logic [1:0] wb_src_ipv6;
  logic [1:0][127:0] wb_src_addr;
  logic [BLOCK_W-1:0] wb_record_block;
  logic wb_record_ipv6;
  logic [127:0] wb_record_addr;
  logic [WB_WAITS:0] wb_lock_valid;
  logic [WB_WAITS:0][SLOT_ADDR_W-1:0] wb_lock_slot;
  logic wb_unbind;
  logic [SLOT_ADDR_W-1:0] wb_unbind_slot;
  logic wb_rq_valid;
  logic wb_rq_ready;
  sb_req_t wb_rq;

  // Return channels
  logic [NUM_ENGINES-1:0] ret_free_valid;
  logic [NUM_ENGINES-1:0] ret_free_ready;
  sb_req_t [NUM_ENGINES-1:0] ret_free;

  // Allocation and copy units
  logic [$clog2(ALLOC_DEPTH+2)-1:0] alloc_jobs;
  logic [ALLOC_DEPTH:0] alloc_lock_valid;
  logic [ALLOC_DEPTH:0][STATE_ADDR_W-1:0] alloc_lock_addr;
  logic alloc_rq_valid;
  logic alloc_rq_ready;
  sb_req_t alloc_rq;
  logic [SLICES-1:0] alloc_granted;
  logic [SLICES-1:0][BLOCK_W-1:0] alloc_blocks;
  logic alloc_record_got;
  logic [BLOCK_W-1:0] alloc_record_block;
  logic alloc_index_got;
  logic [BLOCK_W-1:0] alloc_index_block;
  logic meta_push;
  meta_job_t meta_job;
  logic [$clog2(META_DEPTH+2)-1:0] meta_jobs;
  logic [META_DEPTH:0] meta_wait_valid;
  logic [META_DEPTH:0][STATE_ADDR_W-1:0] meta_wait_addr;
  logic meta_rq_valid;
  logic meta_rq_ready;
  sb_req_t meta_rq;
  logic alloc_job_push;
  logic alloc_finish;
  logic [$clog2(COPY_DEPTH+1)-1:0] copy_jobs;
  logic [COPY_DEPTH-1:0] copy_wait_valid;
  logic [COPY_DEPTH-1:0][STATE_ADDR_W-1:0] copy_wait_addr;
  logic copy_rq_valid;
  logic copy_rq_ready;
  sb_req_t copy_rq;
  logic copy_job_push;
  copy_job_t copy_job;

  // Overlap compare
  logic [$clog2(2*CMP_DEPTH+1)-1:0] cmp_jobs;
  logic [CMP_DEPTH-1:0] cmp_lock_valid;
  logic [CMP_DEPTH-1:0][STATE_ADDR_W-1:0] cmp_lock_addr;
  logic s3_data;
  logic s3_compare;
  logic s3_compare_skip;
  logic s4_compare_skip_r;
  logic s3_differ;
  logic cmp_conflict;
  logic cmp_rq_valid;
  logic cmp_rq_ready;
  sb_req_t cmp_rq;
  logic copy_rs_valid;
  logic cmp_wr_rs_valid;

  mly_reasm_accept #(
      .STAGES     (STAGES),
      .ALLOC_DEPTH(ALLOC_DEPTH),
      .COPY_DEPTH (COPY_DEPTH),
      .META_DEPTH (META_DEPTH),
      .CMP_DEPTH  (CMP_DEPTH),
      .LOAD_DEPTH (LOAD_DEPTH),
      .WB_WAITS   (WB_WAITS),
      .COPY_WAITS (COPY_DEPTH),
      .META_WAITS (META_DEPTH + 1)
  ) u_accept (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rseg_valid      (i_rseg_valid),
      .o_rseg_ready      (o_rseg_ready),
      .i_rseg            (i_rseg),
      .o_park_push       (park_push),
      .o_park_item       (park_item),
      .o_park_engine     (park_engine),
      .o_park_part_done  (park_part_done),
      .i_park_room       (park_room),
      .i_parked          (parked),
      .i_park_valid      (park_cand_valid),
      .i_park_item       (park_cand),
      .i_park_item_engine(park_cand_engine),
      .i_park_part_done  (park_cand_part_done),
      .o_park_take       (park_take),
      .o_park_part       (park_part),
      .o_park_drop       (park_drop),
      .i_load_valid      (load_cand_valid),
      .i_load_item       (load_cand),
      .o_load_take       (load_take),
      .i_again_valid     (again_cand_valid),
      .i_again_item      (again_cand),
      .i_again_addr      (again_cand_addr),
      .o_again_take      (again_take),
      .i_copied_valid    (copied_cand_valid),
      .i_copied_item     (copied_cand),
      .i_copied_addr     (copied_cand_addr),
      .o_copied_take     (copied_take),
      .i_cmp_valid       (cmp_cand_valid),
      .i_cmp_item        (cmp_cand),
      .i_cmp_addr        (cmp_cand_addr),
      .o_cmp_take        (cmp_take),
      .i_s4_item         (item_r[4]),
      .i_s4_load         (s4_load_r),
      .i_s4_in_path      (s4_in_path_r),
      .i_used            (slot_used),
      .i_copy_wait_valid (copy_wait_valid),
      .i_copy_wait_addr  (copy_wait_addr),
      .i_meta_wait_valid (meta_wait_valid),
      .i_meta_wait_addr  (meta_wait_addr),
      .i_pause           (wb_read),
      .i_slot_loaded     (slot_loaded),
      .i_alloc_lock_valid(alloc_lock_valid),
      .i_alloc_lock_addr (alloc_lock_addr),
      .i_cmp_lock_valid  (cmp_lock_valid),
      .i_cmp_lock_addr   (cmp_lock_addr),
      .i_load_lock_valid (load_lock_valid),
      .i_load_lock_addr  (load_lock_addr),
      .i_wb_lock_valid   (wb_lock_valid),
      .i_wb_lock_slot    (wb_lock_slot),
      .i_alloc_jobs      (32'(alloc_jobs)),
      .i_copy_jobs       (32'(copy_jobs)),
      .i_meta_jobs       (32'(meta_jobs)),
      .i_load_jobs       (32'(load_jobs)),
      .i_cmp_jobs        (32'(cmp_jobs)),
      .i_res_count       (res_count),
      .i_res_done        (res_done),
      .o_take            (take),
      .o_item            (accept_item),
      .o_addr            (accept_addr)
  );

  // Stage 1 and the slot state
  mly_reasm_position u_position (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_take          (take),
      .i_take_addr     (accept_addr),
      .i_s1_item       (item_r[1]),
      .i_s1_addr       (addr_r[1]),
      .i_find_hit      (find_hit),
      .i_find_other_hit(find_other_hit),
      .i_find_loaded   (find_loaded),
      .i_find_processed(find_processed),
      .i_find_untracked(find_untracked),
      .i_s4_valid      (valid_r[4]),
      .i_s4_item       (item_r[4]),
      .i_s4_addr       (addr_r[4]),
      .i_s4_load       (s4_load_r),
      .i_state_we      (state_we),
      .i_state_wdata   (state_wdata),
      .i_drain_take    (drain_take),
      .i_drain_slot    (i_drain_slot),
      .o_slot_loaded   (slot_loaded),
      .o_s2_known      (s2_known_r),
      .o_s2_load       (s2_load_r),
      .o_s2_rcv        (s2_rcv_r),
      .o_s2_off        (s2_off_r),
      .o_s2_processed  (s2_processed_r),
      .o_s2_untracked  (s2_untracked_r),
      .o_s2_rel        (s2_rel_r),
      .o_s2_ack_rel    (s2_ack_rel_r),
      .o_s2_buffered   (s2_buffered_r),
      .o_s2_other      (s2_other_r)
  );

  // Stages 2 and 3
  mly_reasm_decide #(
      .BUF_W(1)
  ) u_decide (
      .i_clk            (i_clk),
      .i_cfg            (i_cfg),
      .i_s3_valid       (valid_r[3]),
      .i_s2_item        (item_r[2]),
      .i_s3_item        (item_r[3]),
      .i_s2_known       (s2_known_r),
      .i_s2_rcv         (s2_rcv_r),
      .i_s2_off         (s2_off_r),
      .i_s2_processed   (s2_processed_r),
      .i_s2_untracked   (s2_untracked_r),
      .i_s2_rel         (s2_rel_r),
      .i_s2_ack_rel     (s2_ack_rel_r),
      .i_s2_buffered    (s2_buffered_r),
      .i_s2_buf         (1'b0),
      .i_s2_other       (s2_other_r),
      .i_s2_other_buf   (1'b0),
      .i_s2_load        (s2_load_r),
      .i_s2_ranges      (s2_ranges),
      .i_s2_count       (s2_count),
      .i_s2_index_valid (s2_index_valid),
      .i_s2_blocks      (s2_blocks),
      .i_s2_other_blocks(s2_other_blocks),
      .i_s2_hole_since  (s2_hole_since),
      .i_free_buf       (1'b0),
      .i_free_buf_valid (1'b1),
      .i_s3_compare     (s3_compare),
      .i_s3_differ      (s3_differ),
      .o_s3_data        (s3_data),
      .o_s3_overlap     (s3_overlap_r),
      .o_s3_lines       (s3_lines_r),
      .o_s4_untracked   (s4_untracked_r),
      .o_s4_load        (s4_load_r),
      .o_s4_time        (s4_time_r),
      .o_s4_known       (s4_known_r),
      .o_s4_rcv         (s4_rcv_r),
      .o_s4_off         (s4_off_r),
      .o_s4_processed   (s4_processed_r),
      .o_s4_buffered    (s4_buffered_r),
      .o_s4_buf         (),
      .o_s4_old_count   (s4_old_count_r),
      .o_s4_start_rel   (s4_start_rel_r),
      .o_s4_stop_rel    (s4_stop_rel_r),
      .o_s4_piece_start (s4_piece_start_r),
      .o_s4_piece_stop  (s4_piece_stop_r),
      .o_s4_piece_skip  (s4_piece_skip_r),
      .o_s4_outs        (s4_outs_r),
      .o_s4_ranges      (s4_ranges_r),
      .o_s4_count       (s4_count_r),
      .o_s4_advance     (s4_advance_r),
      .o_s4_fin         (s4_fin_r),
      .o_s4_commit      (s4_commit_r),
      .o_s4_job         (s4_job_r),
      .o_s4_refused     (s4_refused_r),
      .o_s4_new_bytes   (s4_new_bytes_r),
      .o_s4_frame_used  (s4_frame_used_r),
      .o_s4_need        (s4_need_r),
      .o_s4_need_count  (s4_need_count_r),
      .o_s4_held_base   (s4_held_base_r),
      .o_s4_other_blocks(s4_other_blocks_r),
      .o_s4_other_used  (s4_other_used_r),
      .o_s4_other_buf   (),
      .o_s4_job_record  (s4_job_record_r),
      .o_s4_job_index   (s4_job_index_r),
      .o_s4_range_drop  (s4_range_drop_r),
      .o_s4_quota_drop  (s4_quota_drop_r),
      .o_s4_quota_settle(s4_quota_settle_r),
      .o_s4_released    (s4_released_r),
      .o_s4_in_path     (s4_in_path_r),
      .o_s4_trimmed     (s4_trimmed_r),
      .o_s4_allocate    (s4_allocate_r),
      .o_s4_cmp         (s4_cmp_r)
  );
  // Stage 4
  mly_reasm_result u_result (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_item              (item_r[4]),
      .i_valid             (valid_r[4]),
      .i_addr              (addr_r[4]),
      .i_untracked         (s4_untracked_r),
      .i_load              (s4_load_r),
      .i_fill              (fill_pass_r[4]),
      .i_known             (s4_known_r),
      .i_rcv               (s4_rcv_r),
      .i_off               (s4_off_r),
      .i_processed         (s4_processed_r),
      .i_buffered          (s4_buffered_r),
      .i_old_count         (s4_old_count_r),
      .i_start_rel         (s4_start_rel_r),
      .i_stop_rel          (s4_stop_rel_r),
      .i_piece_start       (s4_piece_start_r),
      .i_piece_stop        (s4_piece_stop_r),
      .i_piece_skip        (s4_piece_skip_r),
      .i_outs              (s4_outs_r),
      .i_ranges            (s4_ranges_r),
      .i_count             (s4_count_r),
      .i_advance           (s4_advance_r),
      .i_fin               (s4_fin_r),
      .i_commit            (s4_commit_r),
      .i_job               (s4_job_r),
      .i_refused           (s4_refused_r),
      .i_new_bytes         (s4_new_bytes_r),
      .i_frame_used        (s4_frame_used_r),
      .i_need              (s4_need_r),
      .i_need_count        (s4_need_count_r),
      .i_other_blocks      (s4_other_blocks_r),
      .i_other_used        (s4_other_used_r),
      .i_quota_drop        (s4_quota_drop_r),
      .i_released          (s4_released_r),
      .i_in_path           (s4_in_path_r),
      .i_cmp               (s4_cmp_r),
      .i_index_valid       (s4_index_valid),
      .i_blocks            (s4_blocks),
      .i_src_ipv6          (s4_src_ipv6),
      .i_src_addr          (s4_src_addr),
      .i_record_block      (s4_record_block),
      .i_record_ipv6       (s4_record_ipv6),
      .i_record_addr       (s4_record_addr),
      .i_index_block       (s4_index_block),
      .i_index             (s4_index),
      .i_index_next        (s4_index_next),
      .i_bad               (s4_bad),
      .i_hole_since        (s4_hole_since),
      .i_alloc_granted     (alloc_granted),
      .i_alloc_record_got  (alloc_record_got),
      .i_alloc_record_block(alloc_record_block),
      .i_alloc_index_got   (alloc_index_got),
      .i_alloc_index_block (alloc_index_block),
      .i_conflict          (cmp_conflict),
      .o_result            (result),
      .o_result_empty      (result_empty),
      .o_state_we          (state_we),
      .o_state_wdata       (state_wdata),
      .o_done_slots        (done_slots),
      .o_buffer_freed      (buffer_freed),
      .o_own_blocks_next   (own_blocks_next),
      .o_window_base       (window_base),
      .o_copy_push         (copy_job_push),
      .o_copy_job          (copy_job),
      .o_meta_push         (meta_push),
      .o_meta_job          (meta_job)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ret
    assign res_done[engine] = valid_r[4] && item_r[4].engine == ENGINE_W'(engine);
    assign res_push[engine] = res_done[engine] && !result_empty;

    mly_reasm_ret u_ret (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (res_push[engine]),
        .i_res       (result),
        .o_count     (res_count[engine]),
        .o_rret_valid(o_rret_valid[engine]),
        .i_rret_ready(i_rret_ready[engine]),
        .o_rret      (o_rret[engine]),
        .o_free_valid(ret_free_valid[engine]),
        .i_free_ready(ret_free_ready[engine]),
        .o_free      (ret_free[engine])
    );

  end

  // Pipeline advance, never stalled because every item has room in its result queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], take};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r[0] <= accept_item;
    addr_r[0] <= accept_addr;
    for (int stage = 1; stage <= STAGES; stage++) begin
      item_r[stage] <= item_r[stage-1];
      addr_r[stage] <= addr_r[stage-1];
    end
  end

  // A compare skipped for lack of tokens
  always_ff @(posedge i_clk) begin
    s4_compare_skip_r <= s3_compare_skip;
  end

  // The pass of an item after its record load, which brings the rows of its slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_pass_r <= '0;
    end else begin
      fill_pass_r <= {fill_pass_r[STAGES-1:0], load_take};
    end
  end

  // Allocations
  assign alloc_job_push = valid_r[4] && s4_job_r;
  assign alloc_finish   = valid_r[4] && item_r[4].pass2;

  mly_reasm_alloc #(
      .DEPTH(ALLOC_DEPTH)
  ) u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (alloc_job_push),
      .i_job_item    (wait_item),
      .i_job_addr    (addr_r[4]),
      .i_job_need    (s4_need_r),
      .i_job_record  (s4_job_record_r),
      .i_job_index   (s4_job_index_r),
      .i_job_held    (s4_held_base_r),
      .o_jobs        (alloc_jobs),
      .o_lock_valid  (alloc_lock_valid),
      .o_lock_addr   (alloc_lock_addr),
      .o_rq_valid    (alloc_rq_valid),
      .i_rq_ready    (alloc_rq_ready),
      .o_rq          (alloc_rq),
      .i_rs_valid    (i_rs_valid && i_rs.op == SB_ALLOC),
      .i_rs          (i_rs),
      .o_cand_valid  (again_cand_valid),
      .o_cand        (again_cand),
      .o_cand_addr   (again_cand_addr),
      .i_cand_take   (again_take),
      .o_granted     (alloc_granted),
      .o_blocks      (alloc_blocks),
      .o_record_got  (alloc_record_got),
      .o_record_block(alloc_record_block),
      .o_index_got   (alloc_index_got),
      .o_index_block (alloc_index_block),
      .i_finish      (alloc_finish)
  );

  mly_reasm_copy #(
      .DEPTH (COPY_DEPTH),
      .WRITES(COPY_WRITES)
  ) u_copy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (copy_job_push),
      .i_job       (copy_job),
      .o_jobs      (copy_jobs),
      .o_wait_valid(copy_wait_valid),
      .o_wait_addr (copy_wait_addr),
      .o_rq_valid  (copy_rq_valid),
      .i_rq_ready  (copy_rq_ready),
      .o_rq        (copy_rq),
      .i_rs_valid  (copy_rs_valid),
      .i_rs        (i_rs),
      .o_cand_valid(copied_cand_valid),
      .o_cand      (copied_cand),
      .o_cand_addr (copied_cand_addr),
      .i_cand_take (copied_take)
  );

  // Overlap compare of segments that reach buffered bytes, parked between their first pass and the
  // pass that comes back with the outcome. Write answers are told apart by tag.
  assign copy_rs_valid = i_rs_valid && i_rs.op == SB_WRITE_PS &&
      i_rs.tag[SB_TAG_W-1-:2] == TAG_COPY;
  assign cmp_wr_rs_valid = i_rs_valid && i_rs.op == SB_WRITE_PS &&
      i_rs.tag[SB_TAG_W-1-:2] == TAG_OVERLAP;

  mly_reasm_cmp #(
      .DEPTH(CMP_DEPTH)
  ) u_cmp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_s2_addr(addr_r[2]),
      .i_s3_data(s3_data),
      .i_s3_overlap(s3_overlap_r),
      .i_s3_lines(s3_lines_r),
      .o_s3_compare(s3_compare),
      .o_s3_skip(s3_compare_skip),
      .o_s3_differ(s3_differ),
      .i_push(valid_r[4] && s4_cmp_r),
      .i_push_item(wait_item),
      .i_push_addr(addr_r[4]),
      .i_push_job(copy_job),
      .i_push_offset(s4_off_r),
      .i_finish(valid_r[4] && item_r[4].kind == KIND_DATA && !s4_job_r && !s4_cmp_r && !s4_load_r),
      .i_finish_kept(!s4_quota_drop_r && !s4_range_drop_r),
      .o_conflict(cmp_conflict),
      .o_jobs(cmp_jobs),
      .o_lock_valid(cmp_lock_valid),
      .o_lock_addr(cmp_lock_addr),
      .o_rq_valid(cmp_rq_valid),
      .i_rq_ready(cmp_rq_ready),
      .o_rq(cmp_rq),
      .i_cmp_valid(i_rs_valid && i_rs.op == SB_COMPARE),
      .i_wr_valid(cmp_wr_rs_valid),
      .i_rs(i_rs),
      .o_cand_valid(cmp_cand_valid),
      .o_cand(cmp_cand),
      .o_cand_addr(cmp_cand_addr),
      .i_cand_take(cmp_take),
      .o_evt_valid(o_evt_valid),
      .i_evt_ready(i_evt_ready),
      .o_evt(o_evt)
  );

  // Requests to mly_sbuf
  mly_reasm_request u_request (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_free_valid (ret_free_valid),
      .o_free_ready (ret_free_ready),
      .i_free       (ret_free),
      .i_wb_valid   (wb_rq_valid),
      .o_wb_ready   (wb_rq_ready),
      .i_wb         (wb_rq),
      .i_meta_valid (meta_rq_valid),
      .o_meta_ready (meta_rq_ready),
      .i_meta       (meta_rq),
      .i_load_valid (load_rq_valid),
      .o_load_ready (load_rq_ready),
      .i_load       (load_rq),
      .i_alloc_valid(alloc_rq_valid),
      .o_alloc_ready(alloc_rq_ready),
      .i_alloc      (alloc_rq),
      .i_copy_valid (copy_rq_valid),
      .o_copy_ready (copy_rq_ready),
      .i_copy       (copy_rq),
      .i_cmp_valid  (cmp_rq_valid),
      .o_cmp_ready  (cmp_rq_ready),
      .i_cmp        (cmp_rq),
      .o_rq_valid   (o_rq_valid),
      .i_rq_ready   (i_rq_ready),
      .o_rq         (o_rq)
  );

  mly_reasm_slots u_slots (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_take              (take),
      .i_take_slot         (accept_addr[STATE_ADDR_W-1:1]),
      .i_s1_addr           (addr_r[1]),
      .i_s1_fill           (valid_r[1] && fill_pass_r[1]),
      .o_find_hit          (find_hit),
      .o_find_other_hit    (find_other_hit),
      .o_find_loaded       (find_loaded),
      .o_find_processed    (find_processed),
      .o_find_untracked    (find_untracked),
      .o_s2_ranges         (s2_ranges),
      .o_s2_count          (s2_count),
      .o_s2_index_valid    (s2_index_valid),
      .o_s2_blocks         (s2_blocks),
      .o_s2_other_blocks   (s2_other_blocks),
      .o_s2_hole_since     (s2_hole_since),
      .i_s2_valid          (valid_r[2]),
      .i_s2_slot           (addr_r[2][STATE_ADDR_W-1:1]),
      .i_s3_slot           (addr_r[3][STATE_ADDR_W-1:1]),
      .i_s4_valid          (valid_r[4]),
      .i_s4_item           (item_r[4]),
      .i_s4_addr           (addr_r[4]),
      .i_s4_buffered       (s4_buffered_r),
      .i_s4_allocate       (s4_allocate_r),
      .i_s4_freed          (buffer_freed),
      .i_s4_commit         (s4_commit_r),
      .i_s4_old_count      (s4_old_count_r),
      .i_s4_ranges         (s4_ranges_r),
      .i_s4_count          (s4_count_r),
      .i_s4_released       (s4_released_r),
      .i_s4_time           (s4_time_r),
      .i_state_we          (state_we),
      .i_s4_processed      (s4_processed_r),
      .i_s4_untracked      (s4_untracked_r),
      .i_window_base       (window_base),
      .i_done_slots        (done_slots),
      .i_own_blocks_next   (own_blocks_next),
      .o_s4_index_valid    (s4_index_valid),
      .o_s4_blocks         (s4_blocks),
      .o_s4_src_ipv6       (s4_src_ipv6),
      .o_s4_src_addr       (s4_src_addr),
      .o_s4_record_block   (s4_record_block),
      .o_s4_record_ipv6    (s4_record_ipv6),
      .o_s4_record_addr    (s4_record_addr),
      .o_s4_index_block    (s4_index_block),
      .o_s4_index          (s4_index),
      .o_s4_index_next     (s4_index_next),
      .o_s4_bad            (s4_bad),
      .o_s4_hole_since     (s4_hole_since),
      .i_alloc_record_got  (alloc_record_got),
      .i_alloc_record_block(alloc_record_block),
      .i_alloc_index_got   (alloc_index_got),
      .i_alloc_index_block (alloc_index_block),
      .i_alloc_granted     (alloc_granted),
      .i_alloc_blocks      (alloc_blocks),
      .i_fill_used         (load_fill_used),
      .i_fill_record       (load_fill_record),
      .i_fill_index        (load_fill_index),
      .i_fill_key          (load_cand.key),
      .i_fill_block        (load_cand.rrec_block),
      .o_used              (slot_used),
      .i_wb_read           (wb_read),
      .i_wb_slot           (wb_read_slot),
      .o_wb_read_done      (wb_read_done),
      .o_wb_record         (wb_record),
      .o_wb_index          (wb_index),
      .o_wb_src_ipv6       (wb_src_ipv6),
      .o_wb_src_addr       (wb_src_addr),
      .o_wb_record_block   (wb_record_block),
      .o_wb_record_ipv6    (wb_record_ipv6),
      .o_wb_record_addr    (wb_record_addr),
      .i_unbind            (wb_unbind),
      .i_unbind_slot       (wb_unbind_slot)
  );

  mly_reasm_meta #(
      .DEPTH(META_DEPTH)
  ) u_meta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (meta_push),
      .i_job       (meta_job),
      .o_jobs      (meta_jobs),
      .o_wait_valid(meta_wait_valid),
      .o_wait_addr (meta_wait_addr),
      .o_done      (meta_done),
      .o_done_slot (meta_done_slot),
      .o_rq_valid  (meta_rq_valid),
      .i_rq_ready  (meta_rq_ready),
      .o_rq        (meta_rq)
  );

  // Share of the block that waiting and parked items hold
  always_comb begin
    wait_item = item_r[4];
    wait_item.waiting = 1'b1;
  end

  assign wait_start = valid_r[4] && (s4_load_r || s4_job_r || s4_cmp_r) && !item_r[4].waiting;
  assign wait_end   = valid_r[4] && item_r[4].waiting && !(s4_load_r || s4_job_r || s4_cmp_r);

  mly_reasm_share u_share (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_wait_start     (wait_start),
      .i_wait_end       (wait_end),
      .i_wait_cells     (item_r[4].cells),
      .i_park_push      (park_push),
      .i_park_push_cells(frame_cells(park_item)),
      .i_park_pop       (park_take),
      .i_park_pop_cells (frame_cells(park_cand)),
      .o_share_full     (o_share_full),
      .o_held_entries   (o_held_entries),
      .o_held_cells     (o_held_cells)
  );

  // Items of flows that wait, in arrival order per slot
  mly_reasm_park #(
      .DEPTH(PARK_DEPTH)
  ) u_park (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (park_push),
      .i_push_item      (park_item),
      .i_push_engine    (park_engine),
      .i_push_part_done (park_part_done),
      .o_room           (park_room),
      .o_parked         (parked),
      .o_count          (),
      .i_event          (valid_r[4]),
      .i_event_slot     (addr_r[4][STATE_ADDR_W-1:1]),
      .i_meta_event     (meta_done),
      .i_meta_event_slot(meta_done_slot),
      .o_cand_valid     (park_cand_valid),
      .o_cand           (park_cand),
      .o_cand_engine    (park_cand_engine),
      .o_cand_part_done (park_cand_part_done),
      .i_cand_take      (park_take),
      .i_cand_part      (park_part),
      .i_cand_drop      (park_drop)
  );

  // Record loads
  mly_reasm_load #(
      .DEPTH(LOAD_DEPTH)
  ) u_load (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (valid_r[4] && s4_load_r),
      .i_job_item   (wait_item),
      .i_job_addr   (addr_r[4]),
      .o_jobs       (load_jobs),
      .o_lock_valid (load_lock_valid),
      .o_lock_addr  (load_lock_addr),
      .o_rq_valid   (load_rq_valid),
      .i_rq_ready   (load_rq_ready),
      .o_rq         (load_rq),
      .i_rs_valid   (i_rs_valid && i_rs.op == SB_READ),
      .i_rs         (i_rs),
      .o_fill_used  (load_fill_used),
      .o_fill_record(load_fill_record),
      .o_fill_index (load_fill_index),
      .o_cand_valid (load_cand_valid),
      .o_cand       (load_cand),
      .i_cand_take  (load_take),
      .i_done       (valid_r[4] && fill_pass_r[4])
  );

  // A slot is idle for its write-back once no item, job or lock of it is left
  always_comb begin
    wb_idle = 1'b1;
    for (int stage = 0; stage <= STAGES; stage++) begin
      if (valid_r[stage] && addr_r[stage][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
    for (int j = 0; j <= ALLOC_DEPTH; j++) begin
      if (alloc_lock_valid[j] && alloc_lock_addr[j][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
    for (int j = 0; j < CMP_DEPTH; j++) begin
      if (cmp_lock_valid[j] && cmp_lock_addr[j][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
    for (int j = 0; j < LOAD_DEPTH; j++) begin
      if (load_lock_valid[j] && load_lock_addr[j][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
    for (int j = 0; j < COPY_DEPTH; j++) begin
      if (copy_wait_valid[j] && copy_wait_addr[j][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
    for (int j = 0; j <= META_DEPTH; j++) begin
      if (meta_wait_valid[j] && meta_wait_addr[j][STATE_ADDR_W-1:1] == wb_slot) begin
        wb_idle = 1'b0;
      end
    end
  end

  assign wb_head_bound = slot_used[{wb_head_slot, 1'b0}] || slot_used[{wb_head_slot, 1'b1}];
  assign wb_bound = {slot_used[{wb_slot, 1'b1}], slot_used[{wb_slot, 1'b0}]};

  // Write-backs at drains
  mly_reasm_wb #(
      .WAITS(WB_WAITS)
  ) u_wb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_drain_valid     (i_drain_valid),
      .o_drain_ready     (o_drain_ready),
      .i_drain_slot      (i_drain_slot),
      .o_drain_done_valid(o_drain_done_valid),
      .i_drain_done_ready(i_drain_done_ready),
      .o_drain_done_slot (o_drain_done_slot),
      .o_drain_done_lost (o_drain_done_lost),
      .o_head_slot       (wb_head_slot),
      .i_head_bound      (wb_head_bound),
      .o_lookup_slot     (wb_slot),
      .i_bound           (wb_bound),
      .i_idle            (wb_idle),
      .o_read            (wb_read),
      .o_read_slot       (wb_read_slot),
      .i_read_done       (wb_read_done),
      .i_record          (wb_record),
      .i_index           (wb_index),
      .i_src_ipv6        (wb_src_ipv6),
      .i_src_addr        (wb_src_addr),
      .i_record_held     (wb_bound != '0),
      .i_record_block    (wb_record_block),
      .i_record_src_ipv6 (wb_record_ipv6),
      .i_record_src_addr (wb_record_addr),
      .o_lock_valid      (wb_lock_valid),
      .o_lock_slot       (wb_lock_slot),
      .o_unbind          (wb_unbind),
      .o_unbind_slot     (wb_unbind_slot),
      .o_rq_valid        (wb_rq_valid),
      .i_rq_ready        (wb_rq_ready),
      .o_rq              (wb_rq),
      .i_rs_valid        (i_rs_valid),
      .i_rs              (i_rs)
  );

  assign drain_take = i_drain_valid && o_drain_ready;

  // Counters
  mly_reasm_count u_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (valid_r[4]),
      .i_item        (item_r[4]),
      .i_slot        (addr_r[4][STATE_ADDR_W-1:1]),
      .i_load        (s4_load_r),
      .i_known       (s4_known_r),
      .i_buffered    (s4_buffered_r),
      .i_old_count   (s4_old_count_r),
      .i_range_drop  (s4_range_drop_r),
      .i_quota_drop  (s4_quota_drop_r),
      .i_quota_settle(s4_quota_settle_r),
      .i_released    (s4_released_r),
      .i_trimmed     (s4_trimmed_r),
      .i_compare_skip(s4_compare_skip_r),
      .i_conflict    (cmp_conflict),
      .o_cnt_inc     (o_cnt_inc)
  );

`ifndef SYNTHESIS
  // Assertions
  a_fill_unbound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && fill_pass_r[4] |-> !slot_loaded[addr_r[4][STATE_ADDR_W-1:1]])
  else $error("mly_reasm: record loaded twice in one live period");
`endif

endmodule
