// Context manager unit testbench: a behavioural flow table, four engine models and a checker of
// ownership, order and record freshness, with random and directed tests selected by +test=NAME
module tb_ctxm
  import mly_pkg::*;
#(
    // Signature bits per hash half; fewer than 16 makes flows share signatures
    parameter int unsigned SIG_KEEP   = 16,
    // Few write-back credits make bursts of failed writes outrun them
    parameter int unsigned WB_CREDITS = 4,
    // Cache sets, table buckets and flows. The defaults are small, so that buckets fill and lines
    // collide.
    parameter int unsigned SETS       = 2,
    parameter int unsigned BUCKETS    = 4,
    parameter int unsigned MAX_FLOWS  = 32,
    parameter int unsigned CELLS      = 4,
    parameter int unsigned SLOTS      = 16
);

  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic desc_valid;
  logic desc_ready;
  kdesc_t desc;
  logic fq_valid;
  logic fq_ready;
  ftab_req_t fq;
  logic fr_valid;
  logic fr_ready;
  ftab_rsp_t fr;
  logic wq_valid;
  logic wq_ready;
  ftab_req_t wq;
  logic wr_valid;
  logic wr_ready;
  ftab_rsp_t wr;
  logic dr_valid;
  logic dr_ready;
  logic [IFT_W-1:0] dr_slot;
  logic dd_valid;
  logic dd_ready;
  logic [IFT_W-1:0] dd_slot;
  logic dd_lost;
  logic [$clog2(NUM_ENGINES * CELLS):0] ift_used;
  logic [NUM_ENGINES-1:0] disp_valid;
  logic [NUM_ENGINES-1:0] disp_ready;
  dispatch_t [NUM_ENGINES-1:0] disp;
  logic [NUM_ENGINES-1:0] ret_valid;
  logic [NUM_ENGINES-1:0] ret_ready;
  retire_t [NUM_ENGINES-1:0] ret;
  logic free_valid;
  ps_free_t free;
  logic init_done;
  cnt_inc_t cnt_inc;

  mly_ctxm #(
      .CELLS     (CELLS),
      .SLOTS     (SLOTS),
      .SETS      (SETS),
      .SIG_KEEP  (SIG_KEEP),
      .WB_CREDITS(WB_CREDITS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_desc_valid       (desc_valid),
      .o_desc_ready       (desc_ready),
      .i_desc             (desc),
      .o_ftab_req_valid   (fq_valid),
      .i_ftab_req_ready   (fq_ready),
      .o_ftab_req         (fq),
      .i_ftab_rsp_valid   (fr_valid),
      .o_ftab_rsp_ready   (fr_ready),
      .i_ftab_rsp         (fr),
      .o_ftab_wb_valid    (wq_valid),
      .i_ftab_wb_ready    (wq_ready),
      .o_ftab_wb          (wq),
      .i_ftab_wb_rsp_valid(wr_valid),
      .o_ftab_wb_rsp_ready(wr_ready),
      .i_ftab_wb_rsp      (wr),
      .o_disp_valid       (disp_valid),
      .i_disp_ready       (disp_ready),
      .o_disp             (disp),
      .i_ret_valid        (ret_valid),
      .o_ret_ready        (ret_ready),
      .i_ret              (ret),
      .o_ps_free_valid    (free_valid),
      .i_ps_free_ready    (1'b1),
      .o_ps_free          (free),
      .o_drain_valid      (dr_valid),
      .i_drain_ready      (dr_ready),
      .o_drain_slot       (dr_slot),
      .i_drain_done_valid (dd_valid),
      .o_drain_done_ready (dd_ready),
      .i_drain_done_slot  (dd_slot),
      .i_drain_done_lost  (dd_lost),
      .o_init_done        (init_done),
      .o_ift_used         (ift_used),
      .o_cnt_inc          (cnt_inc)
  );

  // Test controls
  string test_name;
  int unsigned seed;
  int unsigned count;
  int unsigned num_flows;
  int unsigned rd_err_pct;
  int unsigned wr_err_pct;
  int unsigned del_err_pct;
  int unsigned del_rd_err_pct;
  int unsigned ins_err_pct;
  int unsigned wr_burst;
  int unsigned wr_burst_left = 0;
  int unsigned cmd_pct;
  int unsigned del_pct;
  int unsigned burst_pct;
  int unsigned stall_pct;
  int unsigned req_stall_pct;
  int unsigned ftab_lat;
  bit same_set;
  bit one_bucket;
  bit no_gaps;
  bit sweep;
  bit couple;
  bit hold_all;
  int unsigned stall_window = 0;
  int unsigned wr_lat = 0;
  int unsigned wb_stall_pct;
  int unsigned drain_lat;
  int unsigned lost_pct;
  int unsigned drain_stall_pct;
  int unsigned ret_lat;
  int unsigned time_shift;

  // Flows
  flow_key_t flow_key[MAX_FLOWS];
  logic [31:0] flow_h1[MAX_FLOWS];
  logic [31:0] flow_h2[MAX_FLOWS];
  int unsigned sent_seq[MAX_FLOWS];
  int unsigned last_applied[MAX_FLOWS];
  bit accounted[MAX_FLOWS][int unsigned];
  int live_engine[MAX_FLOWS];
  int live_cell[MAX_FLOWS];
  int unsigned frame_flow[1024];
  int unsigned frame_seq[1024];
  bit frame_pkt[1024];
  int unsigned next_frame = 0;
  int unsigned applied_total = 0;
  int unsigned untracked_total = 0;
  int unsigned dropped_total = 0;
  int unsigned victims = 0;
  int unsigned replaces = 0;
  int unsigned insert_fails = 0;
  int unsigned wr_errs = 0;
  int unsigned werr_ends = 0;
  int unsigned werr_ends_live = 0;
  int unsigned both_cycles = 0;
  int unsigned drains = 0;
  int unsigned drains_lost = 0;
  int unsigned reloads = 0;
  int unsigned job_takes = 0;
  int unsigned job_stalls = 0;
  int unsigned walk_parks = 0;
  int unsigned orphan_parks = 0;
  int unsigned walk_end_parks = 0;
  int unsigned hold_full = 0;
  int unsigned takes = 0;
  int unsigned evicting_fills = 0;
  int unsigned max_drain_wait = 0;
  int unsigned max_hold_run = 0;
  int unsigned hold_cycles = 0;
  int unsigned input_held = 0;
  int unsigned max_input_held = 0;
  int unsigned fill_waits = 0;
  int unsigned replace_times = 0;
  bit sent_rtime[MAX_FLOWS][int unsigned];
  logic [RTIME_W-1:0] insert_rtime[NUM_ENGINES*CELLS];
  flow_key_t insert_key[NUM_ENGINES*CELLS];
  bit exp_rrec[MAX_FLOWS];
  rsum_t exp_rsum[MAX_FLOWS][2];

  // Out-of-order summary that a packet leaves in both directions of the record
  function automatic rsum_t rsum_of(input int unsigned s);
    rsum_t r;
    r.ooo_active = s[1];
    r.sent_count = 6'(s);
    r.range_count = 4'(s);
    r.hole_end = 32'(s);
    r.blocks = 12'(s);
    r.at_quota = s[2];
    r.gap_pending = s[3];
    r.gap_start = 32'(s * 3);
    return r;
  endfunction

  function automatic int flow_of(input flow_key_t key);
    for (int f = 0; f < MAX_FLOWS; f++) begin
      if (flow_key[f] == key) return f;
    end
    return -1;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // Mark a sequence number as handled and check it was handled once
  task automatic account(input int f, input int unsigned s, input string how);
    if (accounted[f].exists(s)) fail($sformatf("flow %0d seq %0d %s twice", f, s, how));
    accounted[f][s] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Behavioural flow table: requests applied in order, answers after a delay, in order

  typedef struct {
    bit valid;
    flow_key_t key;
    flow_rec_t rec;
    int unsigned seen;
  } way_t_tb;

  way_t_tb table_ways[BUCKETS][TAB_WAYS];
  bit way_bad[BUCKETS][TAB_WAYS];
  logic [GEN_W-1:0] way_gen[BUCKETS][TAB_WAYS];

  // Failed writes not yet ended, and places of flows ended after one
  typedef struct {
    int bucket;
    int way;
    flow_rec_t rec;
  } failed_write_t;

  failed_write_t failed_writes[$];
  bit ended_place[flow_id_t];
  bit delete_failed[flow_id_t];
  int unsigned del_errs = 0;
  int unsigned hits_served = 0;
  int unsigned rd_errs_drawn = 0;
  int unsigned ins_errs = 0;
  int unsigned replace_errs = 0;
  int unsigned seen_clock = 0;
  int unsigned writes_served = 0;
  ftab_rsp_t rsp_q[$];
  longint unsigned rsp_due[$];
  ftab_rsp_t wrsp_q[$];
  longint unsigned wrsp_due[$];

  function automatic int find_way(input int b, input flow_key_t key);
    for (int w = 0; w < TAB_WAYS; w++) begin
      if (table_ways[b][w].valid && !way_bad[b][w] && table_ways[b][w].key == key) return w;
    end
    return -1;
  endfunction

  // With +wr_lat=N a write-back is answered N cycles late, and the answers behind it wait, so
  // failed write-backs come back to back
  task automatic push_rsp(input ftab_rsp_t r);
    if (r.op == FOP_WRITE) begin
      wrsp_q.push_back(r);
      wrsp_due.push_back(cycle + ((wr_lat != 0) ? wr_lat : ftab_lat) + $urandom_range(0, 6));
    end else begin
      rsp_q.push_back(r);
      rsp_due.push_back(cycle + ftab_lat + $urandom_range(0, 6));
    end
  endtask

  task automatic new_record(input int b, input int w, input flow_key_t key);
    table_ways[b][w].valid = 1'b1;
    table_ways[b][w].key = key;
    table_ways[b][w].rec = '0;
    table_ways[b][w].rec.body.valid = 1'b1;
    table_ways[b][w].rec.body.key = key;
    way_gen[b][w] = way_gen[b][w] + 1'b1;
    table_ways[b][w].rec.body.gen = way_gen[b][w];
    table_ways[b][w].seen = seen_clock++;
  endtask

  // An insert carries the record time of one of its flow's descriptors, and a replace the time of
  // the insert whose bucket was full
  task automatic check_rtime(input ftab_req_t q);
    int f;
    f = flow_of(q.key);
    if (q.op == FOP_LOOKUP_INSERT) begin
      if (f >= 0 && !sent_rtime[f].exists(int'(q.rec.body.last_seen)))
        fail($sformatf(
             "insert of flow %0d carries time %0d, which none of its descriptors had",
             f,
             q.rec.body.last_seen
             ));
      insert_rtime[int'(q.tag)] = q.rec.body.last_seen;
      insert_key[int'(q.tag)]   = q.key;
    end
    if (q.op == FOP_REPLACE) begin
      replace_times++;
      if (insert_key[int'(q.tag)] != q.key)
        fail($sformatf("replace of entry %0d names another flow than its insert", q.tag));
      else if (q.rec.body.last_seen != insert_rtime[int'(q.tag)])
        fail($sformatf(
             "replace of flow %0d carries time %0d, its insert %0d",
             f,
             q.rec.body.last_seen,
             insert_rtime[int'(q.tag)]
             ));
    end
  endtask

  task automatic ftab_serve(input ftab_req_t q);
    ftab_rsp_t r;
    int b;
    int w;
    r = '0;
    r.op = q.op;
    r.tag = q.tag;
    b = int'(q.bucket);
    r.bucket = q.bucket;
    check_rtime(q);
    case (q.op)
      FOP_LOOKUP, FOP_LOOKUP_INSERT: begin
        w = find_way(b, q.key);
        if (w >= 0) begin
          // An error run that drew no read error in its first 40 hits gets one, so that every
          // seed reaches the dropped-descriptor path
          r.status = (($urandom_range(0, 99) < rd_err_pct) ||
                      (rd_err_pct != 0 && rd_errs_drawn == 0 && hits_served == 40)) ? FST_RD_ERR :
              FST_HIT;
          hits_served++;
          if (r.status == FST_RD_ERR) rd_errs_drawn++;
          r.way = way_t'(w);
          r.rec = table_ways[b][w].rec;
          table_ways[b][w].seen = seen_clock++;
        end else if (q.op == FOP_LOOKUP) begin
          r.status = FST_MISS;
        end else begin
          w = -1;
          for (int k = 0; k < TAB_WAYS; k++) begin
            if (w < 0 && !table_ways[b][k].valid && !way_bad[b][k]) w = k;
          end
          if (w >= 0) begin
            new_record(b, w, q.key);
            r.status = FST_INSERTED;
            r.way = way_t'(w);
            r.rec = table_ways[b][w].rec;
            // A failed insert write is answered after the insert, and its place stays bad until
            // a write-back of the new flow succeeds
            if ($urandom_range(0, 99) < ins_err_pct) begin
              push_rsp(r);
              r.status = FST_WR_ERR;
              way_bad[b][w] = 1'b1;
              ins_errs++;
            end
          end else begin
            int order[TAB_WAYS];
            r.status = FST_FULL;
            for (int k = 0; k < TAB_WAYS; k++) r.way_valid[k] = !way_bad[b][k];
            for (int k = 0; k < TAB_WAYS; k++) order[k] = k;
            order.sort() with (table_ways[b][item].seen);
            for (int k = 0; k < TAB_WAYS; k++) r.victim_order[k] = way_t'(order[k]);
          end
        end
      end
      FOP_WRITE: begin
        w = int'(q.way);
        if (!table_ways[b][w].valid || table_ways[b][w].key != q.rec.body.key)
          fail("write-back to a way that holds another flow");
        r.way = q.way;
        r.rec = q.rec;
        writes_served++;
        // A burst run starts its first burst at the tenth write whatever the draws say
        if (($urandom_range(
                0, 99
            ) < wr_err_pct) || (wr_burst_left != 0) ||
                (wr_burst != 0 && wr_errs == 0 && writes_served == 10)) begin
          failed_write_t failed;
          // A burst fails the writes that follow the first one
          wr_burst_left = (wr_burst_left != 0) ? wr_burst_left - 1 : wr_burst;
          r.status = FST_WR_ERR;
          way_bad[b][w] = 1'b1;
          wr_errs++;
          failed.bucket = b;
          failed.way = w;
          failed.rec = q.rec;
          failed_writes.push_back(failed);
        end else begin
          r.status = FST_DONE;
          table_ways[b][w].rec = q.rec;
          way_bad[b][w] = 1'b0;
        end
      end
      FOP_DELETE: begin
        w = int'(q.way);
        r.way = q.way;
        r.rec = q.rec;
        if ($urandom_range(0, 99) < del_rd_err_pct) begin
          // A delete that cannot read its place leaves it marked bad, reading as empty
          flow_id_t place;
          place.bucket = bucket_t'(b);
          place.way = way_t'(w);
          place.gen = table_ways[b][w].rec.body.gen;
          delete_failed[place] = 1'b1;
          r.status = FST_RD_ERR;
          way_bad[b][w] = 1'b1;
          del_errs++;
        end else if ($urandom_range(0, 99) < del_err_pct) begin
          // The place stays marked bad and reads as empty
          flow_id_t place;
          place.bucket = bucket_t'(b);
          place.way = way_t'(w);
          place.gen = table_ways[b][w].rec.body.gen;
          delete_failed[place] = 1'b1;
          r.status = FST_WR_ERR;
          way_bad[b][w] = 1'b1;
          del_errs++;
        end else begin
          table_ways[b][w].valid = 1'b0;
          way_bad[b][w] = 1'b0;
          r.status = FST_DONE;
        end
      end
      FOP_REPLACE: begin
        w = int'(q.way);
        if (way_bad[b][w]) begin
          // A way whose last write failed is never replaced; the bucket is offered again
          int order[TAB_WAYS];
          r.status = FST_FULL;
          for (int k = 0; k < TAB_WAYS; k++) r.way_valid[k] = !way_bad[b][k];
          for (int k = 0; k < TAB_WAYS; k++) order[k] = k;
          order.sort() with (table_ways[b][item].seen);
          for (int k = 0; k < TAB_WAYS; k++) r.victim_order[k] = way_t'(order[k]);
          push_rsp(r);
          return;
        end
        r.way = q.way;
        if (table_ways[b][w].valid) begin
          r.status = FST_DONE;
          r.rec = table_ways[b][w].rec;
          push_rsp(r);
          replaces++;
        end
        new_record(b, w, q.key);
        r.status = FST_INSERTED;
        r.rec = table_ways[b][w].rec;
        // A failed replace write answers in place of the insert
        if ($urandom_range(0, 99) < ins_err_pct) begin
          r.status = FST_WR_ERR;
          way_bad[b][w] = 1'b1;
          replace_errs++;
        end
      end
      default: fail("unexpected table operation");
    endcase
    push_rsp(r);
  endtask

  // Random back-pressure, changed away from the sampling edge
  logic [NUM_ENGINES:0] stall_r;
  logic wb_stall_r;
  always @(negedge clk) begin
    for (int i = 0; i < NUM_ENGINES; i++) stall_r[i] <= ($urandom_range(0, 99) < stall_pct);
    stall_r[NUM_ENGINES] <= ($urandom_range(0, 99) < req_stall_pct);
    wb_stall_r <= ($urandom_range(0, 99) < wb_stall_pct);
  end

  // With +couple a request waits while an answer for its bucket is not yet taken, and holds every
  // request behind it, as in mly_ftab
  logic bucket_wait_r;
  always @(negedge clk) begin
    bucket_wait_r <= 1'b0;
    if (couple && fq_valid) begin
      foreach (rsp_q[i]) begin
        if (rsp_q[i].bucket == fq.bucket) bucket_wait_r <= 1'b1;
      end
      foreach (wrsp_q[i]) begin
        if (wrsp_q[i].bucket == fq.bucket) bucket_wait_r <= 1'b1;
      end
    end
  end

  // With +hold_all the table takes no request while one of its answers waits, which a table whose
  // answer queue is full may do
  // With +stall_window=N the table takes no request for N cycles out of every 2N, so requests pile
  // up in front of it while answers keep coming
  bit window_stall;
  always @(negedge clk) window_stall <= (stall_window != 0) && ((cycle / stall_window) % 2 == 1);

  assign fq_ready = rst_n && !stall_r[NUM_ENGINES] && !bucket_wait_r && !window_stall
      && !(hold_all && ((fr_valid && !fr_ready) || (wr_valid && !wr_ready)));
  // Write-backs are taken whatever the request channel does
  assign wq_ready = rst_n && !wb_stall_r && !window_stall;

  always @(posedge clk) begin
    // A write-back taken in the same cycle as a request is the earlier of the two
    if (rst_n && wq_valid && wq_ready) begin
      if (wq.op != FOP_WRITE) fail("a request other than a write on the write-back channel");
      if (trace)
        $display(
            "[%0d] ftab wb b%0d w%0d recflow %0d last %0d",
            cycle,
            wq.bucket,
            wq.way,
            flow_of(
                wq.rec.body.key
            ),
            wq.rec.body.dirs[0].pkts
        );
      ftab_serve(wq);
    end
    if (rst_n && fq_valid && fq_ready && wq_valid && wq_ready) both_cycles++;
    // A read of a record is never offered while a write-back of that record waits
    if (rst_n && fq_valid && wq_valid && !wq_ready && (fq.bucket == wq.bucket)
        && ((fq.key == wq.rec.body.key) || ((fq.op == FOP_REPLACE || fq.op == FOP_DELETE)
        && fq.way == wq.way)))
      fail($sformatf(
           "%s of b%0d offered while a write-back of its record waits", fq.op.name(), fq.bucket));
    if (rst_n && fq_valid && fq_ready) begin
      if (fq.op == FOP_WRITE) fail("a write on the request channel");
      if (trace)
        $display(
            "[%0d] ftab %s tag %0d b%0d w%0d flow %0d recflow %0d last %0d",
            cycle,
            fq.op.name(),
            fq.tag,
            fq.bucket,
            fq.way,
            flow_of(
                fq.key
            ),
            flow_of(
                fq.rec.body.key
            ),
            fq.rec.body.dirs[0].pkts
        );
      ftab_serve(fq);
    end
    if (rst_n && trace && fr_valid && fr_ready)
      $display(
          "[%0d] rsp %s tag %0d w%0d recflow %0d last %0d",
          cycle,
          fr.status.name(),
          fr.tag,
          fr.way,
          flow_of(
              fr.rec.body.key
          ),
          fr.rec.body.dirs[0].pkts
      );
    if (rst_n && fr_valid && fr_ready) begin
      void'(rsp_q.pop_front());
      void'(rsp_due.pop_front());
    end
    if (rst_n && wr_valid && wr_ready) begin
      void'(wrsp_q.pop_front());
      void'(wrsp_due.pop_front());
    end
  end

  // Outputs of the models change at the falling edge, after the queues moved
  always @(negedge clk) begin
    fr_valid <= rst_n && rsp_q.size() != 0 && rsp_due[0] <= cycle;
    fr <= rsp_q.size() != 0 ? rsp_q[0] : '0;
    wr_valid <= rst_n && wrsp_q.size() != 0 && wrsp_due[0] <= cycle;
    wr <= wrsp_q.size() != 0 ? wrsp_q[0] : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Engine models: apply in dispatch order, retire after a random delay in the same order

  typedef struct {
    bit valid;
    int flow;
    flow_rec_t rec;
    int refs;
    bit ended;
    // Replaced flows ending in the cell of the entry that replaced them
    int victim_refs;
  } cell_t;

  cell_t cells[NUM_ENGINES][CELLS];
  retire_t ret_q[NUM_ENGINES][$];
  bit ret_victim[NUM_ENGINES][$];
  longint unsigned ret_due[NUM_ENGINES][$];

  bit trace;

  // A flow ended after a failed write is ended from exactly the record that write carried, and
  // names the place it gives up
  task automatic werr_end(input int f, input dispatch_t d);
    int found;
    werr_ends++;
    found = -1;
    foreach (failed_writes[i]) begin
      if (found < 0 && failed_writes[i].bucket == int'(d.flow_id.bucket)
          && failed_writes[i].way == int'(d.flow_id.way) && failed_writes[i].rec == d.rec)
        found = i;
    end
    if (found < 0) begin
      fail($sformatf(
           "flow %0d ended for a write error that its place b%0d w%0d never had",
           f,
           d.flow_id.bucket,
           d.flow_id.way
           ));
    end else begin
      failed_writes.delete(found);
    end
    if (d.flow_id.gen != d.rec.body.gen)
      fail($sformatf(
           "flow %0d ended after a write error with generation %0d, record has %0d",
           f,
           d.flow_id.gen,
           d.rec.body.gen
           ));
    ended_place[d.flow_id] = 1'b1;
    // The place read as empty after the error, so a new flow of the key may be live already
    if (f >= 0 && live_engine[f] >= 0) werr_ends_live++;
  endtask

  task automatic engine_apply(input int e, input dispatch_t d);
    retire_t r;
    int f;
    int c;
    if (trace)
      $display(
          "[%0d] disp e%0d c%0d %s flow %0d kind %0d seq %0d",
          cycle,
          e,
          d.ecell,
          d.load.name(),
          flow_of(
              d.desc.key
          ),
          d.desc.kind,
          d.desc.pkt.seq
      );
    r = '0;
    c = int'(d.ecell);
    r.ecell = d.ecell;
    r.free_frame = (d.desc.kind != KIND_CMD);
    r.store_cell = d.desc.pkt.store_cell;
    f = flow_of(d.desc.key);
    if (d.desc.kind == KIND_CMD && d.desc.cmd.op == CMD_VICTIM) begin
      victims++;
      if (d.load != LOAD_RECORD) fail($sformatf("victim flow %0d dispatched untracked", f));
      if (f >= 0 && live_engine[f] >= 0) fail($sformatf("victim flow %0d is live", f));
      if (f >= 0 && d.rec.body.dirs[0].pkts != last_applied[f])
        fail($sformatf("victim flow %0d ended from a stale record", f));
      foreach (failed_writes[i]) begin
        if (failed_writes[i].rec == d.rec)
          fail($sformatf("flow %0d ended after a write error as a replacement victim", f));
      end
      if (cells[e][c].valid && cells[e][c].refs != 0)
        fail($sformatf("victim flow %0d ended in busy cell %0d of engine %0d", f, c, e));
      if (drain_out[e*CELLS+c])
        fail($sformatf("engine %0d cell %0d used before its drain was answered", e, c));
      cells[e][c].victim_refs++;
      r.rec = d.rec;
      r.rec.body.valid = 1'b0;
      r.end_flow = 1'b1;
      r.free_frame = 1'b0;
      ret_q[e].push_back(r);
      ret_victim[e].push_back(1'b1);
      ret_due[e].push_back(cycle + $urandom_range(1, ret_lat));
      return;
    end
    if (d.load == LOAD_UNTRACKED) begin
      r.untracked = 1'b1;
      if (d.desc.kind == KIND_CMD && d.desc.cmd.op == CMD_WERR_END) werr_end(f, d);
    end else begin
      if (f < 0) fail("dispatch of an unknown key");
      if (d.load == LOAD_JOIN) begin
        if (cells[e][c].refs == 0) live_engine[f] = e;
        if (!cells[e][c].valid || cells[e][c].flow != f)
          fail($sformatf(
               "join of flow %0d into engine %0d cell %0d that holds no such flow", f, e, c));
      end else begin
        if (cells[e][c].valid && cells[e][c].refs != 0)
          fail($sformatf("load into busy cell %0d of engine %0d", c, e));
        if (live_engine[f] >= 0)
          fail($sformatf(
               "flow %0d loaded into engine %0d while live in engine %0d", f, e, live_engine[f]));
        cells[e][c].valid = 1'b1;
        cells[e][c].flow = f;
        cells[e][c].refs = 0;
        cells[e][c].ended = 1'b0;
        cells[e][c].rec = d.rec;
        live_engine[f] = e;
        live_cell[f] = c;
        if (d.load == LOAD_RECORD && ended_place.exists(d.flow_id))
          fail($sformatf("flow %0d loaded the record of a flow ended after a write error", f));
        if (d.load == LOAD_RECORD && d.rec.body.dirs[0].pkts != last_applied[f])
          fail($sformatf(
               "flow %0d loaded a stale record (%0d, latest %0d)",
               f,
               d.rec.body.dirs[0].pkts,
               last_applied[f]
               ));
        if (d.load == LOAD_RECORD && d.rec.body.rrec_valid != exp_rrec[f])
          fail($sformatf(
               "flow %0d loaded with rrec_valid %0d, expected %0d",
               f,
               d.rec.body.rrec_valid,
               exp_rrec[f]
               ));
        if (d.load == LOAD_RECORD && (d.rec.body.dirs[0].rsum != exp_rsum[f][0]
            || d.rec.body.dirs[1].rsum != exp_rsum[f][1]))
          fail($sformatf("flow %0d loaded with a stale out-of-order summary", f));
        if (d.load == LOAD_NEW) begin
          cells[e][c].rec.body.dirs[0].pkts = last_applied[f];
          exp_rrec[f] = 1'b0;
          exp_rsum[f][0] = '0;
          exp_rsum[f][1] = '0;
          exp_rsum[f][0] = '0;
          exp_rsum[f][1] = '0;
        end
      end
      if (drain_out[e*CELLS+c])
        fail($sformatf("engine %0d cell %0d used before its drain was answered", e, c));
      cells[e][c].refs++;

      // Apply
      if (d.desc.kind == KIND_PKT) begin
        int unsigned s;
        s = d.desc.pkt.seq;
        if (cells[e][c].ended) cells[e][c].ended = 1'b0;
        if (cells[e][c].rec.body.dirs[0].pkts != last_applied[f])
          fail($sformatf("flow %0d applied on a stale copy", f));
        for (int unsigned k = last_applied[f] + 1; k < s; k++) begin
          if (!accounted[f].exists(k))
            fail($sformatf("flow %0d seq %0d applied before seq %0d", f, s, k));
        end
        if (s <= last_applied[f]) fail($sformatf("flow %0d seq %0d applied out of order", f, s));
        account(f, s, "applied");
        last_applied[f] = s;
        cells[e][c].rec.body.dirs[0].pkts = s;
        // Odd packets leave the flow pointing at a reassembly record
        cells[e][c].rec.body.rrec_valid = s[0];
        cells[e][c].rec.body.rrec_block = BLOCK_W'(s);
        exp_rrec[f] = s[0];
        cells[e][c].rec.body.dirs[0].rsum = rsum_of(s);
        cells[e][c].rec.body.dirs[1].rsum = rsum_of(s + 1);
        exp_rsum[f][0] = rsum_of(s);
        exp_rsum[f][1] = rsum_of(s + 1);
        applied_total++;
      end else if (d.desc.cmd.op == CMD_DELETE) begin
        cells[e][c].ended = 1'b1;
      end
      r.rec = cells[e][c].rec;
      r.end_flow = cells[e][c].ended;
    end
    ret_q[e].push_back(r);
    ret_victim[e].push_back(1'b0);
    ret_due[e].push_back(cycle + $urandom_range(1, ret_lat));
  endtask

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign disp_ready[e] = rst_n && !stall_r[e];
    always @(posedge clk) begin
      if (rst_n && disp_valid[e] && disp_ready[e]) engine_apply(e, disp[e]);
      if (rst_n && ret_valid[e] && ret_ready[e]) begin
        retire_t r;
        bit victim_ret;
        r = ret_q[e].pop_front();
        victim_ret = ret_victim[e].pop_front();
        void'(ret_due[e].pop_front());
        if (trace)
          $display(
              "[%0d] ret e%0d c%0d untracked %0d end %0d",
              cycle,
              e,
              r.ecell,
              r.untracked,
              r.end_flow
          );
        if (victim_ret) begin
          cells[e][int'(r.ecell)].victim_refs--;
        end else if (!r.untracked) begin
          int c;
          c = int'(r.ecell);
          // The cell keeps its record, because a join may still be on its way to it
          cells[e][c].refs--;
          if (cells[e][c].refs == 0) live_engine[cells[e][c].flow] = -1;
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      ret_valid[e] <= rst_n && ret_q[e].size() != 0 && ret_due[e][0] <= cycle;
      ret[e] <= ret_q[e].size() != 0 ? ret_q[e][0] : '0;
    end
  end

  // Untracked and dropped descriptors, seen where the context manager decides them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (u_dut.u_ret.disp_push[e] && u_dut.u_ret.disp_in[e].load == LOAD_UNTRACKED
            && u_dut.u_ret.disp_in[e].desc.kind == KIND_PKT) begin
          int f;
          f = flow_of(u_dut.u_ret.disp_in[e].desc.key);
          account(f, u_dut.u_ret.disp_in[e].desc.pkt.seq, "untracked");
          untracked_total++;
        end
      end
      if (u_dut.parked_drop && frame_pkt[u_dut.rel_free]) begin
        account(int'(frame_flow[u_dut.rel_free]), frame_seq[u_dut.rel_free], "dropped");
        dropped_total++;
      end
      if (cnt_inc[CNT_TAB_INSERT_FAIL]) insert_fails++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Out-of-order path model: takes drains, answers each after a random delay in any order, and
  // reports some reassembly records as lost

  bit drain_out[NUM_ENGINES*CELLS];
  int drain_flow[NUM_ENGINES*CELLS];
  int unsigned dans_slot[$];
  bit dans_lost[$];
  longint unsigned dans_due[$];
  int dans_pick;
  logic drain_stall_r;

  always @(negedge clk) drain_stall_r <= ($urandom_range(0, 99) < drain_stall_pct);
  assign dr_ready = rst_n && !drain_stall_r;

  always @(posedge clk) begin
    if (rst_n && dr_valid && dr_ready) begin
      int unsigned slot;
      int e;
      int c;
      slot = int'(dr_slot);
      e = slot / CELLS;
      c = slot % CELLS;
      if (slot >= NUM_ENGINES * CELLS) fail($sformatf("drain of slot %0d out of range", slot));
      else begin
        if (drain_out[slot]) fail($sformatf("slot %0d drained again before its answer", slot));
        if (!cells[e][c].valid || cells[e][c].refs != 0)
          fail($sformatf("slot %0d drained with %0d references", slot, cells[e][c].refs));
        drain_out[slot]  = 1'b1;
        drain_flow[slot] = cells[e][c].flow;
        drains++;
        dans_slot.push_back(slot);
        dans_lost.push_back($urandom_range(0, 99) < lost_pct);
        dans_due.push_back(cycle + $urandom_range(0, drain_lat));
      end
    end
    if (rst_n && dd_valid && dd_ready) begin
      int unsigned slot;
      slot = dans_slot[dans_pick];
      drain_out[slot] = 1'b0;
      if (dans_lost[dans_pick]) begin
        exp_rrec[drain_flow[slot]] = 1'b0;
        // Nothing stays buffered: the summary keeps only the pending gap of a full queue
        for (int d = 0; d < 2; d++) begin
          exp_rsum[drain_flow[slot]][d].ooo_active = 1'b0;
          exp_rsum[drain_flow[slot]][d].sent_count = '0;
          exp_rsum[drain_flow[slot]][d].range_count = '0;
          exp_rsum[drain_flow[slot]][d].hole_end = '0;
          exp_rsum[drain_flow[slot]][d].blocks = '0;
          exp_rsum[drain_flow[slot]][d].at_quota = 1'b0;
        end
        drains_lost++;
      end
      dans_slot.delete(dans_pick);
      dans_lost.delete(dans_pick);
      dans_due.delete(dans_pick);
    end
    if (rst_n && u_dut.d1_job_push) reloads++;
  end

  // One answer that is due, picked at random, held until it is taken
  always @(negedge clk) begin
    if (!(dd_valid && !dd_ready)) begin
      int due[$];
      due = {};
      foreach (dans_due[i]) if (dans_due[i] <= cycle) due.push_back(i);
      dd_valid <= rst_n && due.size() != 0;
      if (due.size() != 0) begin
        dans_pick = due[$urandom_range(0, due.size()-1)];
        dd_slot <= IFT_W'(dans_slot[dans_pick]);
        dd_lost <= dans_lost[dans_pick];
      end
    end
  end

  // Cache takes and evicting fills, the longest wait of a drain in its last stage, the longest run
  // of cycles in which a waiting drain holds every descriptor back, and the longest input hold.
  // A drain into the cache waits only for lookups of its set in stages 1 to 4, for a take or fill
  // of its set a cycle before, or for room for the record it evicts.
  int unsigned drain_wait = 0;
  int unsigned hold_run = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.take_valid) takes++;
      if (u_dut.u_cache.fill_evicts) evicting_fills++;
      drain_wait = (u_dut.u_drain.d1_r && !u_dut.u_drain.d1_done) ? drain_wait + 1 : 0;
      if (drain_wait > max_drain_wait) max_drain_wait = drain_wait;
      hold_run = u_dut.hold_adm ? hold_run + 1 : 0;
      if (hold_run > max_hold_run) max_hold_run = hold_run;
      if (hold_run != 0) hold_cycles++;
      input_held = (desc_valid && !desc_ready) ? input_held + 1 : 0;
      if (input_held > max_input_held) max_input_held = input_held;
      if (u_dut.u_drain.d1_r && !u_dut.u_drain.d1_done && !u_dut.u_drain.d1_rec.end_flow
          && !u_dut.u_drain.i_parked && !u_dut.u_drain.set_busy && !u_dut.fill_hold
          && (u_dut.evict_room || !u_dut.fill_set_full)) begin
        if (fill_waits == 0) fail("a drain into the cache waits with its set free");
        fill_waits++;
      end
    end
  end

  // Releaser: jobs taken, and cycles where a job of one waiting descriptor waits for the releaser
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rel.i_job_valid && u_dut.u_rel.o_job_ready) job_takes++;
      if (u_dut.u_rel.i_job_valid && !u_dut.u_rel.o_job_ready && u_dut.u_rel.job_r
          && !u_dut.u_rel.victim && (u_dut.u_rel.i_ift_count == 1) && !u_dut.u_rel.i_park_same)
        job_stalls++;
      if (u_dut.u_rel.o_job_active && u_dut.u_rel.i_park_same) walk_parks++;
      if (u_dut.u_lk.orphan) orphan_parks++;
      if (u_dut.u_lk.continued) walk_end_parks++;
      if (u_dut.u_lk.u_full.i_p4_valid && (u_dut.u_lk.u_full.i_lop == mly_ctxm_pkg::LOP_FULL)
          && u_dut.u_lk.u_full.i_hold_valid
          && (u_dut.u_lk.u_full.i_hold_bucket == u_dut.u_lk.u_full.i_bucket))
        hold_full++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  task automatic make_desc(input int f, input bit is_cmd, input cmd_op_e op);
    desc = '0;
    desc.key = flow_key[f];
    desc.pkt.ts = TS_W'(cycle);
    desc.cmd.ts = TS_W'(cycle);
    sent_rtime[f][int'(RTIME_W'(cycle>>time_shift))] = 1'b1;
    desc.h1 = flow_h1[f];
    desc.h2 = flow_h2[f];
    desc.may_insert = 1'b1;
    if (is_cmd) begin
      desc.kind = KIND_CMD;
      desc.cmd.op = op;
      desc.cmd.key = flow_key[f];
      desc.may_insert = 1'b0;
      desc.pkt.store_cell = PS_CELL_W'(1023);
    end else begin
      desc.kind = KIND_PKT;
      sent_seq[f]++;
      desc.pkt.seq = sent_seq[f];
      desc.pkt.store_cell = PS_CELL_W'(next_frame);
      frame_flow[next_frame] = f;
      frame_seq[next_frame] = sent_seq[f];
      frame_pkt[next_frame] = 1'b1;
      next_frame = (next_frame + 1) % 1023;
    end
  endtask

  task automatic send(input int f, input bit is_cmd, input cmd_op_e op);
    make_desc(f, is_cmd, op);
    desc_valid = 1'b1;
    do @(posedge clk); while (!desc_ready);
    #0.1;
    desc_valid = 1'b0;
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet++;
      if (fq_valid || rsp_q.size() != 0 || |disp_valid) quiet = 0;
      if (wq_valid || wrsp_q.size() != 0 || dr_valid || dans_slot.size() != 0) quiet = 0;
      for (int e = 0; e < NUM_ENGINES; e++) if (ret_q[e].size() != 0) quiet = 0;
    end
  endtask

  // Random traffic over few flows, with bursts of one flow so joins, drains and evictions meet
  task automatic run_random();
    int f;
    f = 0;
    for (int unsigned n = 0; n < count; n++) begin
      // With sweep, flows in turn, more than the cache holds, so nearly every packet misses
      if ($urandom_range(0, 99) >= burst_pct) begin
        f = sweep ? (f + 1) % num_flows : $urandom_range(0, num_flows - 1);
      end
      if ($urandom_range(0, 99) < cmd_pct) begin
        send(f, 1'b1, ($urandom_range(0, 99) < del_pct) ? CMD_DELETE : CMD_AGE);
      end else begin
        send(f, 1'b0, CMD_NONE);
      end
      if (!no_gaps && $urandom_range(0, 3) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
    end
  endtask

  // Every flow once more, so each flow's latest record is loaded and checked
  task automatic touch_all();
    for (int f = 0; f < num_flows; f++) send(f, 1'b0, CMD_NONE);
  endtask

  task automatic check_all_accounted();
    for (int f = 0; f < num_flows; f++) begin
      for (int unsigned s = 1; s <= sent_seq[f]; s++) begin
        if (!accounted[f].exists(s)) fail($sformatf("flow %0d seq %0d never handled", f, s));
      end
      if (live_engine[f] >= 0) fail($sformatf("flow %0d still live after the drain", f));
    end
    if (!u_dut.u_lk.u_tm.o_init_done || u_dut.u_lk.tm_free != SLOTS)
      fail("transaction memory not empty");
    // The place of a flow ended after a write error was deleted, which clears its bad mark
    for (int b = 0; b < BUCKETS; b++) begin
      for (int w = 0; w < TAB_WAYS; w++) begin
        flow_id_t place;
        place.bucket = bucket_t'(b);
        place.way = way_t'(w);
        place.gen = table_ways[b][w].rec.body.gen;
        if (table_ways[b][w].valid && way_bad[b][w] && ended_place.exists(
                place
            ) && !delete_failed.exists(
                place
            ))
          fail($sformatf("bucket %0d way %0d still marked bad after its flow ended", b, w));
      end
    end
    if (u_dut.u_lk.total_free != NUM_ENGINES * CELLS) fail("in-flight entries not all free");
    if (ift_used != 0) fail($sformatf("IFT_USED reads %0d with nothing in flight", ift_used));
    foreach (drain_out[i]) if (drain_out[i]) fail($sformatf("slot %0d drain never answered", i));
  endtask

  longint unsigned start_cycle;

  initial begin
    int unsigned bucket_of[MAX_FLOWS];
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 3000;
    trace = $test$plusargs("trace");
    couple = $test$plusargs("couple");
    hold_all = $test$plusargs("hold_all");
    void'($urandom(seed));
    num_flows = 14;
    rd_err_pct = 0;
    wr_err_pct = 0;
    cmd_pct = 5;
    del_pct = 20;
    burst_pct = 40;
    stall_pct = 10;
    ftab_lat = 4;
    same_set = 1'b0;
    one_bucket = 1'b0;
    no_gaps = 1'b0;
    sweep = 1'b0;
    drain_lat = 6;
    lost_pct = 0;
    ret_lat = 12;
    time_shift = 2;
    case (test_name)
      "random": ;
      "errors": begin
        rd_err_pct = 5;
        wr_err_pct = 10;
      end
      "burst": begin
        burst_pct = 85;
        stall_pct = 0;
        ftab_lat  = 20;
      end
      "full_bucket": begin
        num_flows = 12;
        cmd_pct   = 0;
        burst_pct = 0;
      end
      // Full buckets and a coarser record time, with commands among the packets
      "replace_time": begin
        num_flows  = 12;
        burst_pct  = 0;
        time_shift = 4;
      end
      // Most lookups hit full cache sets while drains fill and evict
      "fill_share": begin
        if (!$value$plusargs("flows=%d", num_flows)) num_flows = 10;
        burst_pct = 0;
        stall_pct = 0;
        cmd_pct   = 0;
        no_gaps   = 1'b1;
        ftab_lat  = 2;
        drain_lat = 0;
        ret_lat   = 2;
      end
      "few": begin
        num_flows = 3;
        burst_pct = 60;
      end
      // Back-to-back descriptors of one flow on miss, on hit and during drains
      "interlock": begin
        num_flows = 2;
        burst_pct = 95;
        stall_pct = 0;
        cmd_pct   = 0;
        ftab_lat  = 30;
      end
      // Parked lists released while the same flow keeps arriving and engines stall
      "release_join": begin
        num_flows = 3;
        burst_pct = 90;
        stall_pct = 50;
        ftab_lat  = 40;
      end
      // Evictions whose write waits for the table queue while the victim flow comes back
      "victim_hold": begin
        num_flows = 12;
        same_set  = 1'b1;
        burst_pct = 0;
        stall_pct = 70;
        cmd_pct   = 0;
      end
      // Full-bucket answers decided while the hold register holds a flow of their bucket, because
      // write-backs are answered late and their credits run out
      "hold_replace": begin
        num_flows = 12;
        same_set  = 1'b1;
        burst_pct = 0;
        stall_pct = 70;
        cmd_pct   = 0;
        wr_lat    = 400;
      end
      // Back-to-back descriptors with no stalls, to measure the sustained rate
      "rate": begin
        if (!$value$plusargs("flows=%d", num_flows)) num_flows = 8;
        burst_pct = 0;
        stall_pct = 0;
        cmd_pct   = 0;
        no_gaps   = 1'b1;
      end
      // Write-backs fail in bursts longer than the queue of failed writes, while the table holds
      // its requests behind answers not taken
      "werr_burst": begin
        num_flows = 12;
        burst_pct = 0;
        cmd_pct = 0;
        wr_err_pct = 5;
        wr_burst = 8;
        couple = 1'b1;
        hold_all = 1'b1;
        stall_pct = 30;
      end
      // Every slot parked behind inserts into a full bucket
      "full_table": begin
        num_flows = 9;
        one_bucket = 1'b1;
        burst_pct = 70;
        cmd_pct = 0;
        ftab_lat = 60;
      end
      // Many flows of one full bucket miss together while the table holds its requests behind an
      // answer that is not taken, so full-bucket answers arrive back to back
      "full_burst": begin
        num_flows = 14;
        one_bucket = 1'b1;
        burst_pct = 0;
        cmd_pct = 0;
        ftab_lat = 30;
        stall_pct = 0;
        couple = 1'b1;
      end
      // Evictions at every fill, so write-backs and lookups meet in one cycle
      "wb_pair": begin
        num_flows = 32;
        sweep     = 1'b1;
        burst_pct = 0;
        stall_pct = 0;
        cmd_pct   = 0;
        no_gaps   = 1'b1;
      end
      // Misses back to back, each job with one descriptor, and bursts that park onto walked entries
      "rel_rate": begin
        num_flows = 32;
        sweep     = 1'b1;
        burst_pct = 60;
        stall_pct = 0;
        cmd_pct   = 0;
        ftab_lat  = 2;
      end
      // Engines that stall hold the releaser's dispatch stage, so packets park behind the
      // descriptor it holds after its walk has ended
      // The window lasts a cycle or two, so the run is long enough to reach it on any seed
      "rel_orphan": begin
        num_flows = 32;
        sweep     = 1'b1;
        burst_pct = 60;
        stall_pct = 50;
        cmd_pct   = 0;
        ftab_lat  = 2;
        if (!$value$plusargs("count=%d", count)) count = 20000;
      end
      // Drain answers a long time late, some with the reassembly record lost
      "drain_late": begin
        burst_pct = 50;
        drain_lat = 300;
        lost_pct  = 30;
      end
      // Packets of a flow that keep arriving while its entry waits for the drain answer
      "drain_park": begin
        num_flows = 4;
        burst_pct = 90;
        drain_lat = 60;
        lost_pct  = 20;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    void'($value$plusargs("cmd=%d", cmd_pct));
    void'($value$plusargs("lat=%d", ftab_lat));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("stall_window=%d", stall_window));
    void'($value$plusargs("wr_lat=%d", wr_lat));
    req_stall_pct = (test_name == "full_burst") ? 70 : stall_pct;
    void'($value$plusargs("req_stall=%d", req_stall_pct));
    wb_stall_pct = req_stall_pct;
    void'($value$plusargs("wb_stall=%d", wb_stall_pct));
    drain_stall_pct = stall_pct;
    void'($value$plusargs("drain_stall=%d", drain_stall_pct));
    void'($value$plusargs("drain_lat=%d", drain_lat));
    void'($value$plusargs("ret_lat=%d", ret_lat));
    void'($value$plusargs("lost=%d", lost_pct));
    void'($value$plusargs("rd_err=%d", rd_err_pct));
    void'($value$plusargs("wr_err=%d", wr_err_pct));
    if (test_name != "werr_burst") wr_burst = 0;
    void'($value$plusargs("wr_burst=%d", wr_burst));
    del_err_pct = 0;
    void'($value$plusargs("del_err=%d", del_err_pct));
    del_rd_err_pct = 0;
    void'($value$plusargs("del_rd_err=%d", del_rd_err_pct));
    ins_err_pct = 0;
    void'($value$plusargs("ins_err=%d", ins_err_pct));

    // Flow keys, spread over the buckets unless the test groups them
    for (int f = 0; f < MAX_FLOWS; f++) begin
      flow_key[f] = '0;
      flow_key[f].addr_lo = 128'(32'h0a000000 + f);
      flow_key[f].addr_hi = 128'(32'h0b000000);
      flow_key[f].port_lo = 16'(1000 + f);
      flow_key[f].port_hi = 16'd80;
      flow_key[f].proto = PROTO_TCP;
      if (test_name == "full_burst") bucket_of[f] = (f < 7) ? 0 : 2;
      else if (one_bucket) bucket_of[f] = (f < 6) ? 0 : 2;
      else if (same_set) bucket_of[f] = 2 * (f % 2);
      // The other flows share cache set 0 with bucket 0, so flows of bucket 0 are evicted and
      // become candidates for a replace
      else if (test_name == "full_bucket" || test_name == "replace_time")
        bucket_of[f] = (f < 7) ? 0 : 2 * (f % 2);
      else bucket_of[f] = f % BUCKETS;
      flow_h1[f] = {16'(16'h1234 + f * 16'h0101), 16'(bucket_of[f])};
      flow_h2[f] = {16'(16'h8765 + f * 16'h0301), 14'd0, 2'(f % 4)};
      sent_seq[f] = 0;
      last_applied[f] = 0;
      exp_rrec[f] = 1'b0;
      live_engine[f] = -1;
      live_cell[f] = -1;
    end
    for (int b = 0; b < BUCKETS; b++)
    for (int w = 0; w < TAB_WAYS; w++) begin
      table_ways[b][w].valid = 1'b0;
      way_bad[b][w] = 1'b0;
      way_gen[b][w] = '0;
    end
    for (int e = 0; e < NUM_ENGINES; e++) for (int c = 0; c < CELLS; c++) cells[e][c].valid = 1'b0;

    cfg = '0;
    cfg.dp_enable = 1'b1;
    cfg.table_log2 = 5'($clog2(BUCKETS));
    void'($value$plusargs("time_shift=%d", time_shift));
    cfg.time_shift = 6'(time_shift);
    desc_valid = 1'b0;
    desc = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    #0.1;

    start_cycle = cycle;
    run_random();
    $display("%0d descriptors accepted in %0d cycles", count, cycle - start_cycle);
    // Joins of live flows must go at one descriptor per cycle
    if (test_name == "rate" && num_flows <= 2 && (cycle - start_cycle) > count + count / 100)
      fail("joins did not run at one descriptor per cycle");
    wait_quiet();
    touch_all();
    wait_quiet();
    check_all_accounted();

    $display("test %s: applied %0d untracked %0d dropped %0d victims %0d replaces %0d", test_name,
             applied_total, untracked_total, dropped_total, victims, replaces);
    $display(
        "insert fails %0d write errors %0d ended after a write error %0d (%0d with the key live)",
        insert_fails, wr_errs, werr_ends, werr_ends_live);
    $display("failed writes of deletes %0d inserts %0d replaces %0d", del_errs, ins_errs,
             replace_errs);
    if ((test_name == "full_bucket" || test_name == "full_table") && (replaces == 0 || insert_fails == 0))
      fail("full bucket test saw no replacement or no failed insert");
    if (test_name == "full_burst" && insert_fails == 0) fail("no full-bucket answer came back");
    // Without commands every untracked packet is one whose insert failed, and each counts
    if (cmd_pct == 0 && insert_fails != untracked_total)
      fail($sformatf(
           "%0d failed inserts counted for %0d untracked packets", insert_fails, untracked_total));
    if (test_name == "werr_burst" && (wr_errs <= wr_burst || werr_ends == 0))
      fail("no burst of write errors longer than the queue of failed writes");
    if (test_name == "errors" && (dropped_total == 0 || wr_errs == 0 || werr_ends == 0))
      fail("error test injected no read or write error, or ended no flow after one");
    $display(
        "same-cycle lookup and write-back %0d, drains %0d (lost %0d), reloads after a drain %0d",
        both_cycles, drains, drains_lost, reloads);
    $display("release jobs %0d, cycles a one-descriptor job waited %0d, parks onto the walk %0d",
             job_takes, job_stalls, walk_parks);
    $display("parks behind a descriptor in the dispatch stage of the releaser %0d", orphan_parks);
    $display("parks onto a walk in the cycle it read its last descriptor %0d", walk_end_parks);
    $display("full-bucket decisions with a flow of the bucket in the hold register %0d", hold_full);
    $display("cache takes %0d, evicting fills %0d, longest drain wait %0d", takes, evicting_fills,
             max_drain_wait);
    $display("cycles a drain held every descriptor %0d, longest run %0d", hold_cycles,
             max_hold_run);
    $display("cycles a drain into the cache waited with its set free %0d, longest input hold %0d",
             fill_waits, max_input_held);
    $display("replaces with their time checked %0d", replace_times);
    if (test_name == "replace_time" && replace_times == 0) fail("no replace was sent");
    // The input may be held off 16 cycles at most, and a drain that waits for its set holds back
    // only descriptors of that set
    if (test_name == "fill_share" && (2 * takes < count || evicting_fills == 0))
      fail("fewer cache takes than half the descriptors, or no evicting fill");
    if (test_name == "fill_share" && (max_input_held > 16 || hold_cycles != 0))
      fail($sformatf(
           "input held off %0d cycles, every descriptor held for %0d cycles",
           max_input_held,
           hold_cycles
           ));
    if (test_name == "hold_replace" && hold_full == 0)
      fail("no full-bucket decision while the hold register held a flow of its bucket");
    if (test_name == "wb_pair" && both_cycles == 0)
      fail("no lookup and write-back were taken in the same cycle");
    // One job per cycle: a job of one descriptor waits only for the dispatch stage to yield to
    // stage 7
    if (test_name == "rel_rate" && (job_stalls * 20 > job_takes || walk_parks == 0))
      fail("releaser slower than one job per cycle, or no park onto a walked entry");
    if (test_name == "rel_orphan" && orphan_parks == 0)
      fail("no park behind a descriptor in the dispatch stage of the releaser");
    if ((test_name == "drain_late" || test_name == "drain_park") && drains_lost == 0)
      fail("no drain answer reported a lost reassembly record");
    if (test_name == "drain_park" && reloads == 0) fail("no descriptor parked on a draining entry");
    if (drains == 0) fail("no drain was sent");
    if (applied_total == 0) fail("nothing applied");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("table request valid %0d ready %0d, answer valid %0d ready %0d %s", fq_valid,
               fq_ready, fr_valid, fr_ready, fr.status.name());
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

endmodule
