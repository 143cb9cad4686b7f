// Eviction list of the segment buffer. Each new reassembly record appends its flow to a ring of
// 64-byte lines in segment memory, oldest first. While free blocks are below LOW_WATER the oldest
// line is read back and its flow gets an eviction command, at most one per EVICT_GAP cycles. A line
// carries its ring position, so a line that was never written or was overwritten sends nothing.
module mly_sbuf_evict
  import mly_pkg::*;
#(
    parameter int unsigned RING_ENTRIES = 1 << BLOCK_W,
    parameter logic [AXI_ADDR_W-1:0] RING_BASE = 34'h2_0000_0000,
    parameter int unsigned OWNER_DEPTH = 16,
    parameter int unsigned EVICT_GAP = 256,
    localparam int unsigned OWNER_CNT_W = $clog2(OWNER_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only LOW_WATER is used here
    input  cfg_t                        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [       TS_W-1:0] i_now_ts,
    input  logic      [    BLOCK_W-1:0] i_free_blocks,
    // Owners of new records
    input  logic                        i_owner_valid,
    input  sb_owner_t                   i_owner,
    output logic      [OWNER_CNT_W-1:0] o_owner_count,
    // Ring writes and reads
    output logic                        o_wr_valid,
    input  logic                        i_wr_ready,
    output logic      [ AXI_ADDR_W-1:0] o_wr_addr,
    output logic      [     DATA_W-1:0] o_wr_data,
    output logic                        o_rd_valid,
    input  logic                        i_rd_ready,
    output logic      [ AXI_ADDR_W-1:0] o_rd_addr,
    input  logic                        i_rd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The line is wider than what it carries
    input  logic      [     DATA_W-1:0] i_rd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_rd_rsp_err,
    // Eviction commands
    output logic                        o_evict_valid,
    input  logic                        i_evict_ready,
    output icmd_t                       o_evict
);

  localparam int unsigned POS_W = 32;
  localparam int unsigned RING_W = $clog2(RING_ENTRIES);
  localparam int unsigned GAP_W = $clog2(EVICT_GAP + 1);

  typedef struct packed {
    logic [POS_W-1:0] pos;
    sb_owner_t owner;
  } line_t;

  if ((1 << RING_W) != RING_ENTRIES) begin : g_ring_pow2
    $error("mly_sbuf_evict: ring size must be a power of two");
  end

  logic owner_valid;
  logic owner_pop;
  sb_owner_t owner;
  logic [POS_W-1:0] head_r;
  logic [POS_W-1:0] tail_r;
  logic [POS_W-1:0] used_r;
  logic full;
  logic drop;
  logic wr_fire;
  logic rd_fire;

  mly_fifo #(
      .WIDTH($bits(sb_owner_t)),
      .DEPTH(OWNER_DEPTH)
  ) u_owner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_owner_valid),
      .o_ready(),
      .i_data (i_owner),
      .o_valid(owner_valid),
      .i_ready(owner_pop),
      .o_data (owner),
      .o_count(o_owner_count)
  );

  // Appending. A full ring forgets its oldest flow to take the new one.
  assign full = used_r == POS_W'(RING_ENTRIES);
  assign o_wr_valid = owner_valid && !full;
  assign o_wr_addr = RING_BASE + AXI_ADDR_W'({head_r[RING_W-1:0], 6'b0});
  assign o_wr_data = DATA_W'(line_t'{pos: head_r, owner: owner});
  assign wr_fire = o_wr_valid && i_wr_ready;
  assign owner_pop = wr_fire;
  assign drop = owner_valid && full && !rd_fire;

  // Reading back the oldest
  logic pressure;
  logic wait_r;
  logic [POS_W-1:0] expect_r;
  logic [GAP_W-1:0] gap_r;
  logic cmd_valid_r;
  line_t line;

  assign pressure = i_free_blocks < i_cfg.low_water;
  assign o_rd_valid = pressure && used_r != '0 && !wait_r && !cmd_valid_r && gap_r == '0;
  assign o_rd_addr = RING_BASE + AXI_ADDR_W'({tail_r[RING_W-1:0], 6'b0});
  assign rd_fire = o_rd_valid && i_rd_ready;
  assign line = line_t'(i_rd_rsp_data[$bits(line_t)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      used_r <= '0;
      wait_r <= 1'b0;
      gap_r <= '0;
      cmd_valid_r <= 1'b0;
    end else begin
      if (wr_fire) head_r <= head_r + 1'b1;
      if (rd_fire || drop) tail_r <= tail_r + 1'b1;
      used_r <= used_r + POS_W'(wr_fire) - POS_W'(rd_fire || drop);
      if (rd_fire) wait_r <= 1'b1;
      else if (i_rd_rsp_valid) wait_r <= 1'b0;
      if (i_rd_rsp_valid && !i_rd_rsp_err && line.pos == expect_r) cmd_valid_r <= 1'b1;
      else if (i_evict_ready) cmd_valid_r <= 1'b0;
      if (o_evict_valid && i_evict_ready) gap_r <= GAP_W'(EVICT_GAP);
      else if (gap_r != '0) gap_r <= gap_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) expect_r <= tail_r;
    if (i_rd_rsp_valid) begin
      o_evict <= '0;
      o_evict.op <= CMD_EVICT;
      o_evict.src <= CSRC_SBUF;
      o_evict.key <= line.owner.key;
      o_evict.loc_valid <= 1'b1;
      o_evict.bucket <= line.owner.flow_id.bucket;
      o_evict.way <= line.owner.flow_id.way;
      o_evict.ts <= i_now_ts;
    end
  end

  assign o_evict_valid = cmd_valid_r;

`ifndef SYNTHESIS
  a_owner_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_owner_valid |-> 32'(o_owner_count) < OWNER_DEPTH);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> wait_r);
  a_ring_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(used_r) <= RING_ENTRIES && used_r == head_r - tail_r);
  a_evict_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evict_valid && !i_evict_ready |=> o_evict_valid && $stable(
      o_evict
  ));
`endif

endmodule
