// Host command and event streams. Commands arrive as 128-bit beats and leave, merged round-robin with
// the commands of the age walk and other units, as internal command descriptors toward mly_key. A
// flush goes to mly_age, which reports the end of its pass. Events from every producer are merged
// into one FIFO and sent as three 128-bit beats. Command responses have space reserved in that FIFO,
// so a producer of other events is never held up and such events are dropped and counted when the
// FIFO is short of room. Flow ends are counted here by reason.
module mly_host
  import mly_pkg::*;
#(
    parameter int unsigned NUM_SRC = 5,
    parameter int unsigned EVT_DEPTH = 32,
    parameter int unsigned MAX_OUTSTANDING = 8,
    parameter int unsigned NUM_INT_CMD = 1,
    localparam int unsigned EVT_CNT_W = $clog2(EVT_DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Command stream
    input  logic                       i_cmd_tvalid,
    output logic                       o_cmd_tready,
    input  logic     [     HOST_W-1:0] i_cmd_tdata,
    input  logic                       i_cmd_tlast,
    // Commands of other units, the age walk first
    input  logic     [NUM_INT_CMD-1:0] i_int_cmd_valid,
    output logic     [NUM_INT_CMD-1:0] o_int_cmd_ready,
    input  icmd_t    [NUM_INT_CMD-1:0] i_int_cmd,
    // Merged commands toward mly_key
    output logic                       o_icmd_valid,
    input  logic                       i_icmd_ready,
    output icmd_t                      o_icmd,
    // Flush pass and its end
    output logic                       o_flush_valid,
    input  logic                       i_flush_ready,
    output logic     [            7:0] o_flush_tag,
    input  logic                       i_flush_done_valid,
    output logic                       o_flush_done_ready,
    input  logic     [            7:0] i_flush_done_tag,
    input  logic     [       TS_W-1:0] i_now_ts,
    // Events from the units
    input  logic     [    NUM_SRC-1:0] i_evt_valid,
    output logic     [    NUM_SRC-1:0] o_evt_ready,
    input  event_t   [    NUM_SRC-1:0] i_evt,
    // Event stream
    output logic                       o_evt_tvalid,
    input  logic                       i_evt_tready,
    output logic     [     HOST_W-1:0] o_evt_tdata,
    output logic                       o_evt_tlast,
    // Places left in the event FIFO for events other than responses
    output logic     [  EVT_CNT_W-1:0] o_evt_room,
    output cnt_inc_t                   o_cnt_inc
);

  localparam int unsigned KEY_BEATS = 3;
  localparam int unsigned HDR_W = 38;
  localparam int unsigned KEY_TOP_W = KEY_W - 2 * HOST_W;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned BEAT_W = $clog2(EVENT_BEATS);

  // Header fields of command beat 0
  localparam int unsigned HDR_OP_LSB = 0;
  localparam int unsigned HDR_TAG_LSB = 4;
  localparam int unsigned HDR_ACTION_LSB = 12;
  localparam int unsigned HDR_LIMIT_LSB = 14;

  logic [EVT_CNT_W-1:0] fifo_count;

  // Command assembly
  localparam int unsigned CMD_BEATS = KEY_BEATS + 1;

  logic [HDR_W-1:0] cmd_header_r;
  logic [KEY_W-1:0] cmd_key_r;
  logic [2:0] cmd_count_r;
  logic cmd_full_r;
  logic cmd_accept;
  logic cmd_release;
  logic cmd_room;
  logic [OUT_W-1:0] outstanding_r;
  logic response_done;
  cmd_op_e header_op;
  logic header_valid_op;
  logic header_flush;
  logic host_cmd_valid;
  logic host_cmd_taken;
  icmd_t host_icmd;
  logic reject_valid;
  logic reject_ready;
  event_t reject_evt;

  assign header_op = cmd_op_e'(cmd_header_r[HDR_OP_LSB+:4]);

  // Commands that name a flow have exactly four beats, and flush has one
  assign header_valid_op = ((header_op == CMD_INSERT) || (header_op == CMD_DELETE) ||
      (header_op == CMD_QUERY) || (header_op == CMD_SET_ACTION)) &&
      (32'(cmd_count_r) == CMD_BEATS);
  assign header_flush = (header_op == CMD_FLUSH) && (cmd_count_r == 3'd1);

  // A command is taken beat by beat while its response is sure of a place in the event FIFO
  assign cmd_room = (32'(outstanding_r) < MAX_OUTSTANDING) &&
      (32'(fifo_count) + 32'(outstanding_r) < EVT_DEPTH);
  assign o_cmd_tready = i_rst_n && !cmd_full_r && cmd_room;
  assign cmd_accept = i_cmd_tvalid && o_cmd_tready;
  assign cmd_release = host_cmd_taken || (o_flush_valid && i_flush_ready) ||
      (reject_valid && reject_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_count_r <= '0;
      cmd_full_r  <= 1'b0;
    end else if (cmd_accept) begin
      cmd_count_r <= (cmd_count_r == 3'd7) ? cmd_count_r : cmd_count_r + 1'b1;
      cmd_full_r  <= i_cmd_tlast;
    end else if (cmd_release) begin
      cmd_count_r <= '0;
      cmd_full_r  <= 1'b0;
    end
  end

  // Beats past the fourth are ignored and make the command invalid
  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      case (cmd_count_r)
        3'd0: begin
          cmd_header_r <= i_cmd_tdata[HDR_W-1:0];
          cmd_key_r <= '0;
        end
        3'd1: cmd_key_r[HOST_W-1:0] <= i_cmd_tdata;
        3'd2: cmd_key_r[2*HOST_W-1:HOST_W] <= i_cmd_tdata;
        3'd3: cmd_key_r[KEY_W-1:2*HOST_W] <= i_cmd_tdata[KEY_TOP_W-1:0];
        default: ;
      endcase
    end
  end

  // Host command descriptor, stamped with the block's time
  always_comb begin
    host_icmd = '0;
    host_icmd.op = header_op;
    host_icmd.src = CSRC_HOST;
    host_icmd.tag = cmd_header_r[HDR_TAG_LSB+:8];
    host_icmd.action = action_e'(cmd_header_r[HDR_ACTION_LSB+:2]);
    host_icmd.byte_limit = cmd_header_r[HDR_LIMIT_LSB+:24];
    host_icmd.key = cmd_key_r;
    host_icmd.ts = i_now_ts;
  end

  assign host_cmd_valid = cmd_full_r && header_valid_op;
  assign o_flush_valid = cmd_full_r && header_flush;
  assign o_flush_tag = cmd_header_r[HDR_TAG_LSB+:8];

  // Command merge. A two-entry queue behind the arbiter keeps the output stable while it waits.
  localparam int unsigned MERGE_N = NUM_INT_CMD + 1;
  localparam int unsigned MERGE_W = $clog2(MERGE_N);

  logic [MERGE_N-1:0] merge_req;
  logic [MERGE_N-1:0] merge_grant;
  logic [MERGE_W-1:0] merge_index;
  logic merge_any;
  logic merge_ready;
  icmd_t [MERGE_N-1:0] merge_cmd;

  assign merge_req = {i_int_cmd_valid, host_cmd_valid};
  assign merge_cmd = {i_int_cmd, host_icmd};

  mly_rr_arb #(
      .N(MERGE_N)
  ) u_merge_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (merge_req),
      .i_advance(merge_ready),
      .o_grant  (merge_grant),
      .o_index  (merge_index),
      .o_valid  (merge_any)
  );

  mly_fifo #(
      .WIDTH($bits(icmd_t)),
      .DEPTH(2)
  ) u_merge_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(merge_any && i_rst_n),
      .o_ready(merge_ready),
      .i_data (merge_cmd[merge_index]),
      .o_valid(o_icmd_valid),
      .i_ready(i_icmd_ready),
      .o_data (o_icmd),
      .o_count()
  );

  assign host_cmd_taken  = merge_grant[0] && merge_ready && i_rst_n;
  assign o_int_cmd_ready = merge_grant[MERGE_N-1:1] & {NUM_INT_CMD{merge_ready && i_rst_n}};

  // Rejection: an unknown opcode or a wrong beat count
  localparam logic [3:0] STATUS_REJECTED = 4'd4;

  assign reject_valid = cmd_full_r && !header_valid_op && !header_flush;

  always_comb begin
    reject_evt = '0;
    reject_evt.body.etype = EVT_CMD_DONE;
    reject_evt.body.tag = cmd_header_r[HDR_TAG_LSB+:8];
    reject_evt.body.status = STATUS_REJECTED;
  end

  // Completion of a host flush
  event_t flush_done_evt;

  always_comb begin
    flush_done_evt = '0;
    flush_done_evt.body.etype = EVT_CMD_DONE;
    flush_done_evt.body.tag = i_flush_done_tag;
  end

  // Outstanding commands, released when their response enters the event FIFO
  logic [OUT_W-1:0] outstanding_nxt;

  assign outstanding_nxt = outstanding_r + OUT_W'(cmd_accept && i_cmd_tlast) - OUT_W'(response_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  // Event merge, the rejection path and the flush completion after the units
  localparam int unsigned ARB_N = NUM_SRC + 2;
  localparam int unsigned SRC_REJECT = NUM_SRC;
  localparam int unsigned SRC_FLUSH = NUM_SRC + 1;
  localparam int unsigned ARB_W = $clog2(ARB_N);

  logic [ARB_N-1:0] src_valid;
  event_t [ARB_N-1:0] src_evt;
  logic [ARB_N-1:0] is_response;
  logic [ARB_N-1:0] arb_grant;
  logic [ARB_W-1:0] arb_index;
  logic arb_valid;
  logic fifo_in_ready;
  logic room_for_other;
  logic [ARB_N-1:0] eligible;
  logic [ARB_N-1:0] drop;
  logic push;

  assign src_valid = {i_flush_done_valid, reject_valid, i_evt_valid};
  assign src_evt   = {flush_done_evt, reject_evt, i_evt};

  for (genvar s = 0; s < ARB_N; s++) begin : g_src
    assign is_response[s] = (src_evt[s].body.etype == EVT_QUERY) ||
        (src_evt[s].body.etype == EVT_CMD_DONE);
  end

  // Other events leave MAX_OUTSTANDING places free, so a flood of them never holds up commands
  assign room_for_other = (32'(fifo_count) + MAX_OUTSTANDING) < EVT_DEPTH;

  // Responses always compete; other events compete only while there is room and are dropped otherwise
  assign eligible = src_valid & (is_response | {ARB_N{room_for_other}});
  assign drop = src_valid & ~is_response & {ARB_N{!room_for_other}};
  assign push = arb_valid && fifo_in_ready;
  assign response_done = push && is_response[arb_index] && (outstanding_r != '0);
  assign o_evt_ready = arb_grant[NUM_SRC-1:0] & {NUM_SRC{fifo_in_ready}} | drop[NUM_SRC-1:0];
  assign reject_ready = arb_grant[SRC_REJECT] && fifo_in_ready;
  assign o_flush_done_ready = arb_grant[SRC_FLUSH] && fifo_in_ready;

  mly_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (eligible),
      .i_advance(fifo_in_ready),
      .o_grant  (arb_grant),
      .o_index  (arb_index),
      .o_valid  (arb_valid)
  );

  // Dropped events, counted one per cycle from an accumulator
  localparam int unsigned DROP_W = 16;
  logic [DROP_W-1:0] drop_pending_r;
  logic [$clog2(ARB_N+1)-1:0] drop_now;

  always_comb begin
    drop_now = '0;
    for (int s = 0; s < ARB_N; s++) begin
      drop_now += $bits(drop_now)'(drop[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_pending_r <= '0;
    end else begin
      drop_pending_r <= drop_pending_r + DROP_W'(drop_now) - DROP_W'(drop_pending_r != '0);
    end
  end

  // Event FIFO. The bits of an event above its body are zero on every port, so only the body is
  // stored. This keeps the RAM at five register-file tiles and leaves the upper input bits unused.
  logic fifo_out_valid;
  logic fifo_out_ready;
  event_body_t fifo_out_body;
  event_t fifo_out;
  logic [BEAT_W-1:0] evt_beat_r;

  mly_fifo #(
      .WIDTH($bits(event_body_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arb_valid),
      .o_ready(fifo_in_ready),
      .i_data (src_evt[arb_index].body),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_body),
      .o_count(fifo_count)
  );

  always_comb begin
    fifo_out = '0;
    fifo_out.body = fifo_out_body;
  end

  // Room for other events, as it stands in the next cycle. Responses still to come are counted as
  // if queued already, so mly_age can pace its flush by this figure alone.
  localparam int unsigned OTHER_PLACES = EVT_DEPTH - MAX_OUTSTANDING;

  logic [EVT_CNT_W-1:0] evt_room_r;
  logic [  EVT_CNT_W:0] evt_used_nxt;

  assign evt_used_nxt = (EVT_CNT_W + 1)'(fifo_count) + (EVT_CNT_W + 1)'(push) -
      (EVT_CNT_W + 1)'(fifo_out_valid && fifo_out_ready) + (EVT_CNT_W + 1)'(outstanding_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_room_r <= EVT_CNT_W'(OTHER_PLACES);
    end else if (32'(evt_used_nxt) >= OTHER_PLACES) begin
      evt_room_r <= '0;
    end else begin
      evt_room_r <= EVT_CNT_W'(OTHER_PLACES - 32'(evt_used_nxt));
    end
  end

  assign o_evt_room = evt_room_r;

  // Three beats per event, least significant first
  assign o_evt_tvalid = fifo_out_valid;
  assign o_evt_tdata = fifo_out[32'(evt_beat_r)*HOST_W+:HOST_W];
  assign o_evt_tlast = (32'(evt_beat_r) == EVENT_BEATS - 1);
  assign fifo_out_ready = i_evt_tready && o_evt_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_beat_r <= '0;
    end else if (o_evt_tvalid && i_evt_tready) begin
      evt_beat_r <= o_evt_tlast ? '0 : evt_beat_r + 1'b1;
    end
  end

  // Flow ends by reason, from every flow-end event taken, whether queued or dropped
  localparam int unsigned NUM_REASONS = 8;
  localparam int unsigned END_ACC_W = 8;
  localparam int unsigned SRC_CNT_W = $clog2(NUM_SRC + 1);

  logic [NUM_REASONS-1:0][SRC_CNT_W-1:0] ends_now;
  logic [NUM_REASONS-1:0][END_ACC_W-1:0] ends_pending_r;

  always_comb begin
    ends_now = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (i_evt_valid[s] && o_evt_ready[s] && (i_evt[s].body.etype == EVT_FLOW_END)) begin
        ends_now[i_evt[s].body.reason] += 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_pending_r <= '0;
    end else begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        ends_pending_r[r] <= ends_pending_r[r] + END_ACC_W'(ends_now[r]) -
            END_ACC_W'(ends_pending_r[r] != '0);
      end
    end
  end

  // Counters
  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[CNT_EVT_DROP] = (drop_pending_r != '0);
    o_cnt_inc[CNT_END_FIN] = (ends_pending_r[END_FIN] != '0);
    o_cnt_inc[CNT_END_RST] = (ends_pending_r[END_RST] != '0);
    o_cnt_inc[CNT_END_IDLE] = (ends_pending_r[END_IDLE] != '0);
    o_cnt_inc[CNT_END_HOST] = (ends_pending_r[END_HOST] != '0);
    o_cnt_inc[CNT_END_REPLACED] = (ends_pending_r[END_REPLACED] != '0);
    o_cnt_inc[CNT_END_WRITE_ERR] = (ends_pending_r[END_WRITE_ERR] != '0);
  end

`ifndef SYNTHESIS
  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_icmd_valid && !i_icmd_ready |=> o_icmd_valid && $stable(
      o_icmd
  ));
  a_evt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_tvalid && !i_evt_tready |=> o_evt_tvalid && $stable(
      o_evt_tdata
  ) && $stable(
      o_evt_tlast
  ));
  a_response_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(fifo_count) + 32'(outstanding_r)) <= EVT_DEPTH);
  a_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(o_evt_room) == ((32'(fifo_count) + 32'(outstanding_r) >= OTHER_PLACES) ? 0 :
        OTHER_PLACES - 32'(fifo_count) - 32'(outstanding_r)));
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_pad_check
    a_evt_pad_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_valid[s] |-> i_evt[s].pad == '0);
  end
  a_response_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop & is_response) == '0);
  a_drop_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_pending_r != '1);
  for (genvar r = 0; r < NUM_REASONS; r++) begin : g_end_check
    a_end_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ends_pending_r[r] != '1);
  end
  a_int_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_int_cmd_valid & ~o_int_cmd_ready) != '0 |=> (i_int_cmd_valid & $past(
      i_int_cmd_valid & ~o_int_cmd_ready
  )) == $past(
      i_int_cmd_valid & ~o_int_cmd_ready
  ));
  a_flush_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush_valid && !i_flush_ready |=> o_flush_valid && $stable(
      o_flush_tag
  ));
  a_no_cmd_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cmd_tready && (o_int_cmd_ready == '0));
`endif

endmodule
