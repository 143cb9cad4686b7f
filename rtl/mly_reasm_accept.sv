// Acceptance of the out-of-order path. Every cycle we take at most one item for the pipeline,
// round-robin over the four engines, the park memory, the pass after a record load, the second
// pass of a segment after its allocations, the retire of a copied segment and the pass after a
// compare. An engine item whose flow waits for one of the units behind the pipeline, has an item
// in the pipeline or has items parked goes to the park memory instead, so the items of other flows
// behind it go on. An item also waits while a unit it may need or its engine's result queue has no
// room, and an item that must be parked waits at its engine while the park memory is full.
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
    localparam int unsigned CHANNELS    = NUM_ENGINES + 1,
    localparam int unsigned REQ_PARK    = NUM_ENGINES,
    localparam int unsigned REQ_LOAD    = NUM_ENGINES + 1,
    localparam int unsigned REQ_AGAIN   = NUM_ENGINES + 2,
    localparam int unsigned REQ_COPIED  = NUM_ENGINES + 3,
    localparam int unsigned REQ_CMP     = NUM_ENGINES + 4,
    localparam int unsigned REQUESTERS  = NUM_ENGINES + 5,
    localparam int unsigned REQ_W       = $clog2(REQUESTERS),
    localparam int unsigned RES_CNT_W   = $clog2(RES_DEPTH + 1),
    localparam int unsigned FLIGHT_W    = $clog2(STAGES + 2)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_ENGINES-1:0] i_rseg_valid,
    output logic [NUM_ENGINES-1:0] o_rseg_ready,
    input rseg_t [NUM_ENGINES-1:0] i_rseg,
    // Park memory: items parked, and the oldest item of a slot whose wait may have ended
    output logic o_park_push,
    output rseg_t o_park_item,
    output logic [NUM_ENGINES-1:0] o_park_engine,
    output logic o_park_part_done,
    input logic i_park_room,
    input logic [IFT_ENTRIES-1:0] i_parked,
    input logic i_park_valid,
    input rseg_t i_park_item,
    input logic [ENGINE_W-1:0] i_park_item_engine,
    input logic i_park_part_done,
    output logic o_park_take,
    output logic o_park_part,
    output logic o_park_drop,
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

  // Channels that carry engine items: the four engines and the park memory
  logic [CHANNELS-1:0] ch_valid;
  rseg_t [CHANNELS-1:0] ch_rseg;
  logic [CHANNELS-1:0][ENGINE_W-1:0] ch_engine;
  logic [CHANNELS-1:0] ch_part_done;
  logic [CHANNELS-1:0][SLOT_ADDR_W-1:0] ch_slot;
  logic [CHANNELS-1:0] first_part;
  logic [CHANNELS-1:0] other_busy;
  logic [CHANNELS-1:0][STATE_ADDR_W-1:0] other_addr;
  logic [CHANNELS-1:0] cmp_may;

  // Items from the read stage to the last, in copies of our own for the two kinds of compare
  logic [STAGES:0] stage_valid_r;
  logic [STAGES:0][STATE_ADDR_W-1:0] stage_addr_r;
  logic [STAGES:0][STATE_ADDR_W-2:0] stage_slot_r;

  logic [NUM_ENGINES-1:0] part_done_r;
  logic [IFT_ENTRIES-1:0] ack_path_r;
  logic [NUM_ENGINES-1:0][FLIGHT_W-1:0] in_flight_r;
  logic [FLIGHT_W-1:0] in_flight_all;
  logic cmp_room;
  logic take;

  // Parking
  logic [NUM_ENGINES-1:0] park_need;
  logic [NUM_ENGINES-1:0] park_want;
  logic [NUM_ENGINES-1:0] park_grant;
  logic park_grant_valid;
  logic [SLOT_ADDR_W-1:0] park_slot;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_channel
    assign ch_valid[engine] = i_rseg_valid[engine];
    assign ch_rseg[engine] = i_rseg[engine];
    assign ch_engine[engine] = ENGINE_W'(engine);
    assign ch_part_done[engine] = part_done_r[engine];
  end

  assign ch_valid[REQ_PARK] = i_park_valid;
  assign ch_rseg[REQ_PARK] = i_park_item;
  assign ch_engine[REQ_PARK] = i_park_item_engine;
  assign ch_part_done[REQ_PARK] = i_park_part_done;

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

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_cand
    assign ch_slot[ch] = {ch_engine[ch], ch_rseg[ch].ecell};
    // The first part of a two-part item goes before the part that carries the retire, which may
    // be the flow's last reference
    assign other_addr[ch] = {ch_slot[ch], !ch_rseg[ch].rdir};
    always_comb begin
      other_busy[ch] = i_used[other_addr[ch]];
      for (int stage = 0; stage <= STAGES; stage++) begin
        other_busy[ch] = other_busy[ch] ||
            (stage_valid_r[stage] && stage_addr_r[stage] == other_addr[ch]);
      end
      // Ranges of a record not loaded yet may be waiting in segment memory
      other_busy[ch] = other_busy[ch] || (ch_rseg[ch].rrec_valid && !i_slot_loaded[ch_slot[ch]]);
    end
    assign first_part[ch] = !ch_part_done[ch] && two_parts(ch_rseg[ch], other_busy[ch]);
    // The part that carries the retire learns whether the acknowledgment part counted
    always_comb begin
      cand[ch] = take_item(ch_rseg[ch], ch_engine[ch], first_part[ch]);
      cand[ch].ack_path = ch_part_done[ch] && ack_path_r[ch_slot[ch]];
    end
    assign cand_valid[ch] = ch_valid[ch];
    // Room for a job in each unit behind the pipeline, and in the engine's result queue
    assign credit_ok[ch] = 32'(i_res_count[ch_engine[ch]]) +
        32'(in_flight_r[ch_engine[ch]]) < RES_DEPTH &&
        32'(i_alloc_jobs) + 32'(in_flight_all) < ALLOC_DEPTH &&
        32'(i_copy_jobs) + 32'(in_flight_all) < COPY_DEPTH &&
        32'(i_meta_jobs) + 32'(in_flight_all) < META_DEPTH &&
        32'(i_load_jobs) + 32'(in_flight_all) < LOAD_DEPTH && (!cmp_may[ch] || cmp_room);
    // Only a data segment of a direction that already buffers can overlap buffered bytes, so only
    // those wait for room in the compare
    assign cmp_may[ch] = i_used[cand_addr[ch]] && cand[ch].kind == KIND_DATA;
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
      for (int stage = 0; stage <= STAGES; stage++) begin
        hazard[source] = hazard[source] || (stage_valid_r[stage] &&
            stage_slot_r[stage] == cand_addr[source][STATE_ADDR_W-1:1]);
      end
    end
  end

  // A flow waits while allocations, a compare or a record load of one of its directions are out or
  // its write-back is on its way, and a direction waits while copies into its blocks are out and
  // while its record or index writes wait. A copy marks failed slices only when its retire passes
  // the last stage, so the direction waits until then. The passes that come back from those units
  // are exempt, because they are what the flow waits for.
  always_comb begin
    for (int source = 0; source < REQUESTERS; source++) begin
      locked[source] = 1'b0;
      if (source < CHANNELS) begin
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

  // An engine item goes to the pipeline only when its slot has nothing parked and its flow waits
  // for no unit, and is parked otherwise. The oldest parked item of a slot goes to the pipeline
  // under the same rules, and is dropped from the offer while its flow still waits.
  always_comb begin
    for (int source = 0; source < REQUESTERS; source++) begin
      request[source] = cand_valid[source] && !hazard[source] && !locked[source] &&
          credit_ok[source];
      if (source < NUM_ENGINES) begin
        request[source] = request[source] && !i_parked[ch_slot[source]];
      end
    end
  end

  // An engine item that meets an item of its own flow in the pipeline is parked as well. That
  // item's pass through the last stage queues the slot again.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_park_want
    assign park_need[engine] = i_rseg_valid[engine] &&
        (locked[engine] || hazard[engine] || i_parked[ch_slot[engine]]);
    assign park_want[engine] = park_need[engine] && i_park_room;
  end

  mly_rr_arb #(
      .N(NUM_ENGINES)
  ) u_park_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (park_want),
      .i_advance(o_park_push),
      .o_grant  (park_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_index  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_valid  (park_grant_valid)
  );

  assign o_park_push   = i_rst_n && park_grant_valid;
  assign o_park_engine = park_grant;

  always_comb begin
    o_park_item = '0;
    o_park_part_done = 1'b0;
    park_slot = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (park_grant[engine]) begin
        o_park_item = i_rseg[engine];
        o_park_part_done = part_done_r[engine];
        park_slot = ch_slot[engine];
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-1:0], take};
    end
  end

  // The slot copy is kept apart from the address copy, so that neither drives every compare
  (* keep *)
  always_ff @(posedge i_clk) begin
    stage_addr_r <= {stage_addr_r[STAGES-1:0], o_addr};
    stage_slot_r <= {stage_slot_r[STAGES-1:0], o_addr[STATE_ADDR_W-1:1]};
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ready
    assign o_rseg_ready[engine] = (take && grant[engine] && !first_part[engine]) ||
        (o_park_push && park_grant[engine]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_done_r[engine] <= 1'b0;
      end else if (take && grant[engine]) begin
        part_done_r[engine] <= first_part[engine];
      end else if (o_park_push && park_grant[engine]) begin
        part_done_r[engine] <= 1'b0;
      end
    end
  end

  assign o_park_take = take && grant[REQ_PARK] && !first_part[REQ_PARK];
  assign o_park_part = take && grant[REQ_PARK] && first_part[REQ_PARK];
  assign o_park_drop = i_rst_n && i_park_valid && (hazard[REQ_PARK] || locked[REQ_PARK]);

  // Whether the acknowledgment part of a slot's two-part item passed a hole, for its second part
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_path_r <= '0;
    end else if (stage_valid_r[STAGES] && !i_s4_item.internal && i_s4_item.kind == KIND_ACK &&
                 !i_s4_item.counted && !i_s4_load) begin
      ack_path_r[{i_s4_item.engine, i_s4_item.ecell}] <= i_s4_in_path;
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
    for (int stage = 0; stage <= STAGES; stage++) begin
      in_flight_all = in_flight_all + FLIGHT_W'(stage_valid_r[stage]);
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
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_rseg_ready & ~(o_park_push ? park_grant : '0)
  ))
  else $error("mly_reasm_accept: more than one engine taken in a cycle");
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !hazard[grant_index])
  else $error("mly_reasm_accept: item taken while its direction is in the pipeline");
  a_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && grant_index <= REQ_W'(REQ_PARK) |-> !locked[grant_index])
  else $error("mly_reasm_accept: engine item taken while its flow waits");
  // Nothing bounds the parked items, so the park memory fills under heavy reordering. An item
  // then stays on its engine queue, and only a push into the full memory is an error.
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_park_push |-> i_park_room)
  else $error("mly_reasm_accept: item parked while the park memory is full");
  a_second_part_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_park_push && o_park_part_done |-> !i_parked[park_slot])
  else $error("mly_reasm_accept: second part parked behind other items");
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_flight_check
    a_flight_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_done[engine] |-> in_flight_r[engine] != '0)
    else $error("mly_reasm_accept: result of engine %0d without an item in flight", engine);
  end
`endif

endmodule
