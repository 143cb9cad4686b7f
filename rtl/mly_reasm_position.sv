// Stage 1 of the out-of-order pipeline and the slot state it reads. The state of each slot
// direction (rcv_nxt, offset, processed count) sits in a RAM read in the stage after acceptance
// and written in the last stage. Stage 1 picks the position to trust, the one kept here or the
// engine's, and sends an item to the record load when its flow's record is not on chip yet.
module mly_reasm_position
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Acceptance
    input  logic                       i_take,
    input  logic    [STATE_ADDR_W-1:0] i_take_addr,
    // Stage 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  ritem_t                     i_s1_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [STATE_ADDR_W-1:0] i_s1_addr,
    input  logic                       i_find_hit,
    input  logic                       i_find_other_hit,
    input  logic                       i_find_loaded,
    input  logic    [             5:0] i_find_processed,
    input  logic                       i_find_untracked,
    // Last stage
    input  logic                       i_s4_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ritem_t                     i_s4_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [STATE_ADDR_W-1:0] i_s4_addr,
    input  logic                       i_s4_load,
    input  logic                       i_state_we,
    input  rstate_t                    i_state_wdata,
    // Drains
    input  logic                       i_drain_take,
    input  logic    [      SLOT_W-1:0] i_drain_slot,
    output logic    [ IFT_ENTRIES-1:0] o_slot_loaded,
    // Stage 2 inputs
    output logic                       o_s2_known,
    output logic                       o_s2_load,
    output logic    [            31:0] o_s2_rcv,
    output logic    [    OFFSET_W-1:0] o_s2_off,
    output logic    [             5:0] o_s2_processed,
    output logic                       o_s2_untracked,
    output logic    [            31:0] o_s2_rel,
    output logic    [            31:0] o_s2_ack_rel,
    output logic                       o_s2_buffered,
    output logic                       o_s2_other
);

  logic [STATES-1:0] state_valid_r;
  logic [IFT_ENTRIES-1:0] slot_loaded_r;
  logic read_r;
  logic [STATE_ADDR_W-1:0] read_addr_r;
  rstate_t state_rdata;

  // The read stage reads from a registered address
  always_ff @(posedge i_clk) begin
    read_r <= i_take;
    read_addr_r <= i_take_addr;
  end

  // State of every slot direction
  mly_ram_1r1w #(
      .WIDTH($bits(rstate_t)),
      .DEPTH(STATES)
  ) u_state (
      .i_clk  (i_clk),
      .i_we   (i_state_we),
      .i_waddr(i_s4_addr),
      .i_wdata(i_state_wdata),
      .i_re   (read_r),
      .i_raddr(read_addr_r),
      .o_rdata(state_rdata)
  );

  // Valid bits, cleared when the in-flight entry drains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_r <= '0;
    end else begin
      if (i_state_we) begin
        state_valid_r[i_s4_addr] <= 1'b1;
      end
      if (i_drain_take) begin
        state_valid_r[{i_drain_slot, 1'b0}] <= 1'b0;
        state_valid_r[{i_drain_slot, 1'b1}] <= 1'b0;
      end
    end
  end

  // A slot is on chip once an item passed the last stage without going to the load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_loaded_r <= '0;
    end else begin
      if (i_s4_valid && !i_s4_item.internal && !i_s4_load) begin
        slot_loaded_r[i_s4_addr[STATE_ADDR_W-1:1]] <= 1'b1;
      end
      if (i_drain_take) begin
        slot_loaded_r[i_drain_slot] <= 1'b0;
      end
    end
  end

  assign o_slot_loaded = slot_loaded_r;

  // Position to trust. After a load, and whenever the slot state was lost at a drain, the
  // engine's position is exact, because every return item of the flow was applied before it
  // drained.
  always_ff @(posedge i_clk) begin
    logic own;
    logic load;
    logic [31:0] rcv;
    logic [OFFSET_W-1:0] off;
    logic known;
    own = state_valid_r[i_s1_addr] &&
        (state_rdata.flow_id == i_s1_item.flow_id || i_s1_item.internal);
    rcv = i_s1_item.pos.rcv_nxt;
    off = {i_s1_item.pos.wrap, i_s1_item.pos.rcv_nxt - i_s1_item.pos.isn - 32'd1};
    known = i_s1_item.kind == KIND_DATA;
    load = !i_s1_item.internal && !i_s1_item.loaded && i_s1_item.rrec_valid &&
        !slot_loaded_r[i_s1_addr[STATE_ADDR_W-1:1]] && i_s1_item.kind != KIND_RETIRE_ONLY;
    // Only a data segment brings a position of its own; the other kinds trust the state kept here
    if (own && !i_s1_item.fresh) begin
      known = 1'b1;
      if (i_s1_item.kind != KIND_DATA || !seq_before(
              state_rdata.rcv_nxt, i_s1_item.pos.rcv_nxt
          )) begin
        rcv = state_rdata.rcv_nxt;
        off = state_rdata.offset;
      end
    end
    // A direction loaded in this live period has no state of its own until its first item
    if (!own && i_find_hit && i_find_loaded && !i_s1_item.fresh) begin
      known = 1'b1;
    end
    o_s2_known <= known && !load && i_s1_item.kind != KIND_RETIRE_ONLY &&
        i_s1_item.kind != KIND_COPIED;
    o_s2_load <= load;
    o_s2_rcv <= rcv;
    o_s2_off <= off;
    // A count that restarts without a fresh segment, after its record was lost, cannot match the
    // engine's any more, so that direction gets no hand-back until a fresh segment restarts both
    if (own && !i_s1_item.fresh) begin
      o_s2_processed <= state_rdata.processed + 6'(i_s1_item.counted);
      o_s2_untracked <= state_rdata.untracked;
    end else if (i_find_hit && i_find_loaded && !i_s1_item.fresh) begin
      o_s2_processed <= i_find_processed + 6'(i_s1_item.counted);
      o_s2_untracked <= i_find_untracked;
    end else begin
      o_s2_processed <= 6'd1;
      o_s2_untracked <= !i_s1_item.fresh;
    end
    o_s2_rel <= i_s1_item.seq - rcv;
    o_s2_ack_rel <= i_s1_item.ack - rcv;
    // The second pass of a fresh segment finds the direction its first pass took
    o_s2_buffered <= i_find_hit && (i_s1_item.pass2 || !i_s1_item.fresh);
    o_s2_other <= i_find_other_hit;
  end

endmodule
