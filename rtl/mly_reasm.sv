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
  localparam int unsigned ALLOC_DEPTH = 4;
  localparam int unsigned COPY_DEPTH = 8;
  localparam int unsigned META_DEPTH = 4;
  localparam int unsigned COPY_WRITES = 16;
  localparam int unsigned CMP_DEPTH = 8;
  localparam int unsigned LOAD_DEPTH = 4;
  localparam int unsigned WB_WAITS = 4;
  localparam int unsigned PARK_DEPTH = 128;
  localparam int unsigned SOURCES = NUM_ENGINES + 6;
  localparam int unsigned SRC_W = $clog2(SOURCES);

  // Pipeline registers. The later stages read only some fields of the item.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:1] valid_r;
  ritem_t [STAGES:1] item_r;
  logic [STAGES:1][STATE_ADDR_W-1:0] addr_r;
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
  logic [STAGES:1] fill_pass_r;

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
  logic [RANGE_W-1:0] s3_count_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_start_rel_r;
  logic [MAX_RANGES-1:0][REL_W-1:0] s3_stop_rel_r;
  logic [REL_W-1:0] s3_piece_start_r;
  logic [REL_W-1:0] s3_piece_stop_r;

  // Slot state and rows
  logic [STATES-1:0] state_valid_r;
  rstate_t state_rdata;
  logic state_we;
  rstate_t state_wdata;
  logic [STATES-1:0] slot_used;
  logic [IFT_ENTRIES-1:0] slot_loaded_r;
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
  logic [SLOT_BITS-1:0] s4_first_slice;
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
  logic [COUNT_W-1:0] done_count;
  logic emptied;
  logic buffer_freed;
  logic [COUNT_W-1:0] own_blocks_next;
  logic [HELD_BLOCKS_W-1:0] flow_blocks;
  logic [NUM_ENGINES-1:0] fresh_seen_r;
  logic [NUM_ENGINES-1:0] res_done;
  logic [NUM_ENGINES-1:0] res_push;
  rres_t result;
  logic result_empty;
  cnt_inc_t cnt_nxt;
  logic [IFT_ENTRIES-1:0] evict_found_r;
  logic evict_count;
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
  logic [15:0] s3_off_r;
  logic s3_differ;
  logic cmp_conflict;
  logic cmp_rq_valid;
  logic cmp_rq_ready;
  sb_req_t cmp_rq;
  logic copy_rs_valid;
  logic cmp_wr_rs_valid;

  // Segment-buffer requests: one source keeps the port until its request is taken
  logic [SOURCES-1:0] rq_want;
  logic [SOURCES-1:0] rq_grant;
  logic [SRC_W-1:0] rq_src;
  logic rq_hold_r;
  logic [SRC_W-1:0] rq_hold_src_r;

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
      .i_stage_valid     (valid_r),
      .i_stage_addr      (addr_r),
      .i_s4_item         (item_r[4]),
      .i_s4_load         (s4_load_r),
      .i_s4_in_path      (s4_in_path_r),
      .i_used            (slot_used),
      .i_copy_wait_valid (copy_wait_valid),
      .i_copy_wait_addr  (copy_wait_addr),
      .i_meta_wait_valid (meta_wait_valid),
      .i_meta_wait_addr  (meta_wait_addr),
      .i_pause           (wb_read),
      .i_slot_loaded     (slot_loaded_r),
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

  // State of every slot direction, read at acceptance and written in the last stage
  mly_ram_1r1w #(
      .WIDTH($bits(rstate_t)),
      .DEPTH(STATES)
  ) u_state (
      .i_clk  (i_clk),
      .i_we   (state_we),
      .i_waddr(addr_r[4]),
      .i_wdata(state_wdata),
      .i_re   (take),
      .i_raddr(accept_addr),
      .o_rdata(state_rdata)
  );

  // Stage 1: which position to trust, and whether each direction buffers. A slot whose record is
  // not on chip yet sends the item to the load first. After a load, and whenever the slot state
  // was lost at a drain, the engine's position is exact, because every return item of the flow was
  // applied before it drained.
  always_ff @(posedge i_clk) begin
    logic own;
    logic load;
    logic [31:0] rcv;
    logic [OFFSET_W-1:0] off;
    logic known;
    own = state_valid_r[addr_r[1]] &&
        (state_rdata.flow_id == item_r[1].flow_id || item_r[1].internal);
    rcv = item_r[1].pos.rcv_nxt;
    off = {item_r[1].pos.wrap, item_r[1].pos.rcv_nxt - item_r[1].pos.isn - 32'd1};
    known = item_r[1].kind == KIND_DATA;
    load = !item_r[1].internal && !item_r[1].loaded && item_r[1].rrec_valid &&
        !slot_loaded_r[addr_r[1][STATE_ADDR_W-1:1]] && item_r[1].kind != KIND_RETIRE_ONLY;
    // Only a data segment brings a position of its own; the other kinds trust the state kept here
    if (own && !item_r[1].fresh) begin
      known = 1'b1;
      if (item_r[1].kind != KIND_DATA || !seq_before(
              state_rdata.rcv_nxt, item_r[1].pos.rcv_nxt
          )) begin
        rcv = state_rdata.rcv_nxt;
        off = state_rdata.offset;
      end
    end
    // A direction loaded in this live period has no state of its own until its first item
    if (!own && find_hit && find_loaded && !item_r[1].fresh) begin
      known = 1'b1;
    end
    s2_known_r <= known && !load && item_r[1].kind != KIND_RETIRE_ONLY &&
        item_r[1].kind != KIND_COPIED;
    s2_load_r <= load;
    s2_rcv_r <= rcv;
    s2_off_r <= off;
    // A count that restarts without a fresh segment, after its record was lost, cannot match the
    // engine's any more, so that direction gets no hand-back until a fresh segment restarts both
    if (own && !item_r[1].fresh) begin
      s2_processed_r <= state_rdata.processed + 6'(item_r[1].counted);
      s2_untracked_r <= state_rdata.untracked;
    end else if (find_hit && find_loaded && !item_r[1].fresh) begin
      s2_processed_r <= find_processed + 6'(item_r[1].counted);
      s2_untracked_r <= find_untracked;
    end else begin
      s2_processed_r <= 6'd1;
      s2_untracked_r <= !item_r[1].fresh;
    end
    s2_rel_r <= item_r[1].seq - rcv;
    s2_ack_rel_r <= item_r[1].ack - rcv;
    // The second pass of a fresh segment finds the direction its first pass took
    s2_buffered_r <= find_hit && (item_r[1].pass2 || !item_r[1].fresh);
    s2_other_r <= find_other_hit;
  end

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
      .o_s3_count       (s3_count_r),
      .o_s3_start_rel   (s3_start_rel_r),
      .o_s3_stop_rel    (s3_stop_rel_r),
      .o_s3_piece_start (s3_piece_start_r),
      .o_s3_piece_stop  (s3_piece_stop_r),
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
  // Stage 4: slices whose last buffered byte leaves, and the result for the engine
  always_comb begin
    logic [SLICES-1:0] released_slots;
    logic [SLICES-1:0] kept_slots;
    released_slots = '0;
    kept_slots = '0;
    for (int i = 0; i < MAX_RANGES; i++) begin
      if (s4_released_r[i]) begin
        released_slots = released_slots | slot_mask(s4_off_r[15:0] + 16'(s4_start_rel_r[i]),
                                                    16'(s4_stop_rel_r[i] - s4_start_rel_r[i]));
      end
      if (RANGE_W'(i) < s4_count_r) begin
        kept_slots = kept_slots | slot_mask(
          s4_off_r[15:0] + 16'(s4_ranges_r[i].start - s4_rcv_r),
          16'(s4_ranges_r[i].stop - s4_ranges_r[i].start)
        );
      end
    end
    done_slots = released_slots & ~kept_slots & s4_index_valid;
    done_count = '0;
    for (int s = 0; s < SLICES; s++) begin
      done_count = done_count + COUNT_W'(done_slots[s]);
    end
  end

  always_comb begin
    logic [OFFSET_W-1:0] off_new;
    logic changed;
    off_new = s4_off_r + OFFSET_W'(s4_advance_r);
    changed = s4_advance_r != '0 || s4_commit_r;
    // A direction stops buffering when its ranges are gone
    emptied = s4_buffered_r && s4_old_count_r != '0 && s4_count_r == '0;
    buffer_freed = emptied || (s4_refused_r && s4_old_count_r == '0 && s4_buffered_r);
    own_blocks_next = (s4_buffered_r ? s4_blocks : '0) +
        (s4_commit_r ? s4_need_count_r : '0) - done_count;
    flow_blocks = HELD_BLOCKS_W'(own_blocks_next) + HELD_BLOCKS_W'(s4_other_blocks_r) +
        HELD_BLOCKS_W'(s4_count_r != '0) + HELD_BLOCKS_W'(s4_other_used_r);
    if (flow_blocks != '0) begin
      flow_blocks = flow_blocks + 1'b1;
    end

    result = '0;
    result.ecell = item_r[4].ecell;
    result.dir = item_r[4].cdir;
    result.rdir = item_r[4].cdir;
    result.flow_id = item_r[4].flow_id;
    result.h2_low = item_r[4].h2_low;
    result.udp = item_r[4].udp;
    result.ts = item_r[4].ts;
    result.outs = s4_outs_r;
    // An end item abandons direction 0 first, so its first part sends the flow's last record only
    // when direction 1 holds nothing
    result.end_last = item_r[4].end_item && (item_r[4].cdir || !s4_other_used_r);
    result.end_rst = item_r[4].end_rst;
    result.status_valid = s4_known_r && !s4_job_r && (item_r[4].counted || changed);
    result.handback_valid = result.status_valid && s4_count_r == '0 && !s4_untracked_r &&
        (fresh_seen_r[item_r[4].engine] || item_r[4].fresh);
    result.rcv_nxt = s4_rcv_r + 32'(s4_advance_r);
    result.wrap = off_new[OFFSET_W-1:32];
    result.processed = s4_processed_r;
    result.ooo_segment = result.status_valid && item_r[4].counted &&
        (s4_in_path_r || item_r[4].ack_path);
    result.range_count = s4_count_r;
    result.hole_end = s4_ranges_r[0].start;
    result.fin = s4_fin_r;
    for (int k = 0; k < OUTS; k++) begin
      result.anomalies[ANOM_GAP] = result.anomalies[ANOM_GAP] ||
          (s4_outs_r[k].valid && s4_outs_r[k].gap != '0);
    end
    result.anomalies[ANOM_QUOTA] = s4_quota_drop_r;
    result.anomalies[ANOM_CONFLICT] = cmp_conflict;
    result.index = s4_index;
    result.bad = s4_bad;
    result.src_ipv6 = s4_src_ipv6;
    result.src_addr = s4_src_addr;
    result.blocks = 12'(flow_blocks);
    result.at_quota = i_cfg.quota_flow != '0 && flow_blocks >= i_cfg.quota_flow;
    // The flow keeps its record while either direction buffers
    result.rrec_valid = (s4_buffered_r && !buffer_freed) || s4_other_used_r;
    if (item_r[4].pass2 && s4_commit_r && alloc_record_got) begin
      result.rrec_block = alloc_record_block;
    end else begin
      result.rrec_block = s4_record_block;
    end
    if (!result.rrec_valid) begin
      result.rrec_block = '0;
    end
    // A segment copied into blocks retires once its copies are answered
    if (item_r[4].kind == KIND_COPIED) begin
      result.retire = 1'b1;
      result.free_frame = 1'b1;
    end else begin
      result.retire = item_r[4].retire && !s4_job_r && !s4_cmp_r && !s4_load_r &&
          !(s4_commit_r && (s4_new_bytes_r || item_r[4].last_wins));
      result.free_frame = item_r[4].counted && !s4_frame_used_r && !s4_cmp_r && !s4_load_r;
    end
    result.store_cell = item_r[4].store_cell;
    result_empty = !result.status_valid && !result.retire;
    for (int k = 0; k < OUTS; k++) begin
      result_empty = result_empty && !s4_outs_r[k].valid;
    end

    state_we = valid_r[4] && s4_known_r && !s4_job_r;
    state_wdata = '{
        flow_id: result.flow_id,
        rcv_nxt: result.rcv_nxt,
        offset: off_new,
        processed: s4_processed_r,
        untracked: s4_untracked_r
    };
  end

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
      valid_r <= {valid_r[STAGES-1:1], take};
    end
  end

  always_ff @(posedge i_clk) begin
    item_r[1] <= accept_item;
    addr_r[1] <= accept_addr;
    for (int stage = 2; stage <= STAGES; stage++) begin
      item_r[stage] <= item_r[stage-1];
      addr_r[stage] <= addr_r[stage-1];
    end
  end

  // Stream offset of rcv_nxt in stage 3, and a compare skipped for lack of tokens
  always_ff @(posedge i_clk) begin
    s3_off_r <= s2_off_r[15:0];
    s4_compare_skip_r <= s3_compare_skip;
  end

  // The pass of an item after its record load, which brings the rows of its slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_pass_r <= '0;
    end else begin
      fill_pass_r <= {fill_pass_r[STAGES-1:1], load_take};
    end
  end

  // Hand-backs wait until the engine has marked a fresh segment. An engine that never marks them
  // keeps its directions on this path, which is slower but exact, because a hand-back whose count
  // matched by chance would let in-order data overtake items still queued here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_seen_r <= '0;
    end else if (valid_r[4] && item_r[4].fresh) begin
      fresh_seen_r[item_r[4].engine] <= 1'b1;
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

  // Copies of the new bytes of every merged segment
  assign copy_job_push  = valid_r[4] && s4_commit_r && (s4_new_bytes_r || item_r[4].last_wins);

  assign s4_first_slice = SLOT_BITS'((s4_off_r[15:0] + 16'(s4_piece_start_r)) >> 8);

  always_comb begin
    copy_job = '0;
    copy_job.base = s4_off_r[15:0];
    copy_job.start = s4_piece_start_r;
    copy_job.stop = s4_piece_stop_r;
    // A copy skips the buffered bytes unless it writes over them under last-wins. Parked for the
    // compare, the same job names the ranges the segment overlaps.
    for (int i = 0; i < MAX_RANGES; i++) begin
      copy_job.valid[i] = RANGE_W'(i) < s4_old_count_r && !(s4_commit_r && item_r[4].last_wins);
    end
    copy_job.start_rel = s4_start_rel_r;
    copy_job.stop_rel = s4_stop_rel_r;
    copy_job.store_cell = item_r[4].store_cell;
    copy_job.byte_base = item_r[4].pl_offset + s4_piece_skip_r;
    copy_job.engine = item_r[4].engine;
    copy_job.ecell = item_r[4].ecell;
    copy_job.cdir = item_r[4].cdir;
    copy_job.flow_id = item_r[4].flow_id;
    copy_job.first_slice = s4_first_slice;
    copy_job.blocks = job_blocks(s4_index_next, s4_first_slice);
  end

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
      .i_s3_data(s3_data),
      .i_s3_addr(addr_r[3]),
      .i_s3_count(s3_count_r),
      .i_s3_start_rel(s3_start_rel_r),
      .i_s3_stop_rel(s3_stop_rel_r),
      .i_s3_piece_start(s3_piece_start_r),
      .i_s3_piece_stop(s3_piece_stop_r),
      .i_s3_base(s3_off_r),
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

  // Requests to mly_sbuf: frees first, then write-backs, record and index upkeep, record loads,
  // allocations, copies and compares
  always_comb begin
    rq_want = {
      cmp_rq_valid,
      copy_rq_valid,
      alloc_rq_valid,
      load_rq_valid,
      meta_rq_valid,
      wb_rq_valid,
      ret_free_valid
    };
    rq_src = '0;
    if (rq_hold_r) begin
      rq_src = rq_hold_src_r;
    end else begin
      for (int s = SOURCES - 1; s >= 0; s--) begin
        if (rq_want[s]) begin
          rq_src = SRC_W'(s);
        end
      end
    end
    o_rq_valid = i_rst_n && rq_want[rq_src];
    if (32'(rq_src) < NUM_ENGINES) begin
      o_rq = ret_free[rq_src];
    end else if (32'(rq_src) == NUM_ENGINES) begin
      o_rq = wb_rq;
    end else if (32'(rq_src) == NUM_ENGINES + 1) begin
      o_rq = meta_rq;
    end else if (32'(rq_src) == NUM_ENGINES + 2) begin
      o_rq = load_rq;
    end else if (32'(rq_src) == NUM_ENGINES + 3) begin
      o_rq = alloc_rq;
    end else if (32'(rq_src) == NUM_ENGINES + 4) begin
      o_rq = copy_rq;
    end else begin
      o_rq = cmp_rq;
    end
  end

  // Kept apart from the request mux, whose valid the segment buffer's ready depends on
  always_comb begin
    rq_grant = '0;
    rq_grant[rq_src] = o_rq_valid && i_rq_ready;
  end

  assign ret_free_ready = rq_grant[NUM_ENGINES-1:0];
  assign wb_rq_ready = rq_grant[NUM_ENGINES];
  assign meta_rq_ready = rq_grant[NUM_ENGINES+1];
  assign load_rq_ready = rq_grant[NUM_ENGINES+2];
  assign alloc_rq_ready = rq_grant[NUM_ENGINES+3];
  assign copy_rq_ready = rq_grant[NUM_ENGINES+4];
  assign cmp_rq_ready = rq_grant[NUM_ENGINES+5];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_hold_r <= 1'b0;
      rq_hold_src_r <= '0;
    end else begin
      rq_hold_r <= o_rq_valid && !i_rq_ready;
      rq_hold_src_r <= rq_src;
    end
  end

  // Slot state of the last stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_found_r <= '0;
      slot_loaded_r <= '0;
    end else begin
      // A slot is on chip once an item passed the last stage without going to the load
      if (valid_r[4] && !item_r[4].internal && !s4_load_r) begin
        slot_loaded_r[addr_r[4][STATE_ADDR_W-1:1]] <= 1'b1;
      end
      if (drain_take) begin
        slot_loaded_r[i_drain_slot] <= 1'b0;
      end
      if (valid_r[4] && item_r[4].evict && !s4_load_r) begin
        evict_found_r[addr_r[4][STATE_ADDR_W-1:1]] <= !item_r[4].retire &&
            s4_buffered_r && s4_old_count_r != '0;
      end
    end
  end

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
      .i_s3_valid          (valid_r[3]),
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

  // Segment-memory upkeep: a new record is written whole, a direction that starts or stops
  // buffering beside an existing record writes its fields, granted data blocks enter the index
  // block, and the index block and the record are freed once nothing needs them
  assign window_base = result.rcv_nxt - 32'(s4_off_r[7:0] + 8'(s4_advance_r));

  always_comb begin
    logic committed;
    committed = item_r[4].pass2 && s4_commit_r;
    meta_job = '0;
    meta_job.slot = addr_r[4][STATE_ADDR_W-1:1];
    meta_job.dir = addr_r[4][0];
    meta_job.key = item_r[4].key;
    meta_job.flow_id = result.flow_id;
    meta_job.processed = s4_processed_r;
    meta_job.window_base = window_base;
    meta_job.index_block = committed && alloc_index_got ? alloc_index_block : s4_index_block;
    meta_job.ranges = s4_ranges_r;
    meta_job.count = s4_count_r;
    meta_job.hole_since = s4_hole_since;
    meta_job.src_ipv6 = s4_src_ipv6;
    meta_job.src_addr = s4_src_addr;
    meta_job.record_src_ipv6 = s4_record_ipv6;
    meta_job.record_src_addr = s4_record_addr;
    meta_job.first_slice = s4_first_slice;
    meta_job.blocks = job_blocks(s4_index_next, s4_first_slice);
    meta_job.record_block = s4_record_block;
    if (committed) begin
      meta_job.write_record = alloc_record_got;
      meta_job.write_dir = alloc_index_got && !alloc_record_got;
      meta_job.entries = alloc_granted;
      if (alloc_record_got) begin
        meta_job.record_block = alloc_record_block;
      end
    end else if (emptied) begin
      meta_job.free_index  = 1'b1;
      meta_job.free_record = !s4_other_used_r;
      meta_job.write_dir   = s4_other_used_r;
      meta_job.dir_clear   = 1'b1;
    end
    meta_push = valid_r[4] && (committed || emptied);
  end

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
    for (int stage = 1; stage <= STAGES; stage++) begin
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

  // Valid bits of the slot state, cleared when the in-flight entry drains
  assign drain_take = i_drain_valid && o_drain_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_r <= '0;
    end else begin
      if (state_we) begin
        state_valid_r[addr_r[4]] <= 1'b1;
      end
      if (drain_take) begin
        state_valid_r[{i_drain_slot, 1'b0}] <= 1'b0;
        state_valid_r[{i_drain_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  // Counters. Gap records are counted by mly_out as they leave.
  assign evict_count = valid_r[4] && item_r[4].evict && item_r[4].retire && !s4_load_r &&
      ((s4_buffered_r && s4_old_count_r != '0) || evict_found_r[addr_r[4][STATE_ADDR_W-1:1]]);

  always_comb begin
    cnt_nxt = '0;
    cnt_nxt[CNT_RANGE_DROP] = valid_r[4] && s4_range_drop_r;
    cnt_nxt[CNT_QUOTA_DROP] = valid_r[4] && s4_quota_drop_r;
    cnt_nxt[CNT_OOO_DROP] = valid_r[4] && (s4_range_drop_r || s4_quota_drop_r) &&
        !s4_quota_settle_r;
    cnt_nxt[CNT_HOLE_EXPIRED] = valid_r[4] && item_r[4].kind == KIND_AGE && s4_released_r != '0;
    cnt_nxt[CNT_SEG_EVICT] = evict_count;
    cnt_nxt[CNT_CONFLICT] = cmp_conflict;
    cnt_nxt[CNT_RETRANS_TRIM] = valid_r[4] && s4_known_r && s4_trimmed_r;
    cnt_nxt[CNT_CMP_SKIP] = valid_r[4] && s4_compare_skip_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] |-> s4_count_r <= RANGE_W'(MAX_RANGES))
  else $error("mly_reasm: more than eight ranges");
  a_fill_unbound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && fill_pass_r[4] |-> !slot_loaded_r[addr_r[4][STATE_ADDR_W-1:1]])
  else $error("mly_reasm: record loaded twice in one live period");
  a_second_pass_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && item_r[4].pass2 && s4_commit_r |-> s4_need_r == alloc_granted)
  else $error("mly_reasm: second pass needs other blocks than were granted");
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm: segment-buffer request changed while waiting");

  // The records of one result cover the stream from the item's rcv_nxt once: every gap ends where
  // its record starts, each record starts where the one before ended, and the last one ends at
  // the new rcv_nxt, a taken FIN counting as one offset
  logic [OFFSET_W-1:0] cover_end;
  logic cover_any;
  logic cover_joined;

  always_comb begin
    cover_end = s4_off_r;
    cover_any = 1'b0;
    cover_joined = 1'b1;
    for (int k = 0; k < OUTS; k++) begin
      if (s4_outs_r[k].valid) begin
        cover_joined = cover_joined &&
            s4_outs_r[k].offset - OFFSET_W'(s4_outs_r[k].gap) == cover_end;
        cover_end = s4_outs_r[k].offset + OFFSET_W'(s4_outs_r[k].len) + OFFSET_W'(s4_outs_r[k].fin);
        cover_any = 1'b1;
      end
    end
  end

  a_records_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && s4_known_r && cover_any |-> cover_joined)
  else $error("mly_reasm: records of one item leave a hole or overlap");
  a_records_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] && s4_known_r && cover_any |-> cover_end == s4_off_r + OFFSET_W'(s4_advance_r))
  else $error("mly_reasm: records of one item do not end at the new rcv_nxt");
`endif

endmodule
