// Age walk and flush. Every WALK_INTERVAL cycles the walk probes one bucket's cache set line by line
// through the cache's spare read port, keeps a decision per cached flow of that bucket, and then reads
// the bucket itself on its own port of mly_ftab. mly_age_check turns each flow that may have timed out
// into an age command for the merge, decided on the cached copy where there is one. A flush first lets
// the periodic walk's reads finish, then reads every bucket and sends a flush command per valid way,
// each only while the event queue of mly_host has a place for every flow end still on its way. It
// reports the end of its pass once every one of those commands has left its engine.
module mly_age
  import mly_pkg::*;
#(
    parameter int unsigned MAX_WALKS  = 32,
    parameter int unsigned CMD_DEPTH  = MAX_WALKS * TAB_WAYS,
    // Cycles between two flush reads while mly_ctxm uses the table
    parameter int unsigned FLUSH_GAP  = 32,
    parameter int unsigned EVT_ROOM_W = 6
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the table size, time shift, timeouts, walk interval and enable are used
    input  cfg_t                                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Frame time at the merge
    input  logic      [            1:0]              i_time_valid,
    input  logic      [            1:0][   TS_W-1:0] i_time,
    output logic      [       TS_W-1:0]              o_now_ts,
    // Flush requests
    input  logic                                     i_flush_start,
    output logic                                     o_flush_busy,
    input  logic                                     i_host_flush_valid,
    output logic                                     o_host_flush_ready,
    input  logic      [            7:0]              i_host_flush_tag,
    output logic                                     o_host_done_valid,
    input  logic                                     i_host_done_ready,
    output logic      [            7:0]              o_host_done_tag,
    // Table walk
    output logic                                     o_walk_valid,
    input  logic                                     i_walk_ready,
    output bucket_t                                  o_walk_bucket,
    output logic      [       TM_W-1:0]              o_walk_tag,
    input  logic                                     i_walk_rsp_valid,
    output logic                                     o_walk_rsp_ready,
    input  ftab_rsp_t                                i_walk_rsp,
    input  logic                                     i_table_busy,
    // Cache lines
    output logic                                     o_cache_valid,
    input  logic                                     i_cache_ready,
    output logic      [CACHE_SET_W-1:0]              o_cache_set,
    output logic      [      WAY_W-1:0]              o_cache_way,
    input  logic                                     i_cache_rsp_valid,
    input  logic                                     i_cache_rsp_live,
    input  flow_id_t                                 i_cache_rsp_id,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the state, last_seen and out-of-order bits are read
    input  flow_rec_t                                i_cache_rsp_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    // Flush commands on their way through mly_ctxm and the engines
    input  logic      [NUM_ENGINES-1:0]              i_fence_disp_valid,
    input  logic      [NUM_ENGINES-1:0]              i_fence_disp_mark,
    input  logic      [NUM_ENGINES-1:0][ECELL_W-1:0] i_fence_disp_cell,
    input  logic      [NUM_ENGINES-1:0]              i_fence_ret_valid,
    input  logic      [NUM_ENGINES-1:0][ECELL_W-1:0] i_fence_ret_cell,
    input  logic                                     i_fence_lost,
    // Places left in the event queue of mly_host
    input  logic      [ EVT_ROOM_W-1:0]              i_evt_room,
    // Commands toward the merge
    output logic                                     o_cmd_valid,
    input  logic                                     i_cmd_ready,
    output icmd_t                                    o_cmd
);

  localparam int unsigned OUT_W = $clog2(MAX_WALKS + 1);
  localparam int unsigned FREE_W = $clog2(CMD_DEPTH + 3);
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned SLOT_W = $clog2(MAX_WALKS);
  localparam int unsigned GAP_W = $clog2(FLUSH_GAP + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(TAB_WAYS + 1);
  localparam int unsigned FENCE_MAX = 1023;
  localparam int unsigned PENDING_W = $clog2(FENCE_MAX + NUM_ENGINES * CELLS_PER_ENGINE + 1);

  typedef enum logic [2:0] {
    WALK_AGE,
    WALK_DRAIN,
    WALK_FLUSH,
    WALK_FLUSH_END,
    WALK_FENCE,
    WALK_DONE
  } walk_state_e;

  walk_state_e state_r;
  logic [1:0] time_valid_r;
  logic [1:0][TS_W-1:0] time_r;
  logic latest_valid_r;
  logic [TS_W-1:0] latest_r;
  logic [TS_W-1:0] now_ts_r;
  logic [RTIME_W-1:0] now_rtime_r;
  logic [RTIME_W-1:0] min_ic_r;
  logic [RTIME_W-1:0] min_timeout_r;
  bucket_t mask_r;
  logic dp_enable_r;
  bucket_t age_bucket_r;
  bucket_t flush_bucket_r;
  logic [WAIT_W-1:0] wait_r;
  logic [OUT_W-1:0] outstanding_r;
  logic req_valid_r;
  bucket_t req_bucket_r;
  logic [TM_W-1:0] req_tag_r;
  logic pending_csr_r;
  logic pending_host_r;
  logic [7:0] pending_tag_r;
  logic serving_host_r;
  logic [7:0] serving_tag_r;
  logic [FREE_W-1:0] check_free;
  logic check_idle;
  logic walk_done;
  logic slot_free;
  logic room;
  logic can_issue;
  logic interval_up;
  logic issue_age;
  logic issue_flush;
  logic issue;
  logic host_take;
  logic flush_pending;
  logic drained;
  logic [MAX_WALKS-1:0] slot_busy_r;
  logic [SLOT_W-1:0] free_slot;
  logic probe_run_r;
  bucket_t probe_bucket_r;
  logic [SLOT_W-1:0] probe_slot_r;
  logic [LINE_COUNT_W-1:0] asked_r;
  logic [LINE_COUNT_W-1:0] decided_r;
  logic asked_all;
  logic ask;
  logic probe_done;
  logic probe_take;
  logic line_r;
  way_t line_way_r;
  logic [GEN_W-1:0] line_gen_r;
  logic line_forced_r;
  logic [RTIME_W-1:0] line_idle_r;
  logic decide_r;
  logic [MAX_WALKS-1:0][TAB_WAYS-1:0] cached_r;
  logic [MAX_WALKS-1:0][TAB_WAYS-1:0] send_r;
  logic [MAX_WALKS-1:0][TAB_WAYS-1:0][GEN_W-1:0] gen_r;
  logic [SLOT_W-1:0] look_slot;
  logic look_cached;
  logic look_send;
  logic rsp_probed;
  logic [GAP_W-1:0] quiet_r;
  logic [GAP_W-1:0] flush_wait_r;
  logic flush_paced;
  logic req_free;
  logic fence_clear;
  logic [PENDING_W-1:0] fence_pending;
  logic flush_sent;
  logic flush_room_r;

  // Block time: the largest frame timestamp seen at the merge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_valid_r <= '0;
      time_r <= '0;
      latest_valid_r <= 1'b0;
      latest_r <= '0;
      now_ts_r <= '0;
      now_rtime_r <= '0;
    end else begin
      time_valid_r <= i_time_valid;
      time_r <= i_time;
      latest_valid_r <= |time_valid_r;
      if (time_valid_r == 2'b11) begin
        latest_r <= (time_r[1] > time_r[0]) ? time_r[1] : time_r[0];
      end else begin
        latest_r <= time_valid_r[1] ? time_r[1] : time_r[0];
      end
      if (latest_valid_r && (latest_r > now_ts_r)) begin
        now_ts_r <= latest_r;
      end
      now_rtime_r <= RTIME_W'(now_ts_r >> i_cfg.time_shift);
    end
  end

  assign o_now_ts = now_ts_r;

  // Configuration, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_ic_r <= '0;
      min_timeout_r <= '0;
      mask_r <= '0;
      dp_enable_r <= 1'b0;
    end else begin
      min_ic_r <= (i_cfg.idle_timeout < i_cfg.closed_timeout) ? i_cfg.idle_timeout :
          i_cfg.closed_timeout;
      min_timeout_r <= (min_ic_r < i_cfg.hole_timeout) ? min_ic_r : i_cfg.hole_timeout;
      mask_r <= ~(BUCKET_W'('1) << i_cfg.table_log2);
      dp_enable_r <= i_cfg.dp_enable;
    end
  end

  // Flush requests
  assign o_host_flush_ready = i_rst_n && !pending_host_r;
  assign host_take = i_host_flush_valid && o_host_flush_ready;
  assign flush_pending = pending_csr_r || pending_host_r;
  assign drained = !req_valid_r && (outstanding_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_csr_r  <= 1'b0;
      pending_host_r <= 1'b0;
      pending_tag_r  <= '0;
    end else begin
      if (state_r == WALK_DRAIN && drained) begin
        pending_csr_r  <= i_flush_start;
        pending_host_r <= host_take;
      end else begin
        pending_csr_r  <= pending_csr_r || i_flush_start;
        pending_host_r <= pending_host_r || host_take;
      end
      if (host_take) begin
        pending_tag_r <= i_host_flush_tag;
      end
    end
  end

  // Walk issue. Each walk in flight, its cache probe included, keeps room for four commands in the
  // check queue.
  assign slot_free = (32'(outstanding_r) < MAX_WALKS);
  assign room = (32'(check_free) >= TAB_WAYS * (32'(outstanding_r) + 1));
  assign req_free = !req_valid_r || i_walk_ready;
  assign can_issue = slot_free && room;
  assign interval_up = (i_cfg.walk_interval != '0) && (wait_r >= i_cfg.walk_interval - 1'b1);
  // A periodic probe is not started in the cycle a flush is asked for, so every read that starts
  // after the request belongs to the flush pass
  assign issue_age = (state_r == WALK_AGE) && dp_enable_r && !flush_pending && !i_flush_start &&
      !host_take && interval_up && can_issue && !probe_run_r;
  assign issue_flush = (state_r == WALK_FLUSH) && can_issue && req_free && flush_paced;
  assign issue = issue_age || issue_flush;
  assign probe_take = probe_done && req_free;
  assign walk_done = i_walk_rsp_valid &&
      ((i_walk_rsp.status == FST_DONE) || (i_walk_rsp.status == FST_RD_ERR));

  // Flush pacing. While mly_ctxm has used the table in the last FLUSH_GAP cycles, a flush reads one
  // bucket per FLUSH_GAP cycles, which keeps it inside the table bandwidth that lookups leave over.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
      flush_wait_r <= '0;
    end else begin
      if (i_table_busy) begin
        quiet_r <= '0;
      end else if (32'(quiet_r) < FLUSH_GAP) begin
        quiet_r <= quiet_r + 1'b1;
      end
      if (issue_flush) begin
        flush_wait_r <= '0;
      end else if (32'(flush_wait_r) < FLUSH_GAP) begin
        flush_wait_r <= flush_wait_r + 1'b1;
      end
    end
  end

  assign flush_paced = (32'(quiet_r) >= FLUSH_GAP) || (32'(flush_wait_r) >= FLUSH_GAP - 1);

  // Slots of probed reads, found again by the answer's tag
  always_comb begin
    free_slot = '0;
    for (int i = MAX_WALKS - 1; i >= 0; i--) begin
      if (!slot_busy_r[i]) begin
        free_slot = SLOT_W'(i);
      end
    end
  end

  assign rsp_probed = i_walk_rsp.tag[TM_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      if (walk_done && rsp_probed) begin
        slot_busy_r[i_walk_rsp.tag[SLOT_W-1:0]] <= 1'b0;
      end
      if (issue_age) begin
        slot_busy_r[free_slot] <= 1'b1;
      end
    end
  end

  // Cache probe: the lines of the bucket's set are read one after the other
  assign asked_all = (32'(asked_r) == TAB_WAYS);
  assign o_cache_valid = i_rst_n && probe_run_r && !asked_all;
  assign o_cache_set = probe_bucket_r[CACHE_SET_W-1:0];
  assign o_cache_way = way_t'(asked_r);
  assign ask = o_cache_valid && i_cache_ready;
  assign probe_done = probe_run_r && (32'(decided_r) == TAB_WAYS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_run_r <= 1'b0;
      asked_r <= '0;
      decided_r <= '0;
      probe_bucket_r <= '0;
      probe_slot_r <= '0;
    end else begin
      if (issue_age) begin
        probe_run_r <= 1'b1;
        asked_r <= '0;
        decided_r <= '0;
        probe_bucket_r <= age_bucket_r & mask_r;
        probe_slot_r <= free_slot;
      end else begin
        if (probe_take) begin
          probe_run_r <= 1'b0;
        end
        asked_r   <= asked_r + LINE_COUNT_W'(ask);
        decided_r <= decided_r + LINE_COUNT_W'(decide_r);
      end
    end
  end

  // Line answers: a flow of this bucket, and its idle time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r   <= 1'b0;
      decide_r <= 1'b0;
    end else begin
      line_r <= i_cache_rsp_valid && i_cache_rsp_live && (i_cache_rsp_id.bucket == probe_bucket_r);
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
      line_idle_r <= now_rtime_r - i_cache_rsp_rec.body.last_seen;
    end
  end

  // Cached decisions per slot, cleared when the slot's probe starts. The table answer for the same
  // flow ID takes the cached decision instead of its own older copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cached_r <= '0;
    end else begin
      if (issue_age) begin
        cached_r[free_slot] <= '0;
      end else if (decide_r && line_r) begin
        cached_r[probe_slot_r][line_way_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r && line_r) begin
      gen_r[probe_slot_r][line_way_r]  <= line_gen_r;
      send_r[probe_slot_r][line_way_r] <= line_forced_r || (line_idle_r > min_timeout_r);
    end
  end

  assign look_slot = i_walk_rsp.tag[SLOT_W-1:0];
  assign look_cached = cached_r[look_slot][i_walk_rsp.way] &&
      (gen_r[look_slot][i_walk_rsp.way] == i_walk_rsp.rec.body.gen);
  assign look_send = send_r[look_slot][i_walk_rsp.way];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_bucket_r <= '0;
      req_tag_r <= '0;
      outstanding_r <= '0;
      wait_r <= '0;
      age_bucket_r <= '0;
    end else begin
      if (issue_flush) begin
        req_valid_r  <= 1'b1;
        req_bucket_r <= flush_bucket_r;
        req_tag_r    <= '0;
      end else if (probe_take) begin
        req_valid_r  <= 1'b1;
        req_bucket_r <= probe_bucket_r;
        req_tag_r    <= {1'b1, (TM_W - 1)'(probe_slot_r)};
      end else if (i_walk_ready) begin
        req_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUT_W'(issue) - OUT_W'(walk_done);

      if (issue_age) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end

      // Setting the enable restarts the walk at bucket 0
      if (i_cfg.dp_enable && !dp_enable_r) begin
        age_bucket_r <= '0;
      end else if (issue_age) begin
        age_bucket_r <= (age_bucket_r + 1'b1) & mask_r;
      end
    end
  end

  assign o_walk_valid = req_valid_r;
  assign o_walk_bucket = req_bucket_r;
  assign o_walk_tag = req_tag_r;
  assign o_walk_rsp_ready = i_rst_n;

  // Flush pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_AGE;
      flush_bucket_r <= '0;
      serving_host_r <= 1'b0;
      serving_tag_r <= '0;
    end else begin
      case (state_r)
        WALK_AGE: begin
          if (flush_pending && dp_enable_r) begin
            state_r <= WALK_DRAIN;
          end
        end
        WALK_DRAIN: begin
          if (drained) begin
            state_r <= WALK_FLUSH;
            flush_bucket_r <= '0;
            serving_host_r <= pending_host_r;
            serving_tag_r <= pending_tag_r;
          end
        end
        WALK_FLUSH: begin
          if (issue_flush) begin
            flush_bucket_r <= flush_bucket_r + 1'b1;
            if ((flush_bucket_r & mask_r) == mask_r) begin
              state_r <= WALK_FLUSH_END;
            end
          end
        end
        WALK_FLUSH_END: begin
          if (drained && check_idle) begin
            state_r <= WALK_FENCE;
          end
        end
        WALK_FENCE: begin
          if (fence_clear) begin
            state_r <= serving_host_r ? WALK_DONE : WALK_AGE;
          end
        end
        WALK_DONE: begin
          if (i_host_done_ready) begin
            state_r <= WALK_AGE;
          end
        end
        default: state_r <= WALK_AGE;
      endcase
    end
  end

  assign o_host_done_valid = (state_r == WALK_DONE);
  assign o_host_done_tag = serving_tag_r;
  // A host flush shows as busy while mly_host offers it, the cycle after its last beat
  assign o_flush_busy = (state_r != WALK_AGE) || flush_pending || i_host_flush_valid;

  // Flush commands against the event queue. Every command that may still end a flow holds one place
  // from the merge until its retire, which comes after its event was queued. The check includes this
  // cycle's command, because the fence counts it only from the next cycle.
  assign flush_sent = o_cmd_valid && i_cmd_ready && (o_cmd.op == CMD_FLUSH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_room_r <= 1'b0;
    end else begin
      flush_room_r <= (32'(fence_pending) + 32'(flush_sent) < 32'(i_evt_room));
    end
  end

  // Answers
  mly_age_check #(
      .DEPTH(CMD_DEPTH)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rsp_valid  (i_walk_rsp_valid),
      .i_rsp        (i_walk_rsp),
      .i_flush      (state_r == WALK_FLUSH || state_r == WALK_FLUSH_END),
      .i_cached     (rsp_probed && look_cached),
      .i_cached_send(look_send),
      .i_flush_room (flush_room_r),
      .i_now_ts     (now_ts_r),
      .i_now_rtime  (now_rtime_r),
      .i_min_timeout(min_timeout_r),
      .o_cmd_valid  (o_cmd_valid),
      .i_cmd_ready  (i_cmd_ready),
      .o_cmd        (o_cmd),
      .o_free       (check_free),
      .o_idle       (check_idle)
  );

  // End of the flush commands
  mly_age_fence #(
      .MAX_COUNT(FENCE_MAX)
  ) u_fence (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sent      (flush_sent),
      .i_disp_valid(i_fence_disp_valid),
      .i_disp_mark (i_fence_disp_mark),
      .i_disp_cell (i_fence_disp_cell),
      .i_ret_valid (i_fence_ret_valid),
      .i_ret_cell  (i_fence_ret_cell),
      .i_lost      (i_fence_lost),
      .o_clear     (fence_clear),
      .o_pending   (fence_pending)
  );

`ifndef SYNTHESIS
  a_walk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk_bucket
  ));
  a_outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r) <= MAX_WALKS);
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_done |-> outstanding_r != '0);
  a_bucket_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> (o_walk_bucket & ~mask_r) == '0);
  a_flush_walks_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_FLUSH_END |-> !issue_age);
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_age |-> !slot_busy_r[free_slot]);
  a_probed_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_done && rsp_probed |-> slot_busy_r[i_walk_rsp.tag[SLOT_W-1:0]]);
  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_done_valid && !i_host_done_ready |=> o_host_done_valid && $stable(
      o_host_done_tag
  ));
  a_cache_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cache_valid && !i_cache_ready |=> o_cache_valid && $stable(
      o_cache_way
  ) && $stable(
      o_cache_set
  ));
  a_probe_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_age |-> !probe_run_r);
  a_line_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cache_rsp_valid |-> probe_run_r && (decided_r < asked_r));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_host_flush_ready && !o_walk_rsp_ready &&
                   !o_cache_valid);
`endif

endmodule
