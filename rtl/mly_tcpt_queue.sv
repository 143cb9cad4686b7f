// Queue stage of the TCP engine. It pushes the records, events, out-of-order items and retire of
// one decided item into their queues, one record per cycle, and offers a retire only once mly_out
// and the event stream have taken every record and event queued up to it.
module mly_tcpt_queue
  import mly_pkg::*;
  import mly_tcpt_pkg::*;
#(
    parameter int unsigned ENGINE = 0,
    parameter int unsigned OD_DEPTH = 2,
    parameter int unsigned EV_DEPTH = 4,
    parameter int unsigned RSEG_DEPTH = 4,
    parameter int unsigned RET_DEPTH = 3,
    localparam int unsigned RSEG_CW = $clog2(RSEG_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Item from the build stage
    input  logic                        i_valid,
    output logic                        o_ready,
    input  tres_t                       i_res,
    // Out-of-order items held here and in the segment queue, for the room checks
    output logic     [             1:0] o_rseg_left,
    output logic     [     RSEG_CW-1:0] o_rseg_count,
    // Retire to the context manager
    output logic                        o_ret_valid,
    input  logic                        i_ret_ready,
    output retire_t                     o_ret,
    // Output descriptors
    output logic                        o_od_valid,
    input  logic                        i_od_ready,
    output odesc_t                      o_od,
    // Out-of-order path
    output logic                        o_rseg_valid,
    input  logic                        i_rseg_ready,
    output rseg_t                       o_rseg,
    // Events, counters and skip reports
    output logic                        o_evt_valid,
    input  logic                        i_evt_ready,
    output event_t                      o_evt,
    output cnt_inc_t                    o_cnt_inc,
    output logic                        o_skip_valid,
    output logic     [     QUEUE_W-1:0] o_skip_queue,
    output logic     [SKIP_BYTES_W-1:0] o_skip_bytes
);

  localparam int unsigned OD_W = $bits(odesc_t);
  localparam int unsigned EV_W = $bits(event_t);
  localparam int unsigned RSEG_W = $bits(rseg_t);
  localparam int unsigned RETQ_W = $bits(tret_entry_t);
  localparam int unsigned OD_CW = $clog2(OD_DEPTH + 1);
  localparam int unsigned EV_CW = $clog2(EV_DEPTH + 1);
  localparam int unsigned RET_CW = $clog2(RET_DEPTH + 1);

  logic s3_valid_r;
  tres_t s3_res_r;
  logic s3_first_r;
  logic [OD_CNT_W-1:0] s3_od_sent_r;
  logic [EV_CNT_W-1:0] s3_ev_sent_r;
  logic s3_rseg_done_r;
  logic s3_end_done_r;
  logic s3_ret_done_r;
  logic s3_done;
  logic take;

  logic [MARK_W-1:0] od_push_cnt_r;
  logic [MARK_W-1:0] od_pop_cnt_r;
  logic [MARK_W-1:0] ev_push_cnt_r;
  logic [MARK_W-1:0] ev_pop_cnt_r;

  logic od_push;
  logic od_q_ready;
  logic od_q_valid;
  odesc_t od_q_data;
  logic [OD_CW-1:0] od_q_count;
  logic ev_push;
  logic ev_q_ready;
  logic ev_q_valid;
  event_t ev_q_data;
  logic [EV_CW-1:0] ev_q_count;
  logic rseg_push;
  logic end_push;
  logic rseg_q_ready;
  logic rseg_q_valid;
  logic [RSEG_CW-1:0] rseg_q_count;
  logic ret_push;
  logic ret_q_ready;
  logic ret_q_valid;
  tret_entry_t ret_q_data;
  tret_entry_t ret_entry;
  logic [RET_CW-1:0] ret_q_count;
  logic [MARK_W-1:0] od_wait;
  logic [MARK_W-1:0] ev_wait;
  logic ret_clear;
  logic od_pop;
  logic ev_pop;
  logic ret_pop;
  logic od_left;
  logic ev_left;
  cnt_inc_t cnt_nxt;

  assign o_ready = !s3_valid_r || s3_done;
  assign take = i_valid && o_ready;
  assign o_rseg_left = 2'(s3_valid_r && s3_res_r.rseg_valid && !s3_rseg_done_r) +
      2'(s3_valid_r && s3_res_r.rseg_two && !s3_end_done_r);
  assign o_rseg_count = rseg_q_count;

  // Queue stage: one record per cycle, the event, segment and retire alongside
  assign od_left = s3_od_sent_r != s3_res_r.od_count;
  assign ev_left = s3_ev_sent_r != s3_res_r.ev_count;
  assign od_push = s3_valid_r && od_left && od_q_ready;
  assign ev_push = s3_valid_r && ev_left && ev_q_ready;
  assign rseg_push = s3_valid_r && s3_res_r.rseg_valid && !s3_rseg_done_r && rseg_q_ready;
  assign end_push = rseg_push && s3_res_r.rseg_two && !s3_end_done_r;
  assign ret_push = s3_valid_r && s3_res_r.ret_valid && !s3_ret_done_r && ret_q_ready;
  assign s3_done = (!od_left || (od_push && s3_od_sent_r + 1'b1 == s3_res_r.od_count)) &&
      (!ev_left || (ev_push && s3_ev_sent_r + 1'b1 == s3_res_r.ev_count)) &&
      (!s3_res_r.rseg_valid || s3_rseg_done_r || (rseg_push && !end_push)) &&
      (!s3_res_r.ret_valid || s3_ret_done_r || ret_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_first_r <= 1'b0;
      s3_od_sent_r <= '0;
      s3_ev_sent_r <= '0;
      s3_rseg_done_r <= 1'b0;
      s3_end_done_r <= 1'b0;
      s3_ret_done_r <= 1'b0;
    end else if (!s3_valid_r || s3_done) begin
      s3_valid_r <= take;
      s3_first_r <= take;
      s3_od_sent_r <= '0;
      s3_ev_sent_r <= '0;
      s3_rseg_done_r <= 1'b0;
      s3_end_done_r <= 1'b0;
      s3_ret_done_r <= 1'b0;
    end else begin
      s3_first_r <= 1'b0;
      s3_od_sent_r <= s3_od_sent_r + OD_CNT_W'(od_push);
      s3_ev_sent_r <= s3_ev_sent_r + EV_CNT_W'(ev_push);
      s3_rseg_done_r <= s3_rseg_done_r || (rseg_push && !end_push);
      s3_end_done_r <= s3_end_done_r || end_push;
      s3_ret_done_r <= s3_ret_done_r || ret_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s3_res_r <= i_res;
    end
  end

  // The retire waits for the records and events counted up to its own
  always_comb begin
    ret_entry.ret = s3_res_r.ret;
    ret_entry.od_mark = od_push_cnt_r + MARK_W'(s3_res_r.od_count - s3_od_sent_r);
    ret_entry.ev_mark = ev_push_cnt_r + MARK_W'(s3_res_r.ev_count - s3_ev_sent_r);
  end

  mly_fifo #(
      .WIDTH(OD_W),
      .DEPTH(OD_DEPTH)
  ) u_od_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(od_push),
      .o_ready(od_q_ready),
      .i_data (s3_res_r.od[s3_od_sent_r[OD_IDX_W-1:0]]),
      .o_valid(od_q_valid),
      .i_ready(i_od_ready),
      .o_data (od_q_data),
      .o_count(od_q_count)
  );

  mly_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_ev_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_push),
      .o_ready(ev_q_ready),
      .i_data (s3_res_r.ev[s3_ev_sent_r[EV_IDX_W-1:0]]),
      .o_valid(ev_q_valid),
      .i_ready(i_evt_ready),
      .o_data (ev_q_data),
      .o_count(ev_q_count)
  );

  mly_fifo #(
      .WIDTH(RSEG_W),
      .DEPTH(RSEG_DEPTH)
  ) u_rseg_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rseg_push),
      .o_ready(rseg_q_ready),
      .i_data (end_push ? s3_res_r.rseg_end : s3_res_r.rseg),
      .o_valid(rseg_q_valid),
      .i_ready(i_rseg_ready),
      .o_data (o_rseg),
      .o_count(rseg_q_count)
  );

  mly_fifo #(
      .WIDTH(RETQ_W),
      .DEPTH(RET_DEPTH)
  ) u_ret_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ret_push),
      .o_ready(ret_q_ready),
      .i_data (ret_entry),
      .o_valid(ret_q_valid),
      .i_ready(i_ret_ready && ret_clear),
      .o_data (ret_q_data),
      .o_count(ret_q_count)
  );

  // Outputs
  assign o_od_valid = i_rst_n && od_q_valid;
  assign o_od = od_q_data;
  assign o_evt_valid = i_rst_n && ev_q_valid;
  assign o_evt = ev_q_data;
  assign o_rseg_valid = i_rst_n && rseg_q_valid;
  assign od_wait = ret_q_data.od_mark - od_pop_cnt_r;
  assign ev_wait = ret_q_data.ev_mark - ev_pop_cnt_r;
  assign ret_clear = (od_wait == '0 || od_wait[MARK_W-1]) && (ev_wait == '0 || ev_wait[MARK_W-1]);
  assign o_ret_valid = i_rst_n && ret_q_valid && ret_clear;
  assign o_ret = ret_q_data.ret;
  assign od_pop = o_od_valid && i_od_ready;
  assign ev_pop = o_evt_valid && i_evt_ready;
  assign ret_pop = o_ret_valid && i_ret_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      od_push_cnt_r <= '0;
      od_pop_cnt_r  <= '0;
      ev_push_cnt_r <= '0;
      ev_pop_cnt_r  <= '0;
    end else begin
      od_push_cnt_r <= od_push_cnt_r + MARK_W'(od_push);
      od_pop_cnt_r  <= od_pop_cnt_r + MARK_W'(od_pop);
      ev_push_cnt_r <= ev_push_cnt_r + MARK_W'(ev_push);
      ev_pop_cnt_r  <= ev_pop_cnt_r + MARK_W'(ev_pop);
    end
  end

  // Counters
  // A first segment can skip both its flow-start and its data record, but the counter takes one
  // increment per cycle, so the second is owed and added in a cycle without a skip.
  localparam int unsigned OWED_W = 8;
  logic [OWED_W-1:0] skip_owed_r;
  logic skip_owe;
  logic skip_pay;

  assign skip_owe = s3_valid_r && s3_first_r && s3_res_r.skip_extra;
  assign skip_pay = (skip_owed_r != '0)
      && !(s3_valid_r && s3_first_r && s3_res_r.cnt[CNT_QUEUE_SKIP]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_owed_r <= '0;
    end else begin
      skip_owed_r <= skip_owed_r + OWED_W'(skip_owe) - OWED_W'(skip_pay);
    end
  end

  always_comb begin
    cnt_nxt = '0;
    if (s3_valid_r && s3_first_r) begin
      cnt_nxt = s3_res_r.cnt;
    end
    if (skip_pay) begin
      cnt_nxt[CNT_QUEUE_SKIP] = 1'b1;
    end
    if (ev_push && s3_res_r.ev[s3_ev_sent_r[EV_IDX_W-1:0]].body.etype == EVT_FLOW_END) begin
      cnt_nxt[CNT_FLOW_END] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
    end
  end

  // Skip reports, one per item with skipped payload
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_skip_valid <= 1'b0;
    end else begin
      o_skip_valid <= s3_valid_r && s3_first_r && s3_res_r.skip_bytes != '0;
    end
    o_skip_queue <= s3_res_r.skip_queue;
    o_skip_bytes <= s3_res_r.skip_bytes;
  end

`ifndef SYNTHESIS
  logic [MARK_W-1:0] last_od_mark;
  logic [MARK_W-1:0] mark_step;
  logic [MARK_W-1:0] od_in_flight;
  logic last_mark_valid;

  assign mark_step = ret_q_data.od_mark - last_od_mark;
  assign od_in_flight = od_push_cnt_r - od_pop_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_mark_valid <= 1'b0;
      last_od_mark <= '0;
    end else if (ret_pop) begin
      last_mark_valid <= 1'b1;
      last_od_mark <= ret_q_data.od_mark;
    end
  end

  a_rseg_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && s3_res_r.rseg_valid && !s3_rseg_done_r |-> rseg_q_ready)
  else $error("mly_tcpt %0d: an out-of-order item found its queue full", ENGINE);
  a_retire_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_pop |-> (od_wait == '0 || od_wait[MARK_W-1]) && (ev_wait == '0 || ev_wait[MARK_W-1]));
  a_retire_marks_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_pop && last_mark_valid |-> !mark_step[MARK_W-1]);
  a_od_pushes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(od_in_flight) <= OD_DEPTH);
  a_ret_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable(
      o_ret
  ));
  a_od_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_od_valid && !i_od_ready |=> o_od_valid && $stable(
      o_od
  ));
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ));
  a_rseg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rseg_valid && !i_rseg_ready |=> o_rseg_valid && $stable(
      o_rseg
  ));
  a_s3_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> s3_od_sent_r <= s3_res_r.od_count && s3_ev_sent_r <= s3_res_r.ev_count);
  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(od_q_count) <= OD_DEPTH && 32'(ev_q_count) <= EV_DEPTH &&
    32'(rseg_q_count) <= RSEG_DEPTH && ret_q_count != '0 || !ret_q_valid);
  a_skip_owed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_owe |-> skip_owed_r != '1);
`endif

endmodule
