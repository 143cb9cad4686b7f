// Park memory of the out-of-order path. An engine item whose flow waits for a record load, a
// compare, an allocation, a copy or a record write is taken off its engine queue and appended to
// its slot's list here, as are later items of a slot whose list is not empty. Whenever an item of
// a slot leaves the last stage, or a record write of it ends, the slot is queued, and its oldest
// item is offered to acceptance until it is taken or found still waiting.
module mly_reasm_park
  import mly_pkg::*;
  import mly_reasm_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Items taken off the engine queues
    input  logic                    i_push,
    input  rseg_t                   i_push_item,
    input  logic  [NUM_ENGINES-1:0] i_push_engine,
    input  logic                    i_push_part_done,
    output logic                    o_room,
    output logic  [IFT_ENTRIES-1:0] o_parked,
    output logic  [      CNT_W-1:0] o_count,
    // Slots whose wait may have ended
    input  logic                    i_event,
    input  logic  [SLOT_ADDR_W-1:0] i_event_slot,
    input  logic                    i_meta_event,
    input  logic  [SLOT_ADDR_W-1:0] i_meta_event_slot,
    // Oldest item of a queued slot
    output logic                    o_cand_valid,
    output rseg_t                   o_cand,
    output logic  [   ENGINE_W-1:0] o_cand_engine,
    output logic                    o_cand_part_done,
    input  logic                    i_cand_take,
    input  logic                    i_cand_part,
    input  logic                    i_cand_drop
);

  // Lists
  logic [IFT_ENTRIES-1:0] parked_r;
  logic [IFT_ENTRIES-1:0] queued_r;
  logic [IFT_ENTRIES-1:0] part_done_r;
  logic [IFT_ENTRIES-1:0][PTR_W-1:0] head_r;
  logic [IFT_ENTRIES-1:0][PTR_W-1:0] tail_r;
  logic [DEPTH-1:0][PTR_W-1:0] next_r;

  // Free entries
  logic [DEPTH-1:0][PTR_W-1:0] free_r;
  logic [CNT_W-1:0] free_count_r;
  logic [PTR_W-1:0] free_head_r;
  logic [PTR_W-1:0] free_tail_r;

  logic [SLOT_ADDR_W-1:0] push_slot;
  logic [PTR_W-1:0] push_ptr;
  logic pop;
  logic [PTR_W-1:0] pop_ptr;

  // The free list wraps at DEPTH, which need not be a power of two
  function automatic logic [PTR_W-1:0] wrap_next(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Candidate
  logic cand_valid_r;
  logic cand_next;
  logic [SLOT_ADDR_W-1:0] cand_slot_r;
  logic [PTR_W-1:0] cand_ptr_r;
  logic [ENGINE_W-1:0] push_engine;
  logic cand_end;

  // Queued slots
  logic ready_push;
  logic [SLOT_ADDR_W-1:0] ready_slot;
  logic ready_valid;
  logic [SLOT_ADDR_W-1:0] ready_head;
  logic ready_pop;
  logic meta_pending;
  logic [SLOT_ADDR_W-1:0] meta_slot;
  logic meta_room;

  always_comb begin
    push_engine = '0;
    for (int e = NUM_ENGINES - 1; e >= 0; e--) begin
      if (i_push_engine[e]) begin
        push_engine = ENGINE_W'(e);
      end
    end
  end

  assign push_slot = {push_engine, i_push_item.ecell};
  assign push_ptr = free_r[free_head_r];
  assign o_room = free_count_r != '0;
  assign o_count = CNT_W'(DEPTH) - free_count_r;
  assign o_parked = parked_r;

  mly_ram_1r1w #(
      .WIDTH($bits(rseg_t)),
      .DEPTH(DEPTH)
  ) u_items (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(push_ptr),
      .i_wdata(i_push_item),
      .i_re   (cand_next),
      .i_raddr(head_r[ready_head]),
      .o_rdata(o_cand)
  );

  // The candidate leaves the list when it is taken whole
  assign pop = cand_valid_r && i_cand_take;
  assign pop_ptr = cand_ptr_r;
  assign cand_end = cand_valid_r && (i_cand_take || i_cand_part || i_cand_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
      part_done_r <= '0;
      free_count_r <= CNT_W'(DEPTH);
      free_head_r <= '0;
      free_tail_r <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        free_r[i] <= PTR_W'(i);
      end
    end else begin
      // Append, and take the oldest item of a slot. A list of one item that is taken while an
      // item is appended is left with the new item alone.
      if (i_push) begin
        free_head_r <= wrap_next(free_head_r);
        tail_r[push_slot] <= push_ptr;
        if (!parked_r[push_slot] || (pop && cand_slot_r == push_slot &&
                                     head_r[push_slot] == tail_r[push_slot])) begin
          head_r[push_slot] <= push_ptr;
          part_done_r[push_slot] <= i_push_part_done;
        end else begin
          next_r[tail_r[push_slot]] <= push_ptr;
        end
        parked_r[push_slot] <= 1'b1;
      end
      if (pop) begin
        free_r[free_tail_r] <= pop_ptr;
        free_tail_r <= wrap_next(free_tail_r);
        if (head_r[cand_slot_r] == tail_r[cand_slot_r]) begin
          if (!(i_push && push_slot == cand_slot_r)) begin
            parked_r[cand_slot_r] <= 1'b0;
          end
        end else begin
          head_r[cand_slot_r] <= next_r[pop_ptr];
          part_done_r[cand_slot_r] <= 1'b0;
        end
      end
      if (cand_valid_r && i_cand_part) begin
        part_done_r[cand_slot_r] <= 1'b1;
      end
      free_count_r <= free_count_r - CNT_W'(i_push) + CNT_W'(pop);
    end
  end

  // Slots to try: a slot is queued once, when an item of it leaves the last stage or a record
  // write of it ends, and leaves the queue when its candidate ends
  logic event_push;
  logic meta_push;

  // Whether a slot still has items after this cycle's append and take
  function automatic logic parked_next(logic [SLOT_ADDR_W-1:0] slot);
    return (parked_r[slot] && !(pop && cand_slot_r == slot && head_r[slot] == tail_r[slot])) ||
        (i_push && push_slot == slot);
  endfunction

  assign event_push = i_event && parked_next(
      i_event_slot
  ) && (!queued_r[i_event_slot] || (cand_end && cand_slot_r == i_event_slot));
  assign meta_push = meta_pending && !event_push && parked_next(
      meta_slot
  ) && (!queued_r[meta_slot] || (cand_end && cand_slot_r == meta_slot));
  assign ready_push = event_push || meta_push;
  assign ready_slot = event_push ? i_event_slot : meta_slot;

  // Ends of record writes wait here while the last stage's events take the queue
  mly_fifo #(
      .WIDTH(SLOT_ADDR_W),
      .DEPTH(4)
  ) u_meta_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_meta_event),
      .o_ready(meta_room),
      .i_data (i_meta_event_slot),
      .o_valid(meta_pending),
      .i_ready(!event_push),
      .o_data (meta_slot),
      .o_count()
  );

  mly_fifo_ram #(
      .WIDTH(SLOT_ADDR_W),
      .DEPTH(IFT_ENTRIES)
  ) u_ready (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ready_push),
      .o_ready(),
      .i_data (ready_slot),
      .o_valid(ready_valid),
      .i_ready(ready_pop),
      .o_data (ready_head),
      .o_count()
  );

  // The next slot is read in the cycle the candidate ends, so candidates follow each other
  assign cand_next = ready_valid && (!cand_valid_r || cand_end);
  assign ready_pop = cand_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      if (cand_end) begin
        queued_r[cand_slot_r] <= 1'b0;
      end
      if (ready_push) begin
        queued_r[ready_slot] <= 1'b1;
      end
    end
  end

  // Candidate: the head of the queued slot is read, then offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (cand_next) begin
      cand_valid_r <= 1'b1;
    end else if (cand_end) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_next) begin
      cand_slot_r <= ready_head;
      cand_ptr_r  <= head_r[ready_head];
    end
  end

  assign o_cand_valid = i_rst_n && cand_valid_r;
  assign o_cand_engine = cand_slot_r[SLOT_ADDR_W-1-:ENGINE_W];
  assign o_cand_part_done = part_done_r[cand_slot_r];

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room)
  else $error("mly_reasm_park: item parked with no free entry");
  a_meta_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta_event |-> meta_room)
  else $error("mly_reasm_park: end of a record write with no room");
  a_push_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> $onehot(i_push_engine))
  else $error("mly_reasm_park: items of two engines parked in one cycle");
  a_queued_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_next |-> parked_r[ready_head])
  else $error("mly_reasm_park: slot queued without a parked item");
  a_cand_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> parked_r[cand_slot_r] && head_r[cand_slot_r] == cand_ptr_r)
  else $error("mly_reasm_park: candidate is not the oldest item of its slot");
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_cand_take, i_cand_part, i_cand_drop}
  ))
  else $error("mly_reasm_park: candidate ended twice");
  a_end_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cand_take || i_cand_part || i_cand_drop) |-> cand_valid_r)
  else $error("mly_reasm_park: candidate ended while not offered");
`endif

endmodule
