// Acceptance of the out-of-order path. Every cycle we take at most one item for the pipeline,
// round-robin over the four engines, the pass after a record load, the second pass of a segment
// after its allocations, the retire of a copied segment and the pass after a compare. An item waits
// while its flow has an item in the pipeline, while its flow or direction is locked by a unit
// behind the pipeline, and while a unit it may need or its engine's result queue has no room.
module mly_reasm_accept
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned STAGES      = 4,
    parameter  int unsigned ALLOC_DEPTH = 4,
    parameter  int unsigned COPY_DEPTH  = 8,
    parameter  int unsigned META_DEPTH  = 4,
    parameter  int unsigned CMP_DEPTH   = 8,
    parameter  int unsigned LOAD_DEPTH  = 4,
    parameter  int unsigned WB_WAITS    = 4,
    parameter  int unsigned COPY_WAITS  = 8,
    parameter  int unsigned META_WAITS  = 5,
    localparam int unsigned REQ_LOAD    = NUM_ENGINES,
    localparam int unsigned REQ_AGAIN   = NUM_ENGINES + 1,
    localparam int unsigned REQ_COPIED  = NUM_ENGINES + 2,
    localparam int unsigned REQ_CMP     = NUM_ENGINES + 3,
    localparam int unsigned REQUESTERS  = NUM_ENGINES + 4,
    localparam int unsigned REQ_W       = $clog2(REQUESTERS),
    localparam int unsigned RES_CNT_W   = $clog2(RES_DEPTH + 1),
    localparam int unsigned FLIGHT_W    = $clog2(STAGES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_ENGINES-1:0] i_rseg_valid,
    output logic [NUM_ENGINES-1:0] o_rseg_ready,
    input rseg_t [NUM_ENGINES-1:0] i_rseg,
    input logic i_load_valid,
    input ritem_t i_load_item,
    output logic o_load_take,
    input logic i_again_valid,
    input ritem_t i_again_item,
    input logic [STATE_ADDR_W-1:0] i_again_addr,
    output logic o_again_take,
    input logic i_copied_valid,
    input ritem_t i_copied_item,
    input logic [STATE_ADDR_W-1:0] i_copied_addr,
    output logic o_copied_take,
    input logic i_cmp_valid,
    input ritem_t i_cmp_item,
    input logic [STATE_ADDR_W-1:0] i_cmp_addr,
    output logic o_cmp_take,
    input logic [STAGES:1] i_stage_valid,
    input logic [STAGES:1][STATE_ADDR_W-1:0] i_stage_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input ritem_t i_s4_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_s4_load,
    input logic i_s4_in_path,
    input logic [STATES-1:0] i_used,
    input logic [COPY_WAITS-1:0] i_copy_wait_valid,
    input logic [COPY_WAITS-1:0][STATE_ADDR_W-1:0] i_copy_wait_addr,
    input logic [META_WAITS-1:0] i_meta_wait_valid,
    input logic [META_WAITS-1:0][STATE_ADDR_W-1:0] i_meta_wait_addr,
    // A write-back reads the slot rows in this cycle
    input logic i_pause,
    input logic [IFT_ENTRIES-1:0] i_slot_loaded,
    input logic [ALLOC_DEPTH:0] i_alloc_lock_valid,
    input logic [ALLOC_DEPTH:0][STATE_ADDR_W-1:0] i_alloc_lock_addr,
    input logic [CMP_DEPTH-1:0] i_cmp_lock_valid,
    input logic [CMP_DEPTH-1:0][STATE_ADDR_W-1:0] i_cmp_lock_addr,
    input logic [LOAD_DEPTH-1:0] i_load_lock_valid,
    input logic [LOAD_DEPTH-1:0][STATE_ADDR_W-1:0] i_load_lock_addr,
    input logic [WB_WAITS:0] i_wb_lock_valid,
    input logic [WB_WAITS:0][STATE_ADDR_W-2:0] i_wb_lock_slot,
    input logic [31:0] i_alloc_jobs,
    input logic [31:0] i_copy_jobs,
    input logic [31:0] i_meta_jobs,
    input logic [31:0] i_load_jobs,
    input logic [31:0] i_cmp_jobs,
    input logic [NUM_ENGINES-1:0][RES_CNT_W-1:0] i_res_count,
    input logic [NUM_ENGINES-1:0] i_res_done,
    output logic o_take,
    output ritem_t o_item,
    output logic [STATE_ADDR_W-1:0] o_addr
);

  ritem_t [REQUESTERS-1:0] cand;
  logic [REQUESTERS-1:0][STATE_ADDR_W-1:0] cand_addr;
  logic [REQUESTERS-1:0] cand_valid;
  logic [REQUESTERS-1:0] hazard;
  logic [REQUESTERS-1:0] locked;
  logic [REQUESTERS-1:0] credit_ok;
  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;
  logic [REQ_W-1:0] grant_index;
  logic grant_valid;
  logic [NUM_ENGINES-1:0] first_part;
  logic [NUM_ENGINES-1:0] other_busy;
  logic [NUM_ENGINES-1:0][STATE_ADDR_W-1:0] other_addr;
  logic [NUM_ENGINES-1:0] part_done_r;
  logic [NUM_ENGINES-1:0] ack_path_r;
  logic [NUM_ENGINES-1:0][FLIGHT_W-1:0] in_flight_r;
  logic [FLIGHT_W-1:0] in_flight_all;
  logic cmp_room;
  logic [NUM_ENGINES-1:0] cmp_may;
  logic take;

  // Passes that come back from the units behind the pipeline
  assign cand_valid[REQ_LOAD] = i_load_valid;
  assign cand[REQ_LOAD] = i_load_item;
  assign cand_valid[REQ_AGAIN] = i_again_valid;
  assign cand[REQ_AGAIN] = i_again_item;
  assign cand_addr[REQ_AGAIN] = i_again_addr;
  assign cand_valid[REQ_COPIED] = i_copied_valid;
  assign cand[REQ_COPIED] = i_copied_item;
  assign cand_addr[REQ_COPIED] = i_copied_addr;
  assign cand_valid[REQ_CMP] = i_cmp_valid;
  assign cand[REQ_CMP] = i_cmp_item;
  assign cand_addr[REQ_CMP] = i_cmp_addr;

  // Candidates: the four engines, the pass of an item after its record load, the second pass of a
  // segment after its allocations, the retire of a copied segment and the pass after a compare
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_cand
    // The first part of a two-part item goes before the part that carries the retire, which may
    // be the flow's last reference
    assign other_addr[engine] = {ENGINE_W'(engine), i_rseg[engine].ecell, !i_rseg[engine].rdir};
    always_comb begin
      other_busy[engine] = (i_stage_valid[1] && i_stage_addr[1] == other_addr[engine]) ||
          (i_stage_valid[2] && i_stage_addr[2] == other_addr[engine]) ||
          (i_stage_valid[3] && i_stage_addr[3] == other_addr[engine]) ||
          (i_stage_valid[4] && i_stage_addr[4] == other_addr[engine]) ||
          i_used[other_addr[engine]];
      // Ranges of a record not loaded yet may be waiting in segment memory
      other_busy[engine] = other_busy[engine] ||
          (i_rseg[engine].rrec_valid && !i_slot_loaded[other_addr[engine][STATE_ADDR_W-1:1]]);
    end
    assign first_part[engine] = !part_done_r[engine] && two_parts(
        i_rseg[engine], other_busy[engine]
    );
    // The part that carries the retire learns whether the acknowledgment part counted
    always_comb begin
      cand[engine] = take_item(i_rseg[engine], ENGINE_W'(engine), first_part[engine]);
      cand[engine].ack_path = part_done_r[engine] && ack_path_r[engine];
    end
    assign cand_valid[engine] = i_rseg_valid[engine];
    // Room for a job in each unit behind the pipeline, and in the engine's result queue
    assign credit_ok[engine] = 32'(i_res_count[engine]) + 32'(in_flight_r[engine]) < RES_DEPTH &&
        32'(i_alloc_jobs) + 32'(in_flight_all) < ALLOC_DEPTH &&
        32'(i_copy_jobs) + 32'(in_flight_all) < COPY_DEPTH &&
        32'(i_meta_jobs) + 32'(in_flight_all) < META_DEPTH &&
        32'(i_load_jobs) + 32'(in_flight_all) < LOAD_DEPTH && (!cmp_may[engine] || cmp_room);
    // Only a data segment of a direction that already buffers can overlap buffered bytes, so only
    // those wait for room in the compare
    assign cmp_may[engine] = i_used[cand_addr[engine]] && cand[engine].kind == KIND_DATA;
  end

  assign cmp_room = 32'(i_cmp_jobs) + 32'(in_flight_all) < CMP_DEPTH;

  always_comb begin
    credit_ok[REQ_LOAD] = 32'(i_res_count[cand[REQ_LOAD].engine]) +
        32'(in_flight_r[cand[REQ_LOAD].engine]) < RES_DEPTH &&
        32'(i_alloc_jobs) + 32'(in_flight_all) < ALLOC_DEPTH &&
        32'(i_copy_jobs) + 32'(in_flight_all) < COPY_DEPTH &&
        32'(i_meta_jobs) + 32'(in_flight_all) < META_DEPTH && cmp_room;
    credit_ok[REQ_AGAIN] = 32'(i_res_count[cand[REQ_AGAIN].engine]) +
        32'(in_flight_r[cand[REQ_AGAIN].engine]) < RES_DEPTH &&
        32'(i_copy_jobs) + 32'(in_flight_all) < COPY_DEPTH &&
        32'(i_meta_jobs) + 32'(in_flight_all) < META_DEPTH;
    credit_ok[REQ_COPIED] = 32'(i_res_count[cand[REQ_COPIED].engine]) +
        32'(in_flight_r[cand[REQ_COPIED].engine]) < RES_DEPTH;
    credit_ok[REQ_CMP] = 32'(i_res_count[cand[REQ_CMP].engine]) +
        32'(in_flight_r[cand[REQ_CMP].engine]) < RES_DEPTH &&
        32'(i_alloc_jobs) + 32'(in_flight_all) < ALLOC_DEPTH &&
        32'(i_copy_jobs) + 32'(in_flight_all) < COPY_DEPTH;
  end

  for (genvar source = 0; source < REQUESTERS; source++) begin : g_request
    if (source < REQ_AGAIN) begin : g_addr
      assign cand_addr[source] = {cand[source].engine, cand[source].ecell, cand[source].cdir};
    end
    // Both directions of a flow wait for each other: an item reads the other direction's block
    // count, and a data segment may still leave for the allocations, which lock the whole flow
    always_comb begin
      hazard[source] = 1'b0;
      for (int stage = 1; stage <= STAGES; stage++) begin
        hazard[source] = hazard[source] || (i_stage_valid[stage] &&
            i_stage_addr[stage][STATE_ADDR_W-1:1] == cand_addr[source][STATE_ADDR_W-1:1]);
      end
    end
    assign request[source] = cand_valid[source] && !hazard[source] && !locked[source] &&
        credit_ok[source];
  end

  // A flow waits while allocations, a compare or a record load of one of its directions are out or
  // its write-back is on its way, and a direction waits while copies into its blocks are out and
  // while its record or index writes wait. A copy marks failed slices only when its retire passes
  // the last stage, so the direction waits until then. The passes that come back from those units are exempt, because they are what the
  // flow waits for.
  always_comb begin
    for (int source = 0; source < REQUESTERS; source++) begin
      locked[source] = 1'b0;
      if (source < NUM_ENGINES) begin
        for (int j = 0; j <= ALLOC_DEPTH; j++) begin
          locked[source] = locked[source] || (i_alloc_lock_valid[j] &&
              i_alloc_lock_addr[j][STATE_ADDR_W-1:1] == cand_addr[source][STATE_ADDR_W-1:1]);
        end
        for (int j = 0; j < CMP_DEPTH; j++) begin
          locked[source] = locked[source] || (i_cmp_lock_valid[j] &&
              i_cmp_lock_addr[j][STATE_ADDR_W-1:1] == cand_addr[source][STATE_ADDR_W-1:1]);
        end
        for (int j = 0; j < LOAD_DEPTH; j++) begin
          locked[source] = locked[source] || (i_load_lock_valid[j] &&
              i_load_lock_addr[j][STATE_ADDR_W-1:1] == cand_addr[source][STATE_ADDR_W-1:1]);
        end
        for (int j = 0; j <= WB_WAITS; j++) begin
          locked[source] = locked[source] ||
              (i_wb_lock_valid[j] && i_wb_lock_slot[j] == cand_addr[source][STATE_ADDR_W-1:1]);
        end
        for (int j = 0; j < COPY_WAITS; j++) begin
          locked[source] = locked[source] ||
              (i_copy_wait_valid[j] && i_copy_wait_addr[j] == cand_addr[source]);
        end
        for (int j = 0; j < META_WAITS; j++) begin
          locked[source] = locked[source] ||
              (i_meta_wait_valid[j] && i_meta_wait_addr[j] == cand_addr[source]);
        end
      end
    end
  end

  mly_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(take),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (grant_valid)
  );

  assign take = i_rst_n && grant_valid && !i_pause;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ready
    assign o_rseg_ready[engine] = take && grant[engine] && !first_part[engine];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_done_r[engine] <= 1'b0;
      end else if (take && grant[engine]) begin
        part_done_r[engine] <= first_part[engine];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ack_path_r[engine] <= 1'b0;
      end else if (i_stage_valid[4] && !i_s4_item.internal && i_s4_item.engine == ENGINE_W'(engine) &&
                   i_s4_item.kind == KIND_ACK && !i_s4_item.counted && !i_s4_load) begin
        ack_path_r[engine] <= i_s4_in_path;
      end
    end
  end

  // Items of each engine between acceptance and the last stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        in_flight_r[engine] <= in_flight_r[engine] +
            FLIGHT_W'(take && cand[grant_index].engine == ENGINE_W'(engine)) -
            FLIGHT_W'(i_res_done[engine]);
      end
    end
  end

  always_comb begin
    in_flight_all = '0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      in_flight_all = in_flight_all + FLIGHT_W'(i_stage_valid[stage]);
    end
  end

  assign o_take = take;
  assign o_item = cand[grant_index];
  assign o_addr = cand_addr[grant_index];
  assign o_load_take = take && grant[REQ_LOAD];
  assign o_again_take = take && grant[REQ_AGAIN];
  assign o_copied_take = take && grant[REQ_COPIED];
  assign o_cmp_take = take && grant[REQ_CMP];

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rseg_ready))
  else $error("mly_reasm_accept: more than one engine taken in a cycle");
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !hazard[grant_index])
  else $error("mly_reasm_accept: item taken while its direction is in the pipeline");
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_flight_check
    a_flight_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_done[engine] |-> in_flight_r[engine] != '0)
    else $error("mly_reasm_accept: result of engine %0d without an item in flight", engine);
  end
`endif

endmodule
