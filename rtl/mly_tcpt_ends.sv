// End slots of a TCP engine. A flow that ends while mly_reasm still holds items of it, or whose
// final gaps find their queue full, keeps its flow-end event, its kept gaps and the count of its
// items here. Return items of that flow update the slot in the decide stage, and once its items
// have all retired and its queue has room, the slot asks the input stage for a flush item.
module mly_tcpt_ends
  import mly_pkg::*;
  import mly_tcpt_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Input stage
    input  logic                    i_may_end,
    output logic                    o_room,
    input  logic   [NUM_QUEUES-1:0] i_queue_full,
    output logic                    o_flush_valid,
    output logic   [END_SLOT_W-1:0] o_flush_slot,
    output logic   [          15:0] o_flush_h2,
    input  logic                    i_flush_take,
    // Decide stage
    input  logic                    i_adv,
    // Only the kind, the slot number and the return fields of the item are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  titem_t                  i_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [   ECELL_W-1:0] i_cell,
    output logic                    o_hit,
    output tslot_t                  o_slot,
    input  logic                    i_new,
    input  tslot_t                  i_new_slot,
    input  logic   [   ITEMS_W-1:0] i_new_left,
    input  tslot_t                  i_next,
    input  logic                    i_keep
);

  // A packed vector of slots, so that synthesis keeps them as flip-flops rather than as a memory
  // with a write port per field
  tslot_t [END_SLOTS-1:0] slot_r;
  tslot_t fresh;
  logic [END_SLOTS-1:0] valid_r;
  logic [END_SLOTS-1:0] flushing_r;
  logic [END_SLOTS-1:0] match;
  logic [END_SLOTS-1:0] want;
  logic [END_SLOTS-1:0] take;
  logic [END_SLOT_W-1:0] index;
  logic [$clog2(END_SLOTS+1)-1:0] free_count;
  logic [NUM_QUEUES-1:0] queue_full_r;

  // Slot of the item in the decide stage
  always_comb begin
    match = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      match[k] = valid_r[k] && i_item.is_rret && slot_r[k].ecell == i_item.rret.ecell &&
          slot_r[k].id == i_item.rret.odesc.hdr.flow_id;
    end
    index = i_item.slot;
    if (!i_item.is_slot) begin
      for (int k = END_SLOTS - 1; k >= 0; k--) begin
        if (match[k]) begin
          index = END_SLOT_W'(k);
        end
      end
    end
  end

  assign o_hit  = i_item.is_slot || match != '0;
  assign o_slot = slot_r[index];
  assign take   = i_new ? (~valid_r & (valid_r + 1'b1)) : '0;

  // Room for the dispatch in the decide stage and one more
  always_comb begin
    free_count = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      free_count = free_count + $bits(free_count)'(!valid_r[k]);
    end
  end

  assign o_room = 32'(free_count) > 32'(i_may_end);

  // Flush requests. They read the full flags of the cycle before, so that the engine's ready does not
  // depend on mly_out's flags. The flush item itself decides on the flags of its own cycle.
  always_ff @(posedge i_clk) begin
    queue_full_r <= i_queue_full;
  end

  always_comb begin
    want = '0;
    for (int k = 0; k < END_SLOTS; k++) begin
      want[k] = valid_r[k] && !flushing_r[k] && slot_r[k].left == '0 &&
          slot_r[k].gap_valid != '0 && !queue_full_r[slot_r[k].out_queue];
    end
    o_flush_slot = '0;
    for (int k = END_SLOTS - 1; k >= 0; k--) begin
      if (want[k]) begin
        o_flush_slot = END_SLOT_W'(k);
      end
    end
  end

  assign o_flush_valid = want != '0;
  assign o_flush_h2 = slot_r[o_flush_slot].h2_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      flushing_r <= '0;
    end else begin
      if (i_flush_take) begin
        flushing_r[o_flush_slot] <= 1'b1;
      end
      if (i_adv && i_new) begin
        valid_r <= valid_r | take;
      end else if (i_adv && o_hit) begin
        valid_r[index] <= i_keep;
        if (i_item.is_slot) begin
          flushing_r[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    fresh = i_new_slot;
    fresh.ecell = i_cell;
    fresh.id = i_new_slot.held.flow_id;
    fresh.left = i_new_left;
    fresh.h2_low = i_item.h2_low;
    fresh.out_queue = i_item.out_queue;
    fresh.raised = '0;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < END_SLOTS; k++) begin
      if (i_adv && take[k]) begin
        slot_r[k] <= fresh;
      end else if (i_adv && o_hit && !i_new && index == END_SLOT_W'(k)) begin
        slot_r[k] <= i_next;
      end
    end
  end

`ifndef SYNTHESIS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adv && i_new |-> take != '0)
  else $error("mly_tcpt %0d: flow end held without a free slot", ENGINE);
  a_slot_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));
  a_new_not_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adv && i_new |-> !o_hit);
  a_flush_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adv && i_item.is_slot |-> valid_r[i_item.slot] && flushing_r[i_item.slot]);
`endif

endmodule
