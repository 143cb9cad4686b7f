// Transaction memory: descriptors parked while their flow's context is read, linked per flow
module mly_ctxm_tm
  import mly_pkg::*;
#(
    parameter  int unsigned SLOTS  = TM_SLOTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned CNT_W  = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic             o_init_done,
    output logic [CNT_W-1:0] o_free_count,

    // Park a descriptor, linked after the flow's tail when the list is not empty
    input  logic                i_park_valid,
    input  kdesc_t              i_park_desc,
    input  logic                i_link_valid,
    input  logic   [SLOT_W-1:0] i_link_tail,
    output logic   [SLOT_W-1:0] o_park_slot,

    // Release a slot: next pointer and descriptor in the next cycle. A peek reads the descriptor
    // and keeps the slot.
    input  logic                i_rel_valid,
    input  logic                i_peek,
    input  logic   [SLOT_W-1:0] i_rel_slot,
    output logic   [SLOT_W-1:0] o_rel_next,
    output kdesc_t              o_rel_desc
);

  localparam int unsigned DESC_W = $bits(kdesc_t);

  logic [SLOT_W-1:0] init_slot_r;
  logic init_busy_r;
  logic free_push;
  logic [SLOT_W-1:0] free_push_slot;
  logic free_valid;
  logic free_ready;
  logic [SLOT_W-1:0] free_head;
  logic head_load;
  logic head_valid_r;
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W-1:0] head_waddr_r;
  logic [CNT_W-1:0] free_count_r;
  logic [DESC_W-1:0] rd_data;

  // Free list, filled once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_slot_r <= '0;
      init_busy_r <= 1'b1;
    end else if (init_busy_r) begin
      init_slot_r <= init_slot_r + 1'b1;
      if (32'(init_slot_r) == SLOTS - 1) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign free_push = init_busy_r || i_rel_valid;
  assign free_push_slot = init_busy_r ? init_slot_r : i_rel_slot;

  mly_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_push),
      .o_ready(free_ready),
      .i_data (free_push_slot),
      .o_valid(free_valid),
      .i_ready(head_load),
      .o_data (free_head),
      .o_count()
  );

  // Head of the free list. The list's read mux feeds these registers only, because a park decides
  // late and its slot drives the write address of every descriptor RAM tile. The tiles get a copy
  // of their own.
  assign head_load = free_valid && (!head_valid_r || i_park_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      free_count_r <= '0;
    end else begin
      if (head_load) begin
        head_valid_r <= 1'b1;
      end else if (i_park_valid) begin
        head_valid_r <= 1'b0;
      end
      free_count_r <= free_count_r + CNT_W'(free_push) - CNT_W'(i_park_valid);
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= free_head;
      head_waddr_r <= free_head;
    end
  end

  assign o_park_slot  = head_r;
  assign o_init_done  = !init_busy_r;
  assign o_free_count = free_count_r;

  // Links
  mly_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_next (
      .i_clk  (i_clk),
      .i_we   (i_park_valid && i_link_valid),
      .i_waddr(i_link_tail),
      .i_wdata(head_r),
      .i_re   (i_rel_valid),
      .i_raddr(i_rel_slot),
      .o_rdata(o_rel_next)
  );

  // Descriptors
  mly_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(SLOTS)
  ) u_desc (
      .i_clk  (i_clk),
      .i_we   (i_park_valid),
      .i_waddr(head_waddr_r),
      .i_wdata(i_park_desc),
      .i_re   (i_rel_valid || i_peek),
      .i_raddr(i_rel_slot),
      .o_rdata(rd_data)
  );

  assign o_rel_desc = kdesc_t'(rd_data);

`ifndef SYNTHESIS
  // No slot is handed out twice or returned to a full list
  a_park_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> head_valid_r && !init_busy_r);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> free_ready);
  a_peek_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_peek && i_rel_valid));
  a_no_release_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !i_rel_valid);

  // Shadow of the slots in use
  logic [SLOTS-1:0] used_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      if (i_rel_valid) begin
        used_r[i_rel_slot] <= 1'b0;
      end
      if (i_park_valid) begin
        used_r[head_r] <= 1'b1;
      end
    end
  end

  a_slot_not_duplicated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> !used_r[head_r] || (i_rel_valid && i_rel_slot == head_r));
  a_slot_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> used_r[i_rel_slot]);
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_busy_r |-> 32'($countones(
      used_r
  )) + 32'(free_count_r) == SLOTS);
  a_head_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> head_waddr_r == head_r);
`endif

endmodule
