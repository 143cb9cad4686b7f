// TCP engine: holds the live records of its 64 cells and takes one dispatch or out-of-order return
// per cycle. An item reads its cell, its new record is decided and written back in the next cycle,
// its records, events, segment and retire are built in the cycle after, and then they are queued.
// The decide stage takes the last write by forwarding, so back-to-back items of one flow never
// stall. A retire leaves only after every record and event queued ahead of it has been taken.
module mly_tcpt
  import mly_pkg::*;
  import mly_tcpt_pkg::*;
#(
    parameter int unsigned ENGINE = 0,
    parameter int unsigned OD_DEPTH = 2,
    parameter int unsigned EV_DEPTH = 4,
    parameter int unsigned RSEG_DEPTH = 4,
    parameter int unsigned RET_DEPTH = 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  cfg_t                         i_cfg,
    // Dispatch from the context manager
    input  logic                         i_disp_valid,
    output logic                         o_disp_ready,
    input  dispatch_t                    i_disp,
    // Retire to the context manager
    output logic                         o_ret_valid,
    input  logic                         i_ret_ready,
    output retire_t                      o_ret,
    // Output descriptors
    output logic                         o_od_valid,
    input  logic                         i_od_ready,
    output odesc_t                       o_od,
    input  logic      [  NUM_QUEUES-1:0] i_queue_full,
    input  logic      [  NUM_QUEUES-1:0] i_queue_pace,
    // Out-of-order path
    output logic                         o_rseg_valid,
    input  logic                         i_rseg_ready,
    output rseg_t                        o_rseg,
    input  logic                         i_rret_valid,
    output logic                         o_rret_ready,
    input  rret_t                        i_rret,
    // Events
    output logic                         o_evt_valid,
    input  logic                         i_evt_ready,
    output event_t                       o_evt,
    output cnt_inc_t                     o_cnt_inc,
    // Payload bytes of data records skipped for a full queue
    output logic                         o_skip_valid,
    output logic      [     QUEUE_W-1:0] o_skip_queue,
    output logic      [SKIP_BYTES_W-1:0] o_skip_bytes
);

  localparam int unsigned RSEG_CW = $clog2(RSEG_DEPTH + 1);

  // Pipeline state
  logic s1_valid_r;
  titem_t s1_item_r;
  logic s2_valid_r;
  titem_t s2_item_r;
  flow_rec_t s2_rec_r;
  flow_rec_t s2_rec_new_r;
  logic s2_is_segment_r;
  logic s2_notice_hit_r;
  logic s2_two_r;
  logic s2_two_room_r;
  logic s2_extra_hit_r;
  logic rret_prio_r;

  // Write-stage forwarding
  logic wr_valid_r;
  logic [ECELL_W-1:0] wr_cell_r;
  flow_rec_t wr_rec_r;

  // Per-cell side state
  bucket_t side_bucket_r[CELLS_PER_ENGINE];
  way_t side_way_r[CELLS_PER_ENGINE];
  logic [15:0] side_h2_r[CELLS_PER_ENGINE];

  // Notices out at mly_reasm whose frame a record holds, counted by first cell of the frame
  logic [PS_CELLS-1:0][NOTICE_W-1:0] notice_held_r;
  logic [1:0] notice_tops_r;

  // Frames owed a free by the next retire from mly_reasm that names them, by first cell
  logic [PS_CELLS-1:0] owed_frame_r;


  logic s0_take;
  logic queue_ready;
  logic [1:0] rseg_left;
  logic [RSEG_CW-1:0] rseg_q_count;
  logic rret_grant;
  logic rret_go;
  logic rret_clear_r;
  logic [2:0] rseg_claims;
  logic rseg_room;
  logic s1_adv;
  logic s1_free;
  logic s2_adv;
  logic s2_free;
  titem_t s0_item;
  logic [ECELL_W-1:0] s0_cell;
  logic [ECELL_W-1:0] s1_cell;
  logic [QUEUE_W-1:0] s0_queue;
  logic s0_malformed;
  titem_t s1_item;
  logic s0_side_we;

  flow_rec_t ram_rdata;
  flow_rec_t s1_rec;
  logic s1_from_cell;
  logic s1_forward;
  logic s1_is_segment;
  flow_rec_t segment_rec;
  tres_t segment_res;
  flow_rec_t control_rec;
  logic control_we;
  tres_t control_res;
  flow_rec_t core_rec;
  logic core_we;
  tres_t core_res;
  // Each decision module is instantiated twice, and each copy drives only half of its outputs
  /* verilator lint_off UNUSEDSIGNAL */
  tres_t decide_segment_res;
  tres_t decide_control_res;
  flow_rec_t build_segment_rec;
  flow_rec_t build_control_rec;
  logic build_notice;
  logic build_owed;
  logic build_control_we;
  logic s2_notice_keep_r;
  tpre_t build_segment_pre;
  tpre_t build_control_pre;
  logic build_segment_defer;
  tslot_t build_segment_slot;
  logic build_control_defer;
  tslot_t build_control_slot;
  tslot_t build_slot_next;
  logic build_slot_keep;
  /* verilator lint_on UNUSEDSIGNAL */
  tpre_t segment_pre;
  tpre_t control_pre;
  tpre_t s2_pre_r;
  logic segment_owed;
  logic s1_forward_r;
  logic cell_we;
  logic notice_room;
  logic segment_notice;
  logic notice_hit;
  logic notice_take;
  logic skipped_take;
  logic end_take;
  logic owed_hit;
  logic [PS_CELL_W-1:0] return_frame;
  logic [PS_CELL_W-1:0] dispatch_frame;
  logic s2_owed_hit_r;
  logic free_room;
  logic end_room;
  logic end_forced;
  logic [1:0] end_gaps;
  logic free_take;
  logic s2_free_room_r;
  logic s2_end_room_r;
  logic two_room;
  logic extra_hit;
  logic [CELLS_PER_ENGINE-1:0] extra_retire_r;
  logic [ITEMS_W-1:0] ram_items;
  logic [ITEMS_W-1:0] wr_items_r;
  logic [ITEMS_W-1:0] s1_items;
  logic [ITEMS_W-1:0] items_new;
  logic [1:0] items_sent;
  logic own_retire;
  logic quiet;
  logic s2_quiet_r;
  logic s0_may_end;
  logic s1_may_end_r;
  logic slot_room;
  logic end_defer;
  logic end_sent;
  tslot_t end_slot;
  logic segment_end_defer;
  tslot_t segment_end_slot;
  logic control_end_defer;
  tslot_t control_end_slot;
  logic slot_hit;
  tslot_t slot_now;
  tslot_t slot_next;
  logic slot_keep;
  logic flush_valid;
  logic flush_take;
  logic [END_SLOT_W-1:0] flush_slot;
  logic [15:0] flush_h2;
  logic s2_slot_hit_r;
  tslot_t s2_slot_r;


  // A dispatch is taken only while the segment queue has room for every segment that the items
  // in flight may still push. Otherwise the queue stage could wait on mly_reasm, which waits for
  // this engine to take its return items, and both would stop.
  assign rseg_claims = 3'(s1_valid_r && !s1_item_r.is_rret) +
      3'(s2_valid_r && !s2_item_r.is_rret) + 3'(s2_valid_r && s2_two_r) +
      3'(rseg_left);
  assign rseg_room = 32'(rseg_q_count) + 32'(rseg_claims) < RSEG_DEPTH;

  // A port reuse may send the old flow's end item and the new flow's first segment, but only while
  // the segment queue has room for both and for a dispatch accepted in the same cycle. Its cell
  // then owes one retire that stands for no dispatch.
  assign two_room = 32'(rseg_q_count) + 32'(s2_valid_r && !s2_item_r.is_rret) +
      32'(s2_valid_r && s2_two_r) + 32'(rseg_left) + 32'd3 <= RSEG_DEPTH &&
      !extra_retire_r[s1_cell];
  assign extra_hit = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_RETIRE &&
      extra_retire_r[s1_cell];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_retire_r <= '0;
    end else if (s1_adv && s1_is_segment && decide_segment_res.rseg_two) begin
      extra_retire_r[s1_cell] <= 1'b1;
    end else if (s1_adv && extra_hit) begin
      extra_retire_r[s1_cell] <= 1'b0;
    end
  end

  // Records from mly_reasm wait while their queue asks for pacing. The queue is looked up from the
  // waiting item in one cycle and used in the next, so a record is taken one cycle after it
  // arrives at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rret_clear_r <= 1'b0;
    end else begin
      rret_clear_r <= i_rret_valid && !o_rret_ready &&
          !i_queue_pace[QUEUE_W'((21'(i_rret.odesc.h2_low) * 21'(i_cfg.queue_count)) >> 16)];
    end
  end

  assign rret_go = i_rret.kind != RRET_OUTPUT || rret_clear_r;

  // Input arbitration: the return channel wins every other contended cycle, and the rare flush of
  // an end slot goes ahead of both
  assign rret_grant = !flush_valid && i_rret_valid && rret_go &&
      (!i_disp_valid || rret_prio_r || !rseg_room || !slot_room || !notice_room);
  assign o_disp_ready = i_rst_n && s1_free && !flush_valid && !rret_grant && rseg_room &&
      slot_room && notice_room;
  assign o_rret_ready = i_rst_n && s1_free && rret_grant;
  assign flush_take = i_rst_n && s1_free && flush_valid;
  assign s0_take = (i_disp_valid && o_disp_ready) || (i_rret_valid && o_rret_ready) || flush_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rret_prio_r <= 1'b0;
    end else if (i_rret_valid && o_rret_ready) begin
      rret_prio_r <= 1'b0;
    end else if (i_rret_valid && i_disp_valid && o_disp_ready) begin
      rret_prio_r <= 1'b1;
    end
  end

  // Item assembly and queue selection
  assign s0_cell = rret_grant ? i_rret.ecell : i_disp.ecell;

  always_comb begin
    s0_item = '0;
    s0_item.is_rret = rret_grant;
    s0_item.disp = i_disp;
    s0_item.rret = i_rret;
    // Commands carry their own time
    s0_item.ts = (i_disp.desc.kind == KIND_CMD) ? i_disp.desc.cmd.ts : i_disp.desc.pkt.ts;
    s0_item.now = RTIME_W'(s0_item.ts >> i_cfg.time_shift);
    s0_item.seq_end = i_disp.desc.pkt.seq + 32'(i_disp.desc.pkt.pl_len);
    s0_item.seq_end_fin = i_disp.desc.pkt.seq + 32'(i_disp.desc.pkt.pl_len) + 32'd1;
    s0_item.seq_prev = i_disp.desc.pkt.seq - 32'd1;
    s0_item.ack_prev = i_disp.desc.pkt.ack - 32'd1;
    s0_item.isn_init_next = i_disp.desc.ho.isn_init + 32'd1;
    s0_item.isn_resp_next = i_disp.desc.ho.isn_resp + 32'd1;
    if (flush_valid) begin
      s0_item.is_slot = 1'b1;
      s0_item.slot = flush_slot;
      s0_item.disp = '0;
      s0_item.rret = '0;
      s0_item.h2_low = flush_h2;
    end else if (rret_grant) begin
      // A returned record goes to the queue of its own H2. The cell's may already be that of the
      // flow that replaced a victim.
      s0_item.h2_low = (i_rret.kind == RRET_OUTPUT) ? i_rret.odesc.h2_low : side_h2_r[i_rret.ecell];
      s0_item.bucket = side_bucket_r[i_rret.ecell];
      s0_item.way = side_way_r[i_rret.ecell];
    end else if (i_disp.load == LOAD_JOIN && i_disp.desc.kind != KIND_EXC) begin
      // A join names only its cell, so the place comes from the cell's side state
      s0_item.h2_low = i_disp.desc.h2[15:0];
      s0_item.bucket = side_bucket_r[i_disp.ecell];
      s0_item.way = side_way_r[i_disp.ecell];
    end else begin
      s0_item.h2_low = i_disp.desc.h2[15:0];
      s0_item.bucket = i_disp.flow_id.bucket;
      s0_item.way = i_disp.flow_id.way;
    end
  end

  // Records of malformed frames go to queue 0, so their flag is that of queue 0
  assign s0_malformed = !flush_valid && !rret_grant && i_disp.desc.kind == KIND_EXC &&
      i_disp.desc.pkt.err != PERR_NONE && i_disp.desc.pkt.err != PERR_PROTO;
  assign s0_queue = s0_malformed ? '0 :
      QUEUE_W'((21'(s0_item.h2_low) * 21'(i_cfg.queue_count)) >> 16);
  assign s0_side_we = s0_take && !flush_valid && !rret_grant && i_disp.desc.kind != KIND_EXC &&
      (i_disp.load == LOAD_RECORD || i_disp.load == LOAD_NEW);

  always_ff @(posedge i_clk) begin
    if (s0_side_we) begin
      side_bucket_r[i_disp.ecell] <= i_disp.flow_id.bucket;
      side_way_r[i_disp.ecell] <= i_disp.flow_id.way;
      side_h2_r[i_disp.ecell] <= i_disp.desc.h2[15:0];
    end
  end

  // Read stage register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_free) begin
      s1_valid_r <= s0_take;
    end
  end

  // A dispatch that could end a flow with its stream incomplete (a command, an RST or a completed
  // handshake) takes an end slot in the decide stage, so dispatches wait while the slots left
  // would not cover it and the one ahead of it. We count every such dispatch rather than decode
  // the item, to keep the decision off the ready path.
  assign s0_may_end = i_disp.desc.kind == KIND_CMD ||
      (i_disp.load != LOAD_UNTRACKED && i_disp.desc.kind != KIND_EXC &&
       (i_disp.desc.pkt.flags.rst || i_disp.desc.ho.state == HO_DONE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_may_end_r <= 1'b0;
    end else if (s1_free) begin
      s1_may_end_r <= s0_take && !flush_valid && !rret_grant && s0_may_end;
    end
  end

  // Queue of an ended flow without H2. mly_ctxm keeps no H2 for a victim or a write-error end, so
  // such an item with a final gap or reassembly state waits in the decide stage while H2 is
  // computed from its key, and its gaps and end item carry the flow's own H2. It is rare, so we
  // take the hash's latency rather than give it a stage.
  localparam int unsigned HASH_LATENCY = 11;
  localparam int unsigned HASH_WAIT_W = $clog2(HASH_LATENCY + 1);
  logic s0_needs_h2;
  logic s1_h2_wait_r;
  logic h2_done;
  logic [QUEUE_W-1:0] ended_queue;
  logic [HASH_WAIT_W-1:0] hash_wait_r;
  logic [31:0] ended_h2;

  assign s0_needs_h2 = !flush_valid && !rret_grant && i_disp.desc.kind == KIND_CMD &&
      (i_disp.load == LOAD_UNTRACKED || i_disp.load == LOAD_RECORD) &&
      (i_disp.desc.cmd.op == CMD_VICTIM || i_disp.desc.cmd.op == CMD_WERR_END) &&
      (i_disp.rec.body.dirs[0].rsum.gap_pending || i_disp.rec.body.dirs[1].rsum.gap_pending ||
       (i_disp.load == LOAD_RECORD && (i_disp.rec.body.rrec_valid ||
        i_disp.rec.body.dirs[0].rsum.ooo_active || i_disp.rec.body.dirs[1].rsum.ooo_active)));
  assign h2_done = s1_valid_r && s1_h2_wait_r && 32'(hash_wait_r) == HASH_LATENCY;
  assign ended_queue = QUEUE_W'((21'(ended_h2[15:0]) * 21'(i_cfg.queue_count)) >> 16);

  mly_key_hash u_ended_h2 (
      .i_clk     (i_clk),
      .i_en      (s1_valid_r && s1_h2_wait_r),
      .i_key     (s1_item_r.disp.rec.body.key),
      .i_hash_key(i_cfg.h2_key),
      .o_hash    (ended_h2)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_h2_wait_r <= 1'b0;
      hash_wait_r  <= '0;
    end else if (s0_take) begin
      s1_h2_wait_r <= s0_needs_h2;
      hash_wait_r  <= '0;
    end else if (h2_done) begin
      s1_h2_wait_r <= 1'b0;
    end else if (s1_valid_r && s1_h2_wait_r) begin
      hash_wait_r <= hash_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_take) begin
      s1_item_r <= s0_item;
      s1_item_r.out_queue <= s0_queue;
    end else if (h2_done) begin
      s1_item_r.h2_low <= ended_h2[15:0];
      s1_item_r.out_queue <= ended_queue;
      s1_item_r.disp.desc.h2 <= ended_h2;
    end
  end

  // Cell records
  mly_ram_1r1w #(
      .WIDTH(ITEMS_W + $bits(flow_rec_t)),
      .DEPTH(CELLS_PER_ENGINE)
  ) u_cells (
      .i_clk  (i_clk),
      .i_we   (cell_we),
      .i_waddr(s1_cell),
      .i_wdata({items_new, core_rec}),
      .i_re   (s0_take),
      .i_raddr(s0_cell),
      .o_rdata({ram_items, ram_rdata})
  );

  // The queue flag is read in the decide stage, so that at most the records of the two later
  // stages and the record queue were decided against an old flag.
  always_comb begin
    s1_item = s1_item_r;
    s1_item.queue_full = i_queue_full[s1_item_r.out_queue];
  end

  // Record select with forwarding from the last write
  assign s1_cell = s1_item_r.is_rret ? s1_item_r.rret.ecell : s1_item_r.disp.ecell;
  assign s1_from_cell = s1_item_r.is_rret || s1_item_r.disp.load == LOAD_JOIN;
  assign s1_forward = s1_forward_r;

  // The forwarding match is found while the item waits for its read, against the cell that the
  // write register will hold when the item decides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_forward_r <= 1'b0;
    end else if (s1_free) begin
      s1_forward_r <= cell_we ? (s0_cell == s1_cell) : (wr_valid_r && s0_cell == wr_cell_r);
    end
  end

  always_comb begin
    if (!s1_from_cell) begin
      s1_rec = s1_item_r.disp.rec;
    end else if (s1_forward) begin
      s1_rec = wr_rec_r;
    end else begin
      s1_rec = ram_rdata;
    end
  end

  // Items of the cell's flow inside mly_reasm. A loaded or new record starts a flow with none,
  // because mly_ctxm hands out a cell only after every retire of its last entry, and a flow that
  // ends through mly_reasm hands its items to an end slot.
  always_comb begin
    if (!s1_from_cell) begin
      s1_items = '0;
    end else if (s1_forward) begin
      s1_items = wr_items_r;
    end else begin
      s1_items = ram_items;
    end
  end

  assign quiet = s1_items == '0;
  assign items_sent = s1_is_segment ?
      2'(decide_segment_res.rseg_valid) + 2'(decide_segment_res.rseg_two) :
      2'(decide_control_res.rseg_valid);
  // A retire of an item sent before the cell's record was loaded finds no count to take, so the
  // count stops at zero
  assign own_retire = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_RETIRE && !slot_hit &&
      s1_items != '0;
  assign end_defer = s1_valid_r && (s1_is_segment ? segment_end_defer : control_end_defer);
  assign end_slot = s1_is_segment ? segment_end_slot : control_end_slot;
  // The end item takes the flow's items along to the slot, and a port reuse keeps only the new
  // flow's segment in the cell
  assign end_sent = s1_is_segment ?
      (decide_segment_res.rseg_two ||
       (decide_segment_res.rseg_valid && decide_segment_res.rseg.op == ROP_END)) :
      (decide_control_res.rseg_valid && decide_control_res.rseg.op == ROP_END);
  assign items_new = end_sent ? ITEMS_W'(decide_segment_res.rseg_two && s1_is_segment) :
      s1_items + ITEMS_W'(items_sent) - ITEMS_W'(own_retire);

  mly_tcpt_ends #(
      .ENGINE(ENGINE)
  ) u_ends (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_may_end    (s1_valid_r && s1_may_end_r),
      .o_room       (slot_room),
      .i_queue_full (i_queue_full),
      .o_flush_valid(flush_valid),
      .o_flush_slot (flush_slot),
      .o_flush_h2   (flush_h2),
      .i_flush_take (flush_take),
      .i_adv        (s1_adv),
      .i_item       (s1_item_r),
      .i_cell       (s1_cell),
      .o_hit        (slot_hit),
      .o_slot       (slot_now),
      .i_new        (end_defer),
      .i_new_slot   (end_slot),
      .i_new_left   (end_sent ? s1_items + 1'b1 : '0),
      .i_next       (slot_next),
      .i_keep       (slot_keep)
  );

  // Decide stage: the new record, and the compares and sums that the build stage needs
  mly_tcpt_core #(
      .BUILD(1'b0)
  ) u_decide_segment (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s1_valid_r && s1_is_segment),
      .i_item       (s1_item),
      .i_rec        (s1_rec),
      .i_rec_new    ('0),
      .i_two_room   (two_room),
      .i_quiet      (quiet),
      .i_pre        ('0),
      .o_rec        (segment_rec),
      .o_res        (decide_segment_res),
      .o_notice_keep(segment_notice),
      .o_free_owed  (segment_owed),
      .o_end_defer  (segment_end_defer),
      .o_end_slot   (segment_end_slot),
      .o_pre        (segment_pre)
  );

  mly_tcpt_ctl #(
      .BUILD(1'b0)
  ) u_decide_control (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s1_valid_r && !s1_is_segment),
      .i_cfg       (i_cfg),
      .i_item      (s1_item),
      .i_rec       (s1_rec),
      .i_rec_new   ('0),
      .i_notice_hit(notice_hit),
      .i_owed_hit  (owed_hit),
      .i_free_room (free_room),
      .i_end_room  (end_room),
      .i_extra_hit (extra_hit),
      .i_slot_hit  (slot_hit),
      .i_slot      (slot_now),
      .i_pre       ('0),
      .o_rec       (control_rec),
      .o_rec_we    (control_we),
      .o_res       (decide_control_res),
      .o_end_defer (control_end_defer),
      .o_end_slot  (control_end_slot),
      .o_slot      (slot_next),
      .o_slot_keep (slot_keep),
      .o_pre       (control_pre)
  );

  assign s1_is_segment = !s1_item_r.is_slot && !s1_item_r.is_rret &&
      s1_item_r.disp.desc.kind == KIND_PKT &&
      s1_item_r.disp.load != LOAD_UNTRACKED;
  assign core_rec = s1_is_segment ? segment_rec : control_rec;
  assign core_we = s1_is_segment || control_we;

  assign s1_adv = s1_valid_r && s2_free && !s1_h2_wait_r;
  assign s1_free = !s1_valid_r || s1_adv;
  assign cell_we = s1_adv && core_we;

  // Notice counts. A notice's retire would free its frame like a pure ACK's, but the frame belongs
  // to the record queued for the segment, so we count such notices per frame and clear free_frame
  // on as many retires that name the frame. The frame can be freed and used again while a notice
  // is out, and a retire of the new use may then arrive first. That one frees nothing and the
  // notice's retire frees the frame instead, which is later but never early.
  assign return_frame = s1_item_r.rret.odesc.store_cell;
  assign dispatch_frame = s1_item_r.disp.desc.pkt.store_cell;
  assign notice_take = s1_is_segment && segment_notice;
  assign notice_hit = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_RETIRE &&
      s1_item_r.rret.odesc.free_frame && notice_held_r[return_frame] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_held_r <= '0;
    end else if (s1_adv && notice_take) begin
      notice_held_r[dispatch_frame] <= notice_held_r[dispatch_frame] + 1'b1;
    end else if (s1_adv && notice_hit) begin
      notice_held_r[return_frame] <= notice_held_r[return_frame] - 1'b1;
    end
  end

  // Dispatches wait while a frame's count is at its top. The dispatch taken beside the one that
  // tops a frame can top a second, so at most two are there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_tops_r <= '0;
    end else if (s1_adv && notice_take && notice_held_r[dispatch_frame] == NOTICE_MAX - 1'b1) begin
      notice_tops_r <= notice_tops_r + 1'b1;
    end else if (s1_adv && notice_hit && notice_held_r[return_frame] == NOTICE_MAX) begin
      notice_tops_r <= notice_tops_r - 1'b1;
    end
  end

  assign notice_room = notice_tops_r == '0;

  // Owed frames. The frame of a returned record skipped for a full queue, and that of a packet
  // whose retire is replaced by an end item, would never be freed, because mly_reasm's retire that
  // follows frees nothing. One bit per packet-store cell keeps every such frame.
  assign skipped_take = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_OUTPUT &&
      s1_item.queue_full && s1_item_r.rret.odesc.free_frame &&
      s1_item_r.rret.odesc.src == OSRC_STORE;
  assign end_take = s1_is_segment && segment_owed;
  assign owed_hit = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_RETIRE &&
      owed_frame_r[return_frame];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_frame_r <= '0;
    end else if (s1_adv && skipped_take) begin
      owed_frame_r[return_frame] <= 1'b1;
    end else if (s1_adv && end_take) begin
      owed_frame_r[dispatch_frame] <= 1'b1;
    end else if (s1_adv && owed_hit) begin
      owed_frame_r[return_frame] <= 1'b0;
    end
  end

  // Records sent to a full queue anyway: free-only descriptors, and the final gaps of victim and
  // write-error ends, whose record is not kept. While the flag stays high an engine sends at most
  // FORCED_LIMIT of them to the queue, which with the records decided before the flag rose fits
  // the room mly_out keeps above the mark for one engine. Past that, a skipped block stays
  // allocated and such a final gap is lost.
  localparam int unsigned FORCED_LIMIT = 2;
  localparam int unsigned FORCED_W = $clog2(FORCED_LIMIT + 1);
  logic [NUM_QUEUES-1:0][FORCED_W-1:0] forced_r;

  assign free_room = 32'(forced_r[s1_item_r.out_queue]) < FORCED_LIMIT;
  assign free_take = s1_item_r.is_rret && s1_item_r.rret.kind == RRET_OUTPUT &&
      s1_item.queue_full && s1_item_r.rret.odesc.free_frame &&
      s1_item_r.rret.odesc.src == OSRC_SEGMENT && free_room;

  assign end_gaps = 2'(s1_item_r.disp.rec.body.dirs[0].rsum.gap_pending) +
      2'(s1_item_r.disp.rec.body.dirs[1].rsum.gap_pending);
  assign end_room = 32'(forced_r[s1_item_r.out_queue]) + 32'(end_gaps) <= FORCED_LIMIT;
  assign end_forced = !s1_item_r.is_rret && s1_item_r.disp.desc.kind == KIND_CMD &&
      (s1_item_r.disp.load == LOAD_UNTRACKED || s1_item_r.disp.load == LOAD_RECORD) &&
      (s1_item_r.disp.desc.cmd.op == CMD_VICTIM || s1_item_r.disp.desc.cmd.op == CMD_WERR_END) &&
      s1_item.queue_full && end_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forced_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!i_queue_full[q]) begin
          forced_r[q] <= '0;
        end else if (s1_adv && s1_item_r.out_queue == QUEUE_W'(q)) begin
          forced_r[q] <= forced_r[q] + FORCED_W'(free_take) +
              FORCED_W'(end_forced ? end_gaps : 2'd0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (cell_we) begin
      wr_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_we) begin
      wr_cell_r  <= s1_cell;
      wr_rec_r   <= core_rec;
      wr_items_r <= items_new;
    end
  end

  // Build stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s2_free) begin
      s2_valid_r <= s1_adv;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_adv) begin
      s2_item_r <= s1_item;
      s2_rec_r <= s1_rec;
      s2_rec_new_r <= core_rec;
      s2_is_segment_r <= s1_is_segment;
      s2_notice_hit_r <= notice_hit;
      s2_owed_hit_r <= owed_hit;
      s2_free_room_r <= free_room;
      s2_end_room_r <= end_room;
      s2_two_room_r <= two_room;
      s2_extra_hit_r <= extra_hit;
      s2_quiet_r <= quiet;
      s2_slot_hit_r <= slot_hit;
      s2_slot_r <= slot_now;
      s2_two_r <= s1_is_segment && decide_segment_res.rseg_two;
      s2_notice_keep_r <= s1_is_segment && segment_notice;
      s2_pre_r <= s1_is_segment ? segment_pre : control_pre;
    end
  end

  // Build stage: the results, from the decisions carried in s2_pre_r and the record written
  mly_tcpt_core #(
      .BUILD(1'b1)
  ) u_build_segment (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s2_valid_r && s2_is_segment_r),
      .i_item       (s2_item_r),
      .i_rec        (s2_rec_r),
      .i_rec_new    (s2_rec_new_r),
      .i_two_room   (s2_two_room_r),
      .i_quiet      (s2_quiet_r),
      .i_pre        (s2_pre_r),
      .o_rec        (build_segment_rec),
      .o_res        (segment_res),
      .o_notice_keep(build_notice),
      .o_free_owed  (build_owed),
      .o_end_defer  (build_segment_defer),
      .o_end_slot   (build_segment_slot),
      .o_pre        (build_segment_pre)
  );

  mly_tcpt_ctl #(
      .BUILD(1'b1)
  ) u_build_control (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s2_valid_r && !s2_is_segment_r),
      .i_cfg       (i_cfg),
      .i_item      (s2_item_r),
      .i_rec       (s2_rec_r),
      .i_rec_new   (s2_rec_new_r),
      .i_notice_hit(s2_notice_hit_r),
      .i_owed_hit  (s2_owed_hit_r),
      .i_free_room (s2_free_room_r),
      .i_end_room  (s2_end_room_r),
      .i_extra_hit (s2_extra_hit_r),
      .i_slot_hit  (s2_slot_hit_r),
      .i_slot      (s2_slot_r),
      .i_pre       (s2_pre_r),
      .o_rec       (build_control_rec),
      .o_rec_we    (build_control_we),
      .o_res       (control_res),
      .o_end_defer (build_control_defer),
      .o_end_slot  (build_control_slot),
      .o_slot      (build_slot_next),
      .o_slot_keep (build_slot_keep),
      .o_pre       (build_control_pre)
  );

  always_comb begin
    core_res = s2_is_segment_r ? segment_res : control_res;
    core_res.ret.rec = s2_rec_new_r;
  end

  assign s2_adv  = s2_valid_r && queue_ready;
  assign s2_free = !s2_valid_r || s2_adv;

  // Queue stage
  mly_tcpt_queue #(
      .ENGINE    (ENGINE),
      .OD_DEPTH  (OD_DEPTH),
      .EV_DEPTH  (EV_DEPTH),
      .RSEG_DEPTH(RSEG_DEPTH),
      .RET_DEPTH (RET_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (s2_valid_r),
      .o_ready     (queue_ready),
      .i_res       (core_res),
      .o_rseg_left (rseg_left),
      .o_rseg_count(rseg_q_count),
      .o_ret_valid (o_ret_valid),
      .i_ret_ready (i_ret_ready),
      .o_ret       (o_ret),
      .o_od_valid  (o_od_valid),
      .i_od_ready  (i_od_ready),
      .o_od        (o_od),
      .o_rseg_valid(o_rseg_valid),
      .i_rseg_ready(i_rseg_ready),
      .o_rseg      (o_rseg),
      .o_evt_valid (o_evt_valid),
      .i_evt_ready (i_evt_ready),
      .o_evt       (o_evt),
      .o_cnt_inc   (o_cnt_inc),
      .o_skip_valid(o_skip_valid),
      .o_skip_queue(o_skip_queue),
      .o_skip_bytes(o_skip_bytes)
  );

`ifndef SYNTHESIS
  // Reference copy of every cell for the forwarding check
  flow_rec_t shadow_rec[CELLS_PER_ENGINE];
  logic [CELLS_PER_ENGINE-1:0] shadow_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid <= '0;
    end else if (cell_we) begin
      shadow_rec[s1_cell]   <= core_rec;
      shadow_valid[s1_cell] <= 1'b1;
    end
  end

  a_forward_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_from_cell && shadow_valid[s1_cell] |-> s1_rec == shadow_rec[s1_cell])
  else $error("mly_tcpt %0d: cell %0d read a stale record", ENGINE, s1_cell);
  a_two_items_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_is_segment && decide_segment_res.rseg_two |-> two_room);
  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_disp_valid && o_disp_ready && i_rret_valid && o_rret_ready));
  a_one_retire_per_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_item_r.is_rret && !s2_item_r.is_slot |->
      core_res.ret_valid != core_res.rseg_valid);
  a_build_same_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_is_segment_r ? build_segment_rec : build_control_rec) == s2_rec_new_r);
  a_build_same_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_is_segment_r |-> build_notice == s2_notice_keep_r);
  a_notice_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && notice_take |-> notice_held_r[dispatch_frame] != NOTICE_MAX)
  else $error("mly_tcpt %0d: frame %0d has too many notices out", ENGINE, dispatch_frame);
  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_adv && skipped_take |-> !owed_frame_r[return_frame])
  else $error("mly_tcpt %0d: frame %0d owed twice", ENGINE, return_frame);
  a_owed_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_adv && end_take |-> !owed_frame_r[dispatch_frame])
  else $error("mly_tcpt %0d: frame %0d owed twice", ENGINE, dispatch_frame);
  a_owed_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_disp_valid && o_disp_ready && i_disp.desc.kind != KIND_CMD |->
      !owed_frame_r[i_disp.desc.pkt.store_cell])
  else
    $error(
        "mly_tcpt %0d: frame %0d arrived again while owed a free",
        ENGINE,
        i_disp.desc.pkt.store_cell
    );
  a_notice_tops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_tops_r <= 2'd2);
  a_forced_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_adv && s1_item.queue_full |-> 32'(forced_r[s1_item_r.out_queue]) <= FORCED_LIMIT);
  a_end_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_defer |-> s1_may_end_r);
  a_items_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_adv && !end_sent |-> 32'(s1_items) + 32'(items_sent) < 2 ** ITEMS_W);
  a_core_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> 32'(core_res.od_count) <= MAX_OD);
`endif

endmodule
