// Releaser of the context manager. It takes one job at a time (a record arrived, a flow was inserted,
// a lookup or an insert failed, a read failed, a victim record came back, or a flow ends after a
// failed write) and walks the entry's parked list one descriptor per cycle while the list is not
// empty. Descriptors parked during the walk are released by the same walk, so a flow's descriptors
// leave in arrival order. A tracked walk leaves the entry live and an untracked or dropping walk
// frees it.
module mly_ctxm_rel
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned ENTRIES = IFT_ENTRIES,
    parameter  int unsigned SLOTS   = TM_SLOTS,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned CNT_W   = $clog2(SLOTS + 1),
    localparam int unsigned CELL_W  = IDX_W - ENGINE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input  logic                     i_job_valid,
    output logic                     o_job_ready,
    input  rel_mode_e                i_job_mode,
    input  logic      [   IDX_W-1:0] i_job_idx,
    input  logic                     i_job_fill,
    input  flow_rec_t                i_job_rec,
    input  flow_id_t                 i_job_flow_id,
    input  logic      [ENGINE_W-1:0] i_job_engine,

    // In-flight table; a park onto the walked entry keeps the walk going
    input  logic              i_park_same,
    output logic [ IDX_W-1:0] o_ift_idx,
    input  logic [ CNT_W-1:0] i_ift_count,
    input  logic [SLOT_W-1:0] i_ift_head,
    output logic              o_fill_valid,
    output logic              o_fill_loc_valid,
    output logic [ WAY_W-1:0] o_fill_way,
    output logic              o_rel_valid,
    output logic              o_rel_tracked,

    // Transaction memory
    output logic   [SLOT_W-1:0] o_tm_slot,
    input  kdesc_t              i_tm_desc,

    // Record location of a newly loaded entry
    input  logic                 i_loc_ok,
    output logic                 o_loc_we,
    output logic     [IDX_W-1:0] o_loc_idx,
    output flow_id_t             o_loc,

    // Dispatch
    output logic                     o_disp_valid,
    output logic      [ENGINE_W-1:0] o_disp_engine,
    output dispatch_t                o_disp,
    input  logic                     i_disp_ok,

    // Frame free of a dropped descriptor
    output logic     o_free_valid,
    output ps_free_t o_free,
    input  logic     i_free_ok,

    // Cell back to its engine after an untracked walk
    output logic             o_cell_valid,
    output logic [IDX_W-1:0] o_cell_idx,
    input  logic             i_cell_ok,

    output logic o_parked_drop,
    output logic o_insert_fail,
    output logic o_job_active
);

  // Active job
  logic job_r;
  logic started_r;
  rel_mode_e mode_r;
  logic [IDX_W-1:0] idx_r;
  logic fill_r;
  flow_rec_t rec_r;
  flow_id_t flow_id_r;
  logic [ENGINE_W-1:0] engine_r;

  // Descriptor read out of the transaction memory
  logic r1_r;
  logic r1_first_r;
  logic r1_victim_r;
  rel_mode_e r1_mode_r;
  logic [IDX_W-1:0] r1_idx_r;

  logic tracked;
  logic victim;
  logic r1_done;
  logic can_issue;
  logic list_done;
  logic job_done;
  logic victim_issue;
  kdesc_t victim_desc;

  assign tracked = (mode_r == REL_RECORD) || (mode_r == REL_NEW);
  assign victim = (mode_r == REL_VICTIM) || (mode_r == REL_WERR_END);
  assign o_ift_idx = idx_r;
  assign o_tm_slot = i_ift_head;

  // Output of the read stage
  assign r1_done = r1_r && ((r1_mode_r == REL_DROP) ? i_free_ok : i_disp_ok);

  // Walk
  assign can_issue = job_r && !victim && (i_ift_count != '0)
      && (!r1_r || r1_done) && (started_r || !fill_r || i_loc_ok);
  // The job ends in the cycle its last descriptor leaves for its engine, so the next job's first
  // release follows one cycle later. Until then new descriptors of the entry park behind the walk.
  assign list_done = job_r && !victim && started_r && (i_ift_count == '0) && (!r1_r || r1_done)
      && !i_park_same;
  // A victim job ends when its dispatch leaves, because the dispatch carries the job's record
  assign victim_issue = job_r && victim && !r1_r && !started_r;
  assign job_done = (job_r && victim && r1_done) || (list_done && (tracked || i_cell_ok));

  assign o_rel_valid = can_issue;
  assign o_rel_tracked = tracked;
  assign o_fill_valid = can_issue && !started_r && fill_r;
  assign o_fill_loc_valid = tracked;
  assign o_fill_way = flow_id_r.way;
  assign o_loc_we = can_issue && !started_r && fill_r && tracked;
  assign o_loc_idx = idx_r;
  assign o_loc = flow_id_r;
  assign o_cell_valid = list_done && !tracked;
  assign o_cell_idx = idx_r;
  assign o_job_ready = !job_r || job_done;
  // A victim job names no entry of its own (its index is the answering request's tag), so only a
  // walk holds back the joins of its entry
  assign o_job_active = job_r && !victim;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= 1'b0;
      started_r <= 1'b0;
      r1_r <= 1'b0;
    end else begin
      if (i_job_valid && o_job_ready) begin
        job_r <= 1'b1;
        started_r <= 1'b0;
      end else if (job_done) begin
        job_r <= 1'b0;
      end else if (can_issue || victim_issue) begin
        started_r <= 1'b1;
      end

      if (can_issue || victim_issue) begin
        r1_r <= 1'b1;
      end else if (r1_done) begin
        r1_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      mode_r <= i_job_mode;
      idx_r <= i_job_idx;
      fill_r <= i_job_fill;
      rec_r <= i_job_rec;
      flow_id_r <= i_job_flow_id;
      engine_r <= i_job_engine;
    end
    if (can_issue || victim_issue) begin
      r1_first_r <= !started_r;
      r1_victim_r <= victim_issue;
      r1_mode_r <= mode_r;
      r1_idx_r <= idx_r;
    end
  end

  // Victim command
  always_comb begin
    victim_desc = '0;
    victim_desc.kind = KIND_CMD;
    victim_desc.cmd.op = (mode_r == REL_WERR_END) ? CMD_WERR_END : CMD_VICTIM;
    victim_desc.cmd.src = CSRC_CTXM;
    victim_desc.cmd.key = rec_r.body.key;
    victim_desc.key = rec_r.body.key;
    victim_desc.no_lookup = 1'b1;
  end

  // Dispatch
  always_comb begin
    o_disp = '0;
    o_disp.desc = r1_victim_r ? victim_desc : i_tm_desc;
    o_disp.ecell = r1_idx_r[CELL_W-1:0];
    o_disp.flow_id = flow_id_r;
    o_disp.rec = rec_r;
    case (r1_mode_r)
      REL_RECORD: o_disp.load = r1_first_r ? LOAD_RECORD : LOAD_JOIN;
      REL_NEW: o_disp.load = r1_first_r ? LOAD_NEW : LOAD_JOIN;
      default: o_disp.load = LOAD_UNTRACKED;
    endcase
  end

  assign o_disp_valid = r1_r && (r1_mode_r != REL_DROP);
  assign o_disp_engine = r1_victim_r ? engine_r : r1_idx_r[IDX_W-1:CELL_W];
  assign o_free_valid = r1_r && (r1_mode_r == REL_DROP);
  assign o_free = i_tm_desc.pkt.store_cell;
  assign o_parked_drop = r1_done && (r1_mode_r == REL_DROP);

  // Every descriptor that would have inserted counts as a failed insert, as if it had asked alone
  assign o_insert_fail = r1_done && (r1_mode_r == REL_INSERT_FAIL)
      && (((i_tm_desc.kind == KIND_PKT) && i_tm_desc.may_insert)
      || ((i_tm_desc.kind == KIND_CMD) && (i_tm_desc.cmd.op == CMD_INSERT)));

`ifndef SYNTHESIS
  // The record travels with the first descriptor of a job, so the job must stay until it leaves
  a_record_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r1_r && r1_first_r && !r1_done |=> r1_r && $stable(
      rec_r
  ));
  a_issue_needs_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) can_issue |-> job_r);
`endif

endmodule
