// Drain of the context manager. When an entry's last reference retires, its record waits in a RAM
// indexed by entry while mly_reasm writes the entry's reassembly state back. Once mly_reasm answers,
// the record is written back once: into the cache, to the table as a delete when the flow ended, or
// straight back to the releaser when descriptors parked on the entry meanwhile. Stage D0 reads the
// location, stage DA hands its cache set to the cache and reads the record, and stage D1 acts once
// no lookup of its cache set is in the stages, so a descriptor parking on the entry is never lost.
module mly_ctxm_drain
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned SET_W      = CACHE_SET_W,
    parameter  int unsigned ENTRIES    = IFT_ENTRIES,
    parameter  int unsigned HOLD_LIMIT = 2,
    localparam int unsigned IDX_W      = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Last retire of an entry
    input  logic                   i_rec_valid,
    input  logic       [IFT_W-1:0] i_rec_idx,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic       [IFT_W-1:0] i_idx,
    input  drain_rec_t             i_rec,

    // Drain handshake with mly_reasm
    output logic             o_reasm_valid,
    input  logic             i_reasm_ready,
    output logic [IFT_W-1:0] o_reasm_slot,
    input  logic             i_done_valid,
    output logic             o_done_ready,
    input  logic [IFT_W-1:0] i_done_slot,
    input  logic             i_done_lost,

    // Record locations of the entries, written when an entry goes live
    input logic                 i_alloc_we,
    input logic     [IFT_W-1:0] i_alloc_idx,
    input flow_id_t             i_alloc_loc,
    input logic                 i_rel_we,
    input logic     [IFT_W-1:0] i_rel_idx,
    input flow_id_t             i_rel_loc,

    // Home way of every new entry
    input logic             i_home_we,
    input logic [IFT_W-1:0] i_home_idx,
    input logic [WAY_W-1:0] i_home,

    // Entry state
    output logic [IFT_W-1:0] o_idx,
    input  logic             i_parked,

    // Lookups in stages 1 to 4, a take or fill of the drain's set a cycle ago, and no room for an
    // evicted record
    input logic [3:0]            i_busy_valid,
    input logic [3:0][SET_W-1:0] i_busy_set,
    input logic                  i_fill_hold,
    input logic                  i_fill_block,

    // Cache set of the drain entering D1
    output logic             o_next_load,
    output logic [SET_W-1:0] o_next_set,

    output logic      o_fq_push,
    output ftab_req_t o_fq_req,
    input  logic      i_fq_acc,

    output logic o_job_push,
    output job_t o_job,
    input  logic i_job_ready,

    output logic                  o_fill_valid,
    output logic      [SET_W-1:0] o_fill_set,
    output loc_t                  o_fill_loc,
    output flow_rec_t             o_fill_rec,

    output logic                   o_drn_valid,
    output logic       [IFT_W-1:0] o_drn_idx,
    output ift_state_e             o_drn_state,
    output logic                   o_free,
    output logic                   o_hold_adm,
    output logic                   o_hold_set_valid
);

  flow_id_t loc;
  flow_id_t loc_r;
  logic head_valid;
  drain_t head;
  logic d0_take;
  logic da_r;
  drain_t da_q;
  logic da_move;
  logic d1_r;
  drain_t d1_q;
  drain_rec_t d1_rec_rd;
  drain_rec_t d1_rec;
  drain_t done_in;
  logic d1_done;
  logic step_r;
  logic [1:0] wait_r;
  logic set_busy;
  logic set_wait;
  logic set_wait_r;

  // Records of draining entries
  mly_ram_1r1w #(
      .WIDTH($bits(drain_rec_t)),
      .DEPTH(ENTRIES)
  ) u_rec (
      .i_clk  (i_clk),
      .i_we   (i_rec_valid),
      .i_waddr(IDX_W'(i_rec_idx)),
      .i_wdata(i_rec),
      .i_re   (da_move),
      .i_raddr(IDX_W'(da_q.idx)),
      .o_rdata(d1_rec_rd)
  );

  // Drains offered to mly_reasm, and its answers, each with a place per entry, so retires never wait
  // for mly_reasm and its answers are always taken
  mly_fifo_ram #(
      .WIDTH(IFT_W),
      .DEPTH(ENTRIES)
  ) u_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_idx),
      .o_valid(o_reasm_valid),
      .i_ready(i_reasm_ready),
      .o_data (o_reasm_slot),
      .o_count()
  );

  assign done_in.idx  = i_done_slot;
  assign done_in.lost = i_done_lost;

  mly_fifo_ram #(
      .WIDTH($bits(drain_t)),
      .DEPTH(ENTRIES)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid),
      .o_ready(o_done_ready),
      .i_data (done_in),
      .o_valid(head_valid),
      .i_ready(d0_take),
      .o_data (head),
      .o_count()
  );

  // Stage D0. Locations written by the lookup stages and by the releaser go to RAMs of their own,
  // so that neither writer waits for the other, and a flag per entry names the last writer.
  flow_id_t alloc_loc_rd;
  flow_id_t rel_loc_rd;
  logic [ENTRIES-1:0] loc_rel_r;
  logic loc_rel;

  assign d0_take = head_valid && (!da_r || da_move);

  mly_ram_1r1w #(
      .WIDTH(FLOW_ID_W),
      .DEPTH(ENTRIES)
  ) u_alloc_loc (
      .i_clk  (i_clk),
      .i_we   (i_alloc_we),
      .i_waddr(IDX_W'(i_alloc_idx)),
      .i_wdata(i_alloc_loc),
      .i_re   (d0_take),
      .i_raddr(IDX_W'(head.idx)),
      .o_rdata(alloc_loc_rd)
  );

  mly_ram_1r1w #(
      .WIDTH(FLOW_ID_W),
      .DEPTH(ENTRIES)
  ) u_rel_loc (
      .i_clk  (i_clk),
      .i_we   (i_rel_we),
      .i_waddr(IDX_W'(i_rel_idx)),
      .i_wdata(i_rel_loc),
      .i_re   (d0_take),
      .i_raddr(IDX_W'(head.idx)),
      .o_rdata(rel_loc_rd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_rel_r <= '0;
    end else begin
      if (i_alloc_we) begin
        loc_rel_r[IDX_W'(i_alloc_idx)] <= 1'b0;
      end
      if (i_rel_we) begin
        loc_rel_r[IDX_W'(i_rel_idx)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d0_take) begin
      loc_rel <= loc_rel_r[IDX_W'(head.idx)];
    end
  end

  assign loc = loc_rel ? rel_loc_rd : alloc_loc_rd;

  logic [WAY_W-1:0] home;
  logic [WAY_W-1:0] home_r;

  mly_ram_1r1w #(
      .WIDTH(WAY_W),
      .DEPTH(ENTRIES)
  ) u_home (
      .i_clk  (i_clk),
      .i_we   (i_home_we),
      .i_waddr(IDX_W'(i_home_idx)),
      .i_wdata(i_home),
      .i_re   (d0_take),
      .i_raddr(IDX_W'(head.idx)),
      .o_rdata(home)
  );

  // Stage DA. The location RAM holds its output until D0 reads again, which it does only as DA
  // moves on.
  assign da_move = da_r && (!d1_r || d1_done);
  assign o_next_load = da_move;
  assign o_next_set = SET_W'(loc.bucket);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      da_r   <= 1'b0;
      d1_r   <= 1'b0;
      step_r <= 1'b0;
      wait_r <= '0;
    end else begin
      if (d0_take) begin
        da_r <= 1'b1;
      end else if (da_move) begin
        da_r <= 1'b0;
      end
      if (da_move) begin
        d1_r <= 1'b1;
      end else if (d1_done) begin
        d1_r <= 1'b0;
      end
      if (d1_done) begin
        step_r <= 1'b0;
      end else if (i_fq_acc) begin
        step_r <= 1'b1;
      end
      if (!d1_r || d1_done) begin
        wait_r <= '0;
      end else if (wait_r != 2'(HOLD_LIMIT)) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d0_take) begin
      da_q <= head;
    end
    if (da_move) begin
      d1_q   <= da_q;
      loc_r  <= loc;
      home_r <= home;
    end
  end

  // Stage D1. A reassembly record that could not be written is no longer pointed to, and both
  // directions go on with nothing buffered from rcv_nxt on, so a later segment opens a new buffer.
  always_comb begin
    d1_rec = d1_rec_rd;
    if (d1_q.lost) begin
      d1_rec.rec.body.rrec_valid = 1'b0;
      for (int d = 0; d < 2; d++) begin
        d1_rec.rec.body.dirs[d].rsum.ooo_active = 1'b0;
        d1_rec.rec.body.dirs[d].rsum.sent_count = '0;
        d1_rec.rec.body.dirs[d].rsum.range_count = '0;
        d1_rec.rec.body.dirs[d].rsum.hole_end = '0;
        d1_rec.rec.body.dirs[d].rsum.blocks = '0;
        d1_rec.rec.body.dirs[d].rsum.at_quota = 1'b0;
      end
    end
  end

  assign o_idx = d1_q.idx;
  assign o_fill_set = SET_W'(loc_r.bucket);
  assign o_fill_loc.flow_id = loc_r;
  assign o_fill_loc.home_way = home_r;
  assign o_fill_rec = d1_rec.rec;
  // A drain that waited for lookups of its set holds back only descriptors of that set. Any other
  // wait holds back every descriptor, because they take the table queue and job queue room it needs.
  // The reason is taken from the cycle before, so admission sees registers only.
  assign set_wait = set_busy || i_fill_hold;
  assign o_hold_adm = (wait_r == 2'(HOLD_LIMIT)) && !set_wait_r;
  assign o_hold_set_valid = (wait_r == 2'(HOLD_LIMIT)) && set_wait_r;

  always_ff @(posedge i_clk) begin
    set_wait_r <= set_wait;
  end

  always_comb begin
    set_busy = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (i_busy_valid[s] && (i_busy_set[s] == o_fill_set)) begin
        set_busy = 1'b1;
      end
    end
  end

  always_comb begin
    o_fq_push = 1'b0;
    o_fq_req = '0;
    o_fq_req.tag = TM_W'(d1_q.idx);
    o_fq_req.bucket = loc_r.bucket;
    o_fq_req.way = loc_r.way;
    o_fq_req.home_way = home_r;
    o_fq_req.key = d1_rec.rec.body.key;
    o_fq_req.op = step_r ? FOP_LOOKUP : FOP_DELETE;
    o_job_push = 1'b0;
    o_job = '0;
    o_job.mode = REL_RECORD;
    o_job.idx = d1_q.idx;
    o_job.rec = d1_rec.rec;
    o_job.flow_id = loc_r;
    o_fill_valid = 1'b0;
    d1_done = 1'b0;
    o_free = 1'b0;
    o_drn_state = IFT_FREE;
    if (d1_r && !set_busy) begin
      if (d1_rec.end_flow) begin
        // Delete, then look the flow up again for descriptors that parked meanwhile
        o_fq_push = 1'b1;
        if (i_fq_acc && (step_r || !i_parked)) begin
          d1_done = 1'b1;
          o_free = !step_r;
          o_drn_state = step_r ? IFT_LOADING : IFT_FREE;
        end
      end else if (i_parked) begin
        o_job_push = i_job_ready;
        d1_done = i_job_ready;
        o_drn_state = IFT_RELEASING;
      end else if (!i_fill_hold && !i_fill_block) begin
        o_fill_valid = 1'b1;
        d1_done = 1'b1;
        o_free = 1'b1;
      end
    end
  end

  assign o_drn_valid = d1_done;
  assign o_drn_idx   = d1_q.idx;

`ifndef SYNTHESIS
  a_act_when_set_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drn_valid |-> !set_busy);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_push |-> i_job_ready);
  a_answer_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> o_done_ready);
  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_loc_writers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_alloc_we && i_rel_we && (i_alloc_idx == i_rel_idx)));

  // One drain per entry at a time, and an answer only for a drain that was sent
  logic [ENTRIES-1:0] sent_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else begin
      if (o_reasm_valid && i_reasm_ready) begin
        sent_r[IDX_W'(o_reasm_slot)] <= 1'b1;
      end
      if (i_done_valid && o_done_ready) begin
        sent_r[IDX_W'(i_done_slot)] <= 1'b0;
      end
    end
  end

  a_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> sent_r[IDX_W'(i_done_slot)]
      || (o_reasm_valid && i_reasm_ready && (o_reasm_slot == i_done_slot)));
  a_drain_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reasm_valid |-> !sent_r[IDX_W'(o_reasm_slot)]);
`endif

endmodule
