// Cache side of the age walk. Before a bucket is read from the table, its cache set is read line by
// line through the cache's spare read port. Each line that holds a flow of that bucket is decided
// here from the cached record, and the decision is kept in the read's slot, so that the table answer
// for the same flow ID takes the cached decision instead of its own older copy.
module mly_age_probe
  import mly_pkg::*;
#(
    parameter  int unsigned SLOTS  = 32,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Bucket to probe
    input  logic                        i_start,
    input  bucket_t                     i_bucket,
    input  logic      [     SLOT_W-1:0] i_slot,
    output logic                        o_idle,
    output logic                        o_done,
    input  logic                        i_take,
    output bucket_t                     o_bucket,
    output logic      [     SLOT_W-1:0] o_slot,
    input  logic      [    RTIME_W-1:0] i_now_rtime,
    input  logic      [    RTIME_W-1:0] i_min_timeout,
    // Cache lines
    output logic                        o_cache_valid,
    input  logic                        i_cache_ready,
    output logic      [CACHE_SET_W-1:0] o_cache_set,
    output logic      [      WAY_W-1:0] o_cache_way,
    input  logic                        i_cache_rsp_valid,
    input  logic                        i_cache_rsp_live,
    input  flow_id_t                    i_cache_rsp_id,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the state, last_seen and out-of-order bits are read
    input  flow_rec_t                   i_cache_rsp_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    // Decision for a table answer
    input  logic      [     SLOT_W-1:0] i_look_slot,
    input  way_t                        i_look_way,
    input  logic      [      GEN_W-1:0] i_look_gen,
    output logic                        o_look_cached,
    output logic                        o_look_send
);

  localparam int unsigned COUNT_W = $clog2(TAB_WAYS + 1);

  logic run_r;
  bucket_t bucket_r;
  logic [SLOT_W-1:0] slot_r;
  logic [COUNT_W-1:0] asked_r;
  logic [COUNT_W-1:0] decided_r;
  logic asked_all;
  logic ask;
  logic line_r;
  way_t line_way_r;
  logic [GEN_W-1:0] line_gen_r;
  logic line_forced_r;
  logic [RTIME_W-1:0] line_idle_r;
  logic decide_r;
  logic [SLOTS-1:0][TAB_WAYS-1:0] cached_r;
  logic [SLOTS-1:0][TAB_WAYS-1:0] send_r;
  logic [SLOTS-1:0][TAB_WAYS-1:0][GEN_W-1:0] gen_r;

  // Line reads
  assign asked_all = (32'(asked_r) == TAB_WAYS);
  assign o_cache_valid = i_rst_n && run_r && !asked_all;
  assign o_cache_set = bucket_r[CACHE_SET_W-1:0];
  assign o_cache_way = way_t'(asked_r);
  assign ask = o_cache_valid && i_cache_ready;
  assign o_done = run_r && (32'(decided_r) == TAB_WAYS);
  assign o_idle = !run_r;
  assign o_bucket = bucket_r;
  assign o_slot = slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      asked_r <= '0;
      decided_r <= '0;
      bucket_r <= '0;
      slot_r <= '0;
    end else begin
      if (i_start) begin
        run_r <= 1'b1;
        asked_r <= '0;
        decided_r <= '0;
        bucket_r <= i_bucket;
        slot_r <= i_slot;
      end else begin
        if (o_done && i_take) begin
          run_r <= 1'b0;
        end
        asked_r   <= asked_r + COUNT_W'(ask);
        decided_r <= decided_r + COUNT_W'(decide_r);
      end
    end
  end

  // Line answers: a flow of this bucket, and its idle time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r   <= 1'b0;
      decide_r <= 1'b0;
    end else begin
      line_r   <= i_cache_rsp_valid && i_cache_rsp_live && (i_cache_rsp_id.bucket == bucket_r);
      decide_r <= i_cache_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cache_rsp_valid) begin
      line_way_r <= i_cache_rsp_id.way;
      line_gen_r <= i_cache_rsp_id.gen;
      line_forced_r <= (i_cache_rsp_rec.body.state == FST_ENDING) ||
          i_cache_rsp_rec.body.dirs[0].rsum.ooo_active ||
          i_cache_rsp_rec.body.dirs[1].rsum.ooo_active;
      line_idle_r <= i_now_rtime - i_cache_rsp_rec.body.last_seen;
    end
  end

  // Decisions kept per slot, cleared when the slot's probe starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cached_r <= '0;
    end else begin
      if (i_start) begin
        cached_r[i_slot] <= '0;
      end else if (decide_r && line_r) begin
        cached_r[slot_r][line_way_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r && line_r) begin
      gen_r[slot_r][line_way_r]  <= line_gen_r;
      send_r[slot_r][line_way_r] <= line_forced_r || (line_idle_r > i_min_timeout);
    end
  end

  assign o_look_cached = cached_r[i_look_slot][i_look_way] &&
      (gen_r[i_look_slot][i_look_way] == i_look_gen);
  assign o_look_send = send_r[i_look_slot][i_look_way];

`ifndef SYNTHESIS
  a_cache_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cache_valid && !i_cache_ready |=> o_cache_valid && $stable(
      o_cache_way
  ) && $stable(
      o_cache_set
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);
  a_answer_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cache_rsp_valid |-> run_r && (decided_r < asked_r));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_cache_valid);
`endif

endmodule
