// Releaser of the context manager. A job (a record arrived, a flow was inserted, a lookup or an insert
// failed, a read failed, a victim record came back, a drain found descriptors parked, or a flow ends
// after a failed write) walks its entry's parked list in stage R0, one descriptor per cycle, and stage
// R1 dispatches each one with everything it needs, so the next job starts in the cycle after the last
// descriptor of a job is read. A descriptor that parks onto an entry that only R1 still holds, or
// onto the walked entry in the cycle R0 reads its last descriptor, gets a continuation job from
// stage 4, so a flow's descriptors leave in arrival order and no job waits on the decision.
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

    // In-flight table; a park onto the walked entry as the job ends keeps the cell
    input  logic              i_park_same,
    output logic              o_ift_load,
    output logic              o_ift_load_valid,
    output logic [ IDX_W-1:0] o_ift_load_idx,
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

    // Reference of a victim ended in its replacer's cell
    output logic             o_victim_ref,
    output logic [IDX_W-1:0] o_victim_idx,

    // Entries being walked: R0's job, and R1's tracked descriptor. A job ending in this cycle
    // names the mode of a continuation for a park onto its entry.
    output logic                  o_job_active,
    output logic                  o_job_ending,
    output rel_mode_e             o_cont_mode,
    output flow_rec_t             o_cont_rec,
    output flow_id_t              o_cont_flow_id,
    output logic                  o_r1_active,
    output logic      [IDX_W-1:0] o_r1_idx
);

  // Job in R0
  logic job_r;
  logic started_r;
  rel_mode_e mode_r;
  logic [IDX_W-1:0] idx_r;
  logic fill_r;
  flow_rec_t rec_r;
  flow_id_t flow_id_r;
  logic [ENGINE_W-1:0] engine_r;

  // Descriptor in R1
  logic r1_r;
  logic r1_first_r;
  logic r1_victim_r;
  logic r1_cell_r;
  rel_mode_e r1_mode_r;
  logic [IDX_W-1:0] r1_idx_r;
  flow_rec_t r1_rec_r;
  flow_id_t r1_flow_id_r;
  logic [ENGINE_W-1:0] r1_engine_r;

  logic tracked;
  logic victim;
  logic r1_free;
  logic r1_done;
  logic can_issue;
  logic last_issue;
  logic empty_job;
  logic job_done;
  logic victim_issue;
  logic r1_in_cell;
  logic r1_load;
  kdesc_t victim_desc;

  function automatic logic is_tracked(rel_mode_e mode);
    return (mode == REL_RECORD) || (mode == REL_NEW) || (mode == REL_JOIN);
  endfunction

  assign tracked = is_tracked(mode_r);
  assign victim = (mode_r == REL_VICTIM) || (mode_r == REL_WERR_END);
  assign o_ift_idx = idx_r;
  assign o_tm_slot = i_ift_head;

  // R1 leaves when its dispatch or frame free is taken, and its cell when that returns too
  assign r1_free = r1_r && (r1_mode_r == REL_DROP);
  assign r1_done = r1_r && (r1_free ? i_free_ok : i_disp_ok) && (!r1_cell_r || i_cell_ok);

  // R0
  assign can_issue = job_r && !victim && (i_ift_count != '0) && (!r1_r || r1_done);
  // The job ends with the read of its entry's last descriptor
  assign last_issue = can_issue && (i_ift_count == CNT_W'(1));
  // Every job is made for a non-empty list, so this only guards against a lost job
  assign empty_job = job_r && !victim && (i_ift_count == '0);
  assign victim_issue = job_r && victim && (!r1_r || r1_done);
  assign r1_in_cell = r1_victim_r && (r1_mode_r == REL_VICTIM);
  assign job_done = last_issue || victim_issue || empty_job;
  assign r1_load = can_issue || victim_issue;

  assign o_rel_valid = can_issue;
  assign o_rel_tracked = tracked;
  assign o_fill_valid = can_issue && !started_r && fill_r;
  assign o_fill_loc_valid = tracked;
  assign o_fill_way = flow_id_r.way;
  assign o_loc_we = can_issue && !started_r && fill_r && tracked;
  assign o_loc_idx = idx_r;
  assign o_loc = flow_id_r;
  assign o_job_ready = !job_r || job_done;
  assign o_ift_load = i_job_valid && o_job_ready;
  assign o_ift_load_valid = i_job_valid;
  assign o_ift_load_idx = i_job_idx;
  // A victim job names no entry of its own (its index is the answering request's tag), so only a
  // walk holds back the joins of its entry
  assign o_job_active = job_r && !victim;
  assign o_job_ending = last_issue || empty_job;
  assign o_cont_mode = tracked ? REL_JOIN : mode_r;
  assign o_cont_rec = rec_r;
  assign o_cont_flow_id = flow_id_r;
  assign o_r1_active = r1_r && !r1_victim_r && is_tracked(r1_mode_r);
  assign o_r1_idx = r1_idx_r;

  // A replaced flow ends in the cell of the entry that replaced it, ahead of that entry's own
  // descriptors. The cell and its mly_reasm slot are idle while the entry loads, and the reference
  // keeps the entry from draining before the victim's reassembly state is ended.
  assign o_victim_ref = victim_issue && (mode_r == REL_VICTIM);
  assign o_victim_idx = idx_r;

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
      end else if (can_issue) begin
        started_r <= 1'b1;
      end

      if (r1_load) begin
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
    if (r1_load) begin
      r1_first_r <= !started_r;
      r1_victim_r <= victim_issue;
      // An untracked walk keeps its cell when a descriptor parks as it ends, for the continuation
      r1_cell_r <= last_issue && !tracked && !i_park_same;
      r1_mode_r <= mode_r;
      r1_idx_r <= idx_r;
      r1_rec_r <= rec_r;
      r1_flow_id_r <= flow_id_r;
      r1_engine_r <= engine_r;
    end
  end

  // Victim command. A replaced flow ends at the time of the descriptor that replaced it, which
  // heads the entry's list and was read when the job was taken.
  always_comb begin
    victim_desc = '0;
    victim_desc.kind = KIND_CMD;
    victim_desc.cmd.op = (r1_mode_r == REL_WERR_END) ? CMD_WERR_END : CMD_VICTIM;
    victim_desc.cmd.src = CSRC_CTXM;
    if (r1_in_cell) begin
      victim_desc.cmd.ts = (i_tm_desc.kind == KIND_CMD) ? i_tm_desc.cmd.ts : i_tm_desc.pkt.ts;
    end
    victim_desc.cmd.key = r1_rec_r.body.key;
    victim_desc.key = r1_rec_r.body.key;
    victim_desc.no_lookup = 1'b1;
  end

  // Dispatch
  always_comb begin
    o_disp = '0;
    o_disp.desc = r1_victim_r ? victim_desc : i_tm_desc;
    o_disp.ecell = r1_idx_r[CELL_W-1:0];
    o_disp.flow_id = r1_flow_id_r;
    o_disp.rec = r1_rec_r;
    case (r1_mode_r)
      REL_RECORD: o_disp.load = r1_first_r ? LOAD_RECORD : LOAD_JOIN;
      REL_NEW: o_disp.load = r1_first_r ? LOAD_NEW : LOAD_JOIN;
      REL_JOIN: o_disp.load = LOAD_JOIN;
      REL_VICTIM: o_disp.load = LOAD_RECORD;
      default: o_disp.load = LOAD_UNTRACKED;
    endcase
  end

  assign o_disp_valid = r1_r && !r1_free && (!r1_cell_r || i_cell_ok);
  assign o_disp_engine = (r1_victim_r && !r1_in_cell) ? r1_engine_r : r1_idx_r[IDX_W-1:CELL_W];
  assign o_free_valid = r1_free && (!r1_cell_r || i_cell_ok);
  assign o_free = i_tm_desc.pkt.store_cell;
  assign o_cell_valid = r1_done && r1_cell_r;
  assign o_cell_idx = r1_idx_r;
  assign o_parked_drop = r1_done && r1_free;

  // Every descriptor that would have inserted counts as a failed insert, as if it had asked alone
  assign o_insert_fail = r1_done && (r1_mode_r == REL_INSERT_FAIL)
      && (((i_tm_desc.kind == KIND_PKT) && i_tm_desc.may_insert)
      || ((i_tm_desc.kind == KIND_CMD) && (i_tm_desc.cmd.op == CMD_INSERT)));

`ifndef SYNTHESIS
  a_r1_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_r && !r1_done |=> r1_r && $stable(
      r1_rec_r
  ) && $stable(
      r1_idx_r
  ) && $stable(
      r1_mode_r
  ));
  a_issue_needs_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) can_issue |-> job_r);
  a_no_empty_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !empty_job);
  a_cell_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid |-> i_cell_ok);
`endif

endmodule
