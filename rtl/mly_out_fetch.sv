// Read issue of mly_out. Records read from the queue memory land in two holding registers, then
// the fetch register turns each into read requests, one per record when the response buffer can
// hold the longest record and otherwise of at most half the buffer, each sent only when the
// buffer has room for it. A record enters the record FIFO when its
// reads start, so reads run ahead of the stream by up to that FIFO's depth.
module mly_out_fetch
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned STORE_BUF_DEPTH = 48,
    parameter int unsigned SEGMENT_BUF_DEPTH = 32,
    parameter int unsigned REC_DEPTH = 12,
    localparam int unsigned STORE_ROOM_W = $clog2(STORE_BUF_DEPTH + 1),
    localparam int unsigned SEGMENT_ROOM_W = $clog2(SEGMENT_BUF_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Queue memory read
    input  logic  i_grant,
    input  logic  i_rd_valid,
    input  orec_t i_rd,
    output logic  o_grant_ok,

    // Packet-store reads
    output logic                          o_ps_req_valid,
    input  logic                          i_ps_req_ready,
    output ps_rd_req_t                    o_ps_req,
    input  logic       [STORE_ROOM_W-1:0] i_ps_room,

    // Segment-memory reads
    output logic                            o_sb_req_valid,
    input  logic                            i_sb_req_ready,
    output ps_rd_req_t                      o_sb_req,
    output logic       [       BLOCK_W-1:0] o_sb_req_block,
    output logic                            o_sb_req_free,
    input  logic       [SEGMENT_ROOM_W-1:0] i_sb_room,

    // Records toward the aligner
    output logic  o_rec_valid,
    input  logic  i_rec_pop,
    output orec_t o_rec
);

  // A buffer that holds the longest record takes every read as one request, because the packet
  // store walks a frame's cell links from its head on every request.
  localparam int unsigned STORE_CHUNK =
      (STORE_BUF_DEPTH >= MAX_READ_BEATS) ? MAX_READ_BEATS : STORE_BUF_DEPTH / 2;
  // A segment record spans at most one block and is read in one request, so that its read error
  // is known once that request is answered.
  localparam int unsigned SEGMENT_CHUNK = LINES_PER_BLOCK;

  logic d_old_r;
  logic d_valid;
  logic e_valid_r;
  orec_t e_r;
  logic take;
  logic take_e;
  logic take_d;
  logic d_old_nxt;
  logic e_valid_nxt;
  logic grant_ok_r;

  logic f_valid_r;
  out_src_e f_src_r;
  logic [PS_CELL_W-1:0] f_cell_r;
  logic [BLOCK_W-1:0] f_block_r;
  logic f_free_r;
  logic [BEAT_CNT_W-1:0] f_left_r;
  logic [BEAT_CNT_W-1:0] f_beat_r;
  logic f_store;
  logic [BEAT_CNT_W-1:0] chunk;
  logic room_ok;
  logic req_valid;
  logic req_fire;
  logic [7:0] ps_tag_r;
  logic [7:0] sb_tag_r;
  logic rec_ready;
  logic f_done;

  // Landing. The queue memory output holds the newest record (d), and an older one that was not
  // taken when the next read came moves to e_r.
  assign d_valid = i_rd_valid || d_old_r;
  assign take = (!f_valid_r || f_done) && rec_ready;
  assign take_e = take && e_valid_r;
  assign take_d = take && !e_valid_r && d_valid;
  assign d_old_nxt = d_valid && !take_d && !i_grant;
  assign e_valid_nxt = (e_valid_r && !take_e) || (i_grant && d_valid && !take_d);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_old_r <= 1'b0;
      e_valid_r <= 1'b0;
      grant_ok_r <= 1'b0;
    end else begin
      d_old_r <= d_old_nxt;
      e_valid_r <= e_valid_nxt;
      grant_ok_r <= 2'(e_valid_nxt) + 2'(d_old_nxt) + 2'(i_grant) <= 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant && d_valid && !take_d) begin
      e_r <= i_rd;
    end
  end

  assign o_grant_ok = grant_ok_r;

  // Fetch register
  assign f_store = f_src_r == OSRC_STORE;
  assign chunk = f_store ?
      ((f_left_r > BEAT_CNT_W'(STORE_CHUNK)) ? BEAT_CNT_W'(STORE_CHUNK) : f_left_r) :
      ((f_left_r > BEAT_CNT_W'(SEGMENT_CHUNK)) ? BEAT_CNT_W'(SEGMENT_CHUNK) : f_left_r);
  assign room_ok = f_store ? (32'(chunk) <= 32'(i_ps_room)) : (32'(chunk) <= 32'(i_sb_room));
  assign req_valid = f_valid_r && f_left_r != '0 && room_ok;
  assign req_fire = f_store ? (req_valid && i_ps_req_ready) : (req_valid && i_sb_req_ready);
  assign f_done = f_valid_r && (f_left_r == '0 || (req_fire && f_left_r == chunk));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
      f_left_r  <= '0;
      f_beat_r  <= '0;
      ps_tag_r  <= '0;
      sb_tag_r  <= '0;
    end else begin
      if (take) begin
        f_valid_r <= take_e || take_d;
        f_left_r <= take_e ? e_r.entry.read_beats : i_rd.entry.read_beats;
        f_beat_r <= take_e ? BEAT_CNT_W'(e_r.entry.first_beat) : BEAT_CNT_W'(i_rd.entry.first_beat);
      end else if (req_fire) begin
        f_left_r <= f_left_r - chunk;
        f_beat_r <= f_beat_r + chunk;
      end
      if (req_fire && f_store) begin
        ps_tag_r <= ps_tag_r + 1'b1;
      end
      if (req_fire && !f_store) begin
        sb_tag_r <= sb_tag_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_e) begin
      f_src_r   <= e_r.entry.src;
      f_cell_r  <= e_r.entry.store_cell;
      f_block_r <= e_r.entry.block;
      f_free_r  <= e_r.entry.free_frame;
    end else if (take_d) begin
      f_src_r   <= i_rd.entry.src;
      f_cell_r  <= i_rd.entry.store_cell;
      f_block_r <= i_rd.entry.block;
      f_free_r  <= i_rd.entry.free_frame;
    end
  end

  // Requests
  assign o_ps_req_valid = req_valid && f_store;
  assign o_ps_req.store_cell = f_cell_r;
  assign o_ps_req.first_beat = f_beat_r[FIRST_BEAT_W-1:0];
  assign o_ps_req.beats = chunk;
  assign o_ps_req.tag = ps_tag_r;

  assign o_sb_req_valid = req_valid && !f_store;
  assign o_sb_req.store_cell = '0;
  assign o_sb_req.first_beat = f_beat_r[FIRST_BEAT_W-1:0];
  assign o_sb_req.beats = chunk;
  assign o_sb_req.tag = sb_tag_r;
  assign o_sb_req_block = f_block_r;
  assign o_sb_req_free = f_free_r && f_left_r == chunk;

  // Records enter the FIFO as their reads start, so that the aligner drains a long record's
  // first beats while its later reads wait for buffer room
  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy not needed here
  mly_fifo #(
      .WIDTH($bits(orec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take_e || take_d),
      .o_ready(rec_ready),
      .i_data (take_e ? e_r : i_rd),
      .o_valid(o_rec_valid),
      .i_ready(i_rec_pop),
      .o_data (o_rec),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  if (SEGMENT_BUF_DEPTH < LINES_PER_BLOCK) begin : g_segment_depth
    $error("SEGMENT_BUF_DEPTH must hold a whole block");
  end

`ifndef SYNTHESIS
  a_landing_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> !(d_valid && e_valid_r));
  a_grant_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> grant_ok_r);
  a_ps_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ps_req_valid && !i_ps_req_ready |=> o_ps_req_valid && $stable(
      o_ps_req
  ));
  a_sb_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sb_req_valid && !i_sb_req_ready |=> o_sb_req_valid && $stable(
      o_sb_req
  ));
  a_req_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ps_req_valid |-> 32'(o_ps_req.first_beat) + 32'(o_ps_req.beats) <= MAX_FRAME / BEAT_BYTES + 1);
  a_sb_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sb_req_valid |-> f_left_r == chunk &&
        32'(o_sb_req.first_beat) + 32'(chunk) <= LINES_PER_BLOCK);
  a_rd_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !d_old_r);
`endif

endmodule
