// Table request and release job of a stage 4 decision in the context manager. A miss asks mly_ftab
// for its record, a full-bucket answer picks the way to replace (skipping ways whose flow is live,
// loading, cached or in the hold register), and a failed write-back gives up its place when nothing
// on chip holds that place. Failed inserts, flows ended after a write error and descriptors that
// park behind a finished walk or onto a walk as it ends become release jobs.
module mly_ctxm_full
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter int unsigned IDX_W = IFT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [RTIME_W-1:0] i_rtime,

    // Stage 4 item
    input logic                                i_p4_valid,
    input lop_e                                i_lop,
    input flow_key_t                           i_key,
    input logic      [   WAY_W-1:0]            i_home_way,
    input logic                                i_insert,
    input logic      [   IDX_W-1:0]            i_tag,
    input bucket_t                             i_bucket,
    input way_t                                i_way,
    input logic      [TAB_WAYS-1:0][WAY_W-1:0] i_victim_order,
    input logic      [TAB_WAYS-1:0]            i_way_valid,

    // What stage 4 read about the bucket
    input logic      [CACHE_WAYS-1:0] i_cache_valid,
    input loc_t      [CACHE_WAYS-1:0] i_cache_loc,
    input logic      [  TAB_WAYS-1:0] i_way_live,
    input logic                       i_bucket_loading,
    input logic                       i_hold_valid,
    input bucket_t                    i_hold_bucket,
    input way_t                       i_hold_way,
    input flow_key_t                  i_entry_key,
    input logic      [     WAY_W-1:0] i_entry_home,
    input logic      [   RTIME_W-1:0] i_entry_rtime,
    input flow_rec_t                  i_werr_rec,

    // Decision of a descriptor
    input logic                  i_alloc,
    input logic                  i_alloc_live,
    input logic      [WAY_W-1:0] i_alloc_way,
    input logic      [IDX_W-1:0] i_park_idx,
    input logic                  i_orphan,
    input rel_mode_e             i_orphan_mode,
    // Record and place of the walk a continuation follows, taken for every job of a descriptor
    input logic                  i_from_desc,
    input flow_rec_t             i_cont_rec,
    input flow_id_t              i_cont_flow_id,
    input logic      [IDX_W-1:0] i_decide_idx,

    output logic      o_werr_pop,
    output logic      o_fq_push,
    output ftab_req_t o_fq_req,
    output logic      o_job_push,
    output job_t      o_job
);

  logic [TAB_WAYS-1:0] loc_cached;
  logic [TAB_WAYS-1:0] excluded;
  logic cand_valid;
  way_t cand_way;
  logic recent_loading;
  logic full_fail;
  logic werr_victim;

  // Allocations of the last two cycles
  logic [1:0] h_alloc_r;
  logic [1:0] h_live_r;
  bucket_t [1:0] h_bucket_r;
  logic [1:0][WAY_W-1:0] h_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_alloc_r <= '0;
    end else begin
      h_alloc_r <= {h_alloc_r[0], i_alloc};
    end
  end

  always_ff @(posedge i_clk) begin
    h_live_r   <= {h_live_r[0], i_alloc_live};
    h_bucket_r <= {h_bucket_r[0], i_bucket};
    h_way_r    <= {h_way_r[0], i_alloc_way};
  end

  // Victim filter for a full bucket
  always_comb begin
    for (int w = 0; w < TAB_WAYS; w++) begin
      loc_cached[w] = 1'b0;
      for (int c = 0; c < CACHE_WAYS; c++) begin
        if (i_cache_valid[c] && (i_cache_loc[c].flow_id.bucket == i_bucket)
            && (32'(i_cache_loc[c].flow_id.way) == w)) begin
          loc_cached[w] = 1'b1;
        end
      end
      // A record waiting in the hold register is still on chip
      if (i_hold_valid && (i_hold_bucket == i_bucket) && (32'(i_hold_way) == w)) begin
        loc_cached[w] = 1'b1;
      end
      // Allocations of the last two cycles were not yet seen by this operation's search
      for (int h = 0; h < 2; h++) begin
        if (h_alloc_r[h] && h_live_r[h] && (h_bucket_r[h] == i_bucket) && (32'(h_way_r[h]) == w))
        begin
          loc_cached[w] = 1'b1;
        end
      end
      excluded[w] = !i_way_valid[w] || i_way_live[w] || loc_cached[w];
    end
    cand_valid = 1'b0;
    cand_way   = '0;
    for (int k = TAB_WAYS - 1; k >= 0; k--) begin
      if (!excluded[i_victim_order[k]]) begin
        cand_valid = 1'b1;
        cand_way   = i_victim_order[k];
      end
    end
  end

  assign recent_loading = (h_alloc_r[0] && !h_live_r[0] && (h_bucket_r[0] == i_bucket))
      || (h_alloc_r[1] && !h_live_r[1] && (h_bucket_r[1] == i_bucket));
  assign full_fail = i_p4_valid && (i_lop == LOP_FULL)
      && (!cand_valid || i_bucket_loading || recent_loading);
  assign o_werr_pop = i_p4_valid && (i_lop == LOP_WERR);
  assign werr_victim = o_werr_pop && !i_way_live[i_way] && !loc_cached[i_way];

  // Table request
  always_comb begin
    o_fq_push = 1'b0;
    o_fq_req = '0;
    o_fq_req.tag = TM_W'(i_park_idx);
    o_fq_req.bucket = i_bucket;
    o_fq_req.home_way = i_home_way;
    o_fq_req.key = i_key;
    if (i_alloc && !i_alloc_live) begin
      o_fq_push = 1'b1;
      o_fq_req.op = i_insert ? FOP_LOOKUP_INSERT : FOP_LOOKUP;
      o_fq_req.rec.body.last_seen = i_rtime;
    end else if (i_p4_valid && (i_lop == LOP_FULL) && !full_fail) begin
      o_fq_push = 1'b1;
      o_fq_req.op = FOP_REPLACE;
      o_fq_req.tag = TM_W'(i_tag);
      o_fq_req.way = cand_way;
      o_fq_req.key = i_entry_key;
      // An operation carries no descriptor, so the new flow's home way and record time come from
      // its entry. The table sets the displaced bit and the hint from the home way.
      o_fq_req.home_way = i_entry_home;
      o_fq_req.rec.body.last_seen = i_entry_rtime;
    end else if (werr_victim) begin
      // A flow ended after a failed write gives up its place, which also clears the bad mark
      o_fq_push = 1'b1;
      o_fq_req.op = FOP_DELETE;
      o_fq_req.way = i_way;
    end
  end

  // Release job
  always_comb begin
    o_job_push = full_fail || werr_victim || i_orphan;
    o_job = '0;
    o_job.mode = i_orphan ? i_orphan_mode : (full_fail ? REL_INSERT_FAIL : REL_WERR_END);
    o_job.idx = i_orphan ? IFT_W'(i_decide_idx) : IFT_W'(i_tag);
    o_job.fill = full_fail;
    o_job.rec = i_werr_rec;
    o_job.flow_id.bucket = i_bucket;
    o_job.flow_id.way = i_way;
    o_job.flow_id.gen = i_werr_rec.body.gen;
    // A continuation dispatches with the record and place of the walk it follows, and a join
    // ignores both
    if (i_from_desc) begin
      o_job.rec = i_cont_rec;
      o_job.flow_id = i_cont_flow_id;
    end
  end

`ifndef SYNTHESIS
  a_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {full_fail, werr_victim, i_orphan}
  ));
`endif

endmodule
