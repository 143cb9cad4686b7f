// Host command and event streams against a model of the command format and the event rules
module tb_host;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned NUM_SRC = 5;
  localparam int unsigned EVT_DEPTH = 16;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_INT_CMD = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic cmd_tvalid;
  logic cmd_tready;
  logic [HOST_W-1:0] cmd_tdata;
  logic cmd_tlast;
  logic icmd_valid;
  logic icmd_ready;
  icmd_t icmd;
  logic [NUM_INT_CMD-1:0] int_valid;
  logic [NUM_INT_CMD-1:0] int_ready;
  icmd_t [NUM_INT_CMD-1:0] int_cmd;
  logic flush_valid;
  logic flush_ready;
  logic [7:0] flush_tag;
  logic done_valid;
  logic done_ready;
  logic [7:0] done_tag;
  logic [TS_W-1:0] now_ts;
  logic [NUM_SRC-1:0] evt_valid;
  logic [NUM_SRC-1:0] evt_ready;
  event_t [NUM_SRC-1:0] evt;
  logic evt_tvalid;
  logic evt_tready;
  logic [HOST_W-1:0] evt_tdata;
  logic evt_tlast;
  cnt_inc_t cnt_inc;
  logic [$clog2(EVT_DEPTH+1)-1:0] evt_room;

  mly_host #(
      .NUM_SRC(NUM_SRC),
      .EVT_DEPTH(EVT_DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .NUM_INT_CMD(NUM_INT_CMD)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cmd_tvalid      (cmd_tvalid),
      .o_cmd_tready      (cmd_tready),
      .i_cmd_tdata       (cmd_tdata),
      .i_cmd_tlast       (cmd_tlast),
      .i_int_cmd_valid   (int_valid),
      .o_int_cmd_ready   (int_ready),
      .i_int_cmd         (int_cmd),
      .o_icmd_valid      (icmd_valid),
      .i_icmd_ready      (icmd_ready),
      .o_icmd            (icmd),
      .o_flush_valid     (flush_valid),
      .i_flush_ready     (flush_ready),
      .o_flush_tag       (flush_tag),
      .i_flush_done_valid(done_valid),
      .o_flush_done_ready(done_ready),
      .i_flush_done_tag  (done_tag),
      .i_now_ts          (now_ts),
      .i_evt_valid       (evt_valid),
      .o_evt_ready       (evt_ready),
      .i_evt             (evt),
      .o_evt_tvalid      (evt_tvalid),
      .i_evt_tready      (evt_tready),
      .o_evt_tdata       (evt_tdata),
      .o_evt_tlast       (evt_tlast),
      .o_evt_room        (evt_room),
      .o_cnt_inc         (cnt_inc)
  );

  int unsigned errors = 0;
  int unsigned seed = 1;
  bit slow_host = 0;
  bit reset_mid = 0;
  bit long_commands = 0;
  int unsigned long_sent = 0;
  bit cmd_good = 0;

  // Command beats queued by the driver, and the commands expected at the datapath or rejected
  typedef struct {
    logic [HOST_W-1:0] data;
    logic last;
    logic good;
  } beat_t;
  beat_t cmd_beats[$];
  icmd_t expect_icmd[$];
  logic [7:0] expect_reject[$];
  int unsigned outstanding = 0;
  bit cmd_taken;
  bit cmd_taken_good;
  logic [TS_W-1:0] expect_ts_min[$];
  icmd_t expect_int[NUM_INT_CMD][$];
  logic [NUM_INT_CMD-1:0] int_taken;
  int unsigned int_sent = 0;
  logic [7:0] expect_flush[$];
  logic [7:0] flush_running[$];
  logic [7:0] expect_flush_done[$];
  int unsigned flush_done_seen = 0;
  bit done_taken;
  int unsigned ends_expected[8];
  int unsigned ends_counted[8];
  event_t answers[$];
  logic [7:0] expect_answer[$];
  logic [NUM_SRC-1:0] evt_taken;

  // Events offered and expected on the stream, per source in order
  event_t expect_evt[NUM_SRC][$];
  event_t pending_out[$];
  int unsigned offered_other = 0;
  int unsigned delivered_other = 0;
  int unsigned dropped = 0;
  int unsigned delivered_resp = 0;
  int unsigned commands_sent = 0;
  logic [3*HOST_W-1:0] out_event;

  // Places promised in the event queue: commands from their last beat until their response leaves,
  // and other events from their entry until they leave
  int promised = 0;
  int promised_nxt = 0;
  int room_checks = 0;
  int room_full = 0;
  int unsigned out_beat = 0;

  function automatic flow_key_t random_key();
    flow_key_t key;
    key.ipv6 = 1'($urandom);
    key.addr_lo = {$urandom, $urandom, $urandom, $urandom};
    key.addr_hi = {$urandom, $urandom, $urandom, $urandom};
    key.port_lo = 16'($urandom);
    key.port_hi = 16'($urandom);
    key.proto = 8'($urandom);
    key.vid = 12'($urandom);
    return key;
  endfunction

  // One command: a good one most of the time, else a bad opcode, a short one or a flush
  task automatic queue_command();
    logic [383:0] key_bits;
    logic [HOST_W-1:0] header;
    int kind;
    icmd_t expected;
    logic [3:0] op;
    flow_key_t key;
    logic [7:0] tag;
    int beats;
    kind = $urandom % 9;
    key  = random_key();
    tag  = 8'($urandom);
    op   = 4'(1 + $urandom % 4);
    if (kind == 0 || kind == 3) op = 4'd5;
    if (kind == 1) op = 4'd9;
    header = '0;
    header[3:0] = op;
    header[11:4] = tag;
    header[13:12] = 2'($urandom);
    header[37:14] = 24'($urandom);
    header[127:38] = {$urandom, $urandom, $urandom};
    key_bits = 384'(key) | ({$urandom, $urandom} << 320);
    beats = (kind == 2) ? 2 : 4;
    if (kind == 0) beats = 1;
    // Commands of five to sixteen beats are rejected like short ones
    if (kind == 2 && long_commands) begin
      beats = 5 + $urandom % 12;
      long_sent++;
    end
    cmd_beats.push_back('{header, beats == 1, beats == 1 && kind > 3});
    for (int i = 1; i < beats; i++) begin
      logic [HOST_W-1:0] data;
      if (i < 4) data = key_bits[128*(i-1)+:128];
      else data = {$urandom, $urandom, $urandom, $urandom};
      cmd_beats.push_back('{data, i == beats - 1, i == beats - 1 && kind > 3});
    end
    if (kind == 0) begin
      expect_flush.push_back(tag);
    end else if (kind <= 3) begin
      expect_reject.push_back(tag);
    end else begin
      expected = '0;
      expected.op = cmd_op_e'(op);
      expected.src = CSRC_HOST;
      expected.tag = tag;
      expected.action = action_e'(header[13:12]);
      expected.byte_limit = header[37:14];
      expected.key = key;
      expect_icmd.push_back(expected);
    end
    commands_sent++;
  endtask

  function automatic icmd_t random_int_cmd(int source);
    icmd_t c;
    c = icmd_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    c.src = (source == 0) ? CSRC_AGE : CSRC_SBUF;
    return c;
  endfunction

  function automatic event_t random_event(int source, bit response);
    event_t e;
    e = '0;
    e.body = event_body_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    e.body.etype = response ? EVT_CMD_DONE : evt_type_e'(4'(source % 2 ? 1 : 3));
    return e;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    slow_host = $test$plusargs("slow_host");
    reset_mid = $test$plusargs("reset_mid");
    long_commands = $test$plusargs("long_commands");
    void'($urandom(seed));
    cmd_tvalid = 0;
    cmd_tdata = '0;
    cmd_tlast = 0;
    icmd_ready = 0;
    int_valid = '0;
    int_cmd = '0;
    flush_ready = 0;
    done_valid = 0;
    done_tag = '0;
    now_ts = 64'd1000;
    evt_valid = '0;
    evt = '0;
    evt_tready = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Inputs change on the falling edge
      if (reset_mid && cycle == CYCLES / 2) begin
        rst_n = 0;
        cmd_beats.delete();
        expect_icmd.delete();
        expect_reject.delete();
        expect_answer.delete();
        answers.delete();
        pending_out.delete();
        for (int s = 0; s < NUM_SRC; s++) expect_evt[s].delete();
        for (int i = 0; i < NUM_INT_CMD; i++) expect_int[i].delete();
        expect_ts_min.delete();
        expect_flush.delete();
        flush_running.delete();
        expect_flush_done.delete();
        int_valid = '0;
        done_valid = 0;
        evt_valid = '0;
        cmd_tvalid = 0;
        outstanding = 0;
        out_beat = 0;
        promised = 0;
        repeat (2) @(posedge clk);
        #0.1;
        rst_n = 1;
      end
      if (!cmd_tvalid && cmd_beats.size() == 0 && cycle < CYCLES - 2000 && $urandom % 20 == 0) begin
        queue_command();
      end
      if (!cmd_tvalid && cmd_beats.size() != 0) begin
        beat_t b;
        b = cmd_beats.pop_front();
        cmd_tvalid = 1;
        cmd_tdata = b.data;
        cmd_tlast = b.last;
        cmd_good = b.good;
      end
      icmd_ready = 1'($urandom % 3 != 0);
      now_ts = now_ts + 64'($urandom % 3);
      for (int i = 0; i < NUM_INT_CMD; i++) begin
        if (!int_valid[i] && cycle < CYCLES - 2000 && $urandom % 8 == 0) begin
          int_valid[i] = 1;
          int_cmd[i]   = random_int_cmd(i);
          expect_int[i].push_back(int_cmd[i]);
          int_sent++;
        end
      end
      flush_ready = 1'($urandom % 4 == 0);
      if (!done_valid && flush_running.size() != 0 && $urandom % 16 == 0) begin
        done_valid = 1;
        done_tag   = flush_running.pop_front();
        expect_flush_done.push_back(done_tag);
      end
      evt_tready = slow_host ? 1'($urandom % 6 == 0) : 1'($urandom % 4 != 0);
      if (!evt_valid[0] && answers.size() != 0 && $urandom % 4 == 0) begin
        evt_valid[0] = 1;
        evt[0] = answers.pop_front();
        expect_answer.push_back(evt[0].body.tag);
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!evt_valid[s] && cycle < CYCLES - 2000 && $urandom % 6 == 0) begin
          evt_valid[s] = 1;
          evt[s] = random_event(s, 0);
        end
      end
      #0.5;

      // Checks before the rising edge
      if (rst_n) begin
        if (icmd_valid && icmd_ready && icmd.src == CSRC_HOST) begin
          if (expect_icmd.size() == 0 || expect_ts_min.size() == 0) begin
            $error("unexpected command %p", icmd);
            errors++;
          end else begin
            icmd_t e;
            icmd_t seen;
            event_t answer;
            logic [TS_W-1:0] ts_min;
            e = expect_icmd.pop_front();
            ts_min = expect_ts_min.pop_front();
            answer = '0;
            answer.body.etype = EVT_CMD_DONE;
            answer.body.tag = icmd.tag;
            answer.body.status = 4'd1;
            answers.push_back(answer);
            // The time is stamped between the last beat and the merge output
            if (icmd.ts < ts_min || icmd.ts > now_ts) begin
              $error("command time %0d outside %0d..%0d", icmd.ts, ts_min, now_ts);
              errors++;
            end
            seen = icmd;
            seen.ts = '0;
            if (seen !== e) begin
              $error("command mismatch\n seen %p\n expected %p", icmd, e);
              errors++;
            end
          end
        end else if (icmd_valid && icmd_ready) begin
          int i;
          i = (icmd.src == CSRC_AGE) ? 0 : 1;
          if (icmd.src != CSRC_AGE && icmd.src != CSRC_SBUF || expect_int[i].size() == 0) begin
            $error("unexpected internal command %p", icmd);
            errors++;
          end else if (icmd !== expect_int[i].pop_front()) begin
            $error("internal command %0d out of order: %p", i, icmd);
            errors++;
          end
        end
        if (flush_valid && flush_ready) begin
          if (expect_flush.size() == 0 || expect_flush[0] != flush_tag) begin
            $error("unexpected flush tag %0d", flush_tag);
            errors++;
          end else begin
            void'(expect_flush.pop_front());
          end
          flush_running.push_back(flush_tag);
        end
        if (icmd_valid && !icmd_ready && $urandom % 2 == 0) begin
          // nothing: holding is checked by the design's assertion
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          if (evt_valid[s] && evt_ready[s] && evt[s].body.etype == EVT_FLOW_END)
            ends_expected[evt[s].body.reason]++;
        end
        for (int s = 0; s < NUM_SRC; s++) begin
          if (evt_valid[s] && evt_ready[s] && evt[s].body.etype == EVT_CMD_DONE) begin
          end else if (evt_valid[s] && evt_ready[s]) begin
            if (dut.drop[s]) dropped++;
            else begin
              expect_evt[s].push_back(evt[s]);
              offered_other++;
            end
          end
        end
        // The queue's room for other events, as the design reports it, follows these promises
        promised_nxt = promised + int'(cmd_tvalid && cmd_tready && cmd_tlast) -
            int'(evt_tvalid && evt_tready && evt_tlast);
        for (int s = 0; s < NUM_SRC; s++) begin
          if (evt_valid[s] && evt_ready[s] && evt[s].body.etype != EVT_CMD_DONE && !dut.drop[s])
            promised_nxt++;
        end
        if (evt_tvalid && evt_tready) begin
          out_event[out_beat*HOST_W+:HOST_W] = evt_tdata;
          if (evt_tlast !== (out_beat == 2)) begin
            $error("tlast on beat %0d", out_beat);
            errors++;
          end
          out_beat = (out_beat + 1) % 3;
          if (out_beat == 0) pending_out.push_back(event_t'(out_event));
        end
      end

      cmd_taken = cmd_tvalid && cmd_tready;
      cmd_taken_good = cmd_taken && cmd_good;
      evt_taken = evt_valid & evt_ready;
      int_taken = int_valid & int_ready;
      done_taken = done_valid && done_ready;
      if (cmd_taken_good) expect_ts_min.push_back(now_ts);
      if (!rst_n) promised_nxt = 0;
      @(posedge clk);
      #0.1;
      promised = promised_nxt;
      if (rst_n) begin
        int expect_room;
        expect_room = int'(EVT_DEPTH - MAX_OUTSTANDING) - promised;
        if (expect_room < 0) expect_room = 0;
        room_checks++;
        if (expect_room == 0) room_full++;
        if (int'(evt_room) != expect_room) begin
          $error("event room %0d, expected %0d", evt_room, expect_room);
          errors++;
        end
      end
      if (cmd_taken) cmd_tvalid = 0;
      evt_valid = evt_valid & ~evt_taken;
      int_valid = int_valid & ~int_taken;
      if (done_taken) done_valid = 0;

      // Match delivered events: responses by tag, others against the head of some source
      while (pending_out.size() != 0) begin
        event_t seen;
        bit matched;
        seen = pending_out.pop_front();
        matched = 0;
        if (seen.body.etype == EVT_CMD_DONE && seen.body.status == 4'd1) begin
          if (expect_answer.size() != 0 && seen.body.tag == expect_answer[0]) begin
            void'(expect_answer.pop_front());
            delivered_resp++;
            matched = 1;
          end
        end else if (seen.body.etype == EVT_CMD_DONE && seen.body.status == 4'd0) begin
          if (expect_flush_done.size() != 0 && seen.body.tag == expect_flush_done[0]) begin
            void'(expect_flush_done.pop_front());
            flush_done_seen++;
            matched = 1;
          end
        end else if (seen.body.etype == EVT_CMD_DONE) begin
          if (expect_reject.size() != 0 && seen.body.tag == expect_reject[0] && seen.body.status == 4) begin
            void'(expect_reject.pop_front());
            delivered_resp++;
            matched = 1;
          end
        end else begin
          for (int s = 0; s < NUM_SRC && !matched; s++) begin
            if (expect_evt[s].size() != 0 && expect_evt[s][0] == seen) begin
              void'(expect_evt[s].pop_front());
              delivered_other++;
              matched = 1;
            end
          end
        end
        if (!matched) begin
          $error("event out of order or unknown: %h (rejects expected %p)", seen, expect_reject);
          errors++;
        end
      end
    end

    $display("rejects left %0d, icmds left %0d", expect_reject.size(), expect_icmd.size());
    $display("commands %0d, events delivered %0d, dropped %0d, rejections %0d", commands_sent,
             delivered_other, dropped, delivered_resp);
    if (long_commands) $display("long commands %0d", long_sent);
    $display("event room checked in %0d cycles, zero in %0d", room_checks, room_full);
    $display("flushes completed %0d, internal commands %0d, flow ends by reason %p",
             flush_done_seen, int_sent, ends_expected);
    // Everything offered was delivered or counted as dropped
    for (int s = 0; s < NUM_SRC; s++) begin
      if (expect_evt[s].size() != 0) begin
        $error("source %0d: %0d events not delivered", s, expect_evt[s].size());
        errors++;
      end
    end
    for (int i = 0; i < NUM_INT_CMD; i++) begin
      if (expect_int[i].size() != 0) begin
        $error("internal source %0d: %0d commands not delivered", i, expect_int[i].size());
        errors++;
      end
    end
    if (expect_flush.size() != 0 || flush_running.size() != 0 || expect_flush_done.size() != 0) begin
      $error("flushes not finished: %0d waiting, %0d running, %0d completions missing",
             expect_flush.size(), flush_running.size(), expect_flush_done.size());
      errors++;
    end
    if (flush_done_seen == 0 || int_sent == 0) begin
      $error("no flush completed (%0d) or no internal command sent (%0d)", flush_done_seen,
             int_sent);
      errors++;
    end
    if (!reset_mid) begin
      int reasons[6] = '{1, 2, 3, 4, 5, 6};
      foreach (reasons[i]) begin
        if (ends_counted[reasons[i]] != ends_expected[reasons[i]]) begin
          $error("flow ends of reason %0d counted %0d, taken %0d", reasons[i],
                 ends_counted[reasons[i]], ends_expected[reasons[i]]);
          errors++;
        end
      end
      if (ends_counted[0] + ends_counted[7] != 0) begin
        $error("reasons without a counter were counted");
        errors++;
      end
    end
    if (expect_icmd.size() != 0 || expect_reject.size() != 0 || expect_answer.size() != 0) begin
      $error("%0d commands and %0d rejections missing", expect_icmd.size(), expect_reject.size());
      errors++;
    end
    if (delivered_other == 0 || delivered_resp == 0) begin
      $error("nothing delivered: %0d events, %0d responses", delivered_other, delivered_resp);
      errors++;
    end
    if (long_commands && long_sent == 0) begin
      $error("no long command sent");
      errors++;
    end
    if (slow_host && dropped == 0) begin
      $error("a slow host must cause drops");
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Drop counter pulses match the drops seen
  int unsigned drop_pulses = 0;
  always @(posedge clk) if (rst_n && cnt_inc[CNT_EVT_DROP]) drop_pulses++;

  // Flow-end counter pulses by reason
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_inc[CNT_END_FIN]) ends_counted[END_FIN]++;
      if (cnt_inc[CNT_END_RST]) ends_counted[END_RST]++;
      if (cnt_inc[CNT_END_IDLE]) ends_counted[END_IDLE]++;
      if (cnt_inc[CNT_END_HOST]) ends_counted[END_HOST]++;
      if (cnt_inc[CNT_END_REPLACED]) ends_counted[END_REPLACED]++;
      if (cnt_inc[CNT_END_WRITE_ERR]) ends_counted[END_WRITE_ERR]++;
    end
  end
  final begin
    if (!reset_mid && drop_pulses != dropped)
      $error("drop counter %0d, drops %0d", drop_pulses, dropped);
  end

  initial begin
    repeat (CYCLES * 4) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
