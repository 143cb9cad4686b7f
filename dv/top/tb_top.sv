// Top-level tests of mly_top against the reference model
module tb_top
  import mly_pkg::*;
#(
    parameter int unsigned CTX_CACHE_SETS = CACHE_SETS,
    parameter int unsigned SEG_BLOCKS = (1 << BLOCK_W) - 1
);

  import mly_model_pkg::*;
  import mly_mac_bfm_pkg::*;
  import mly_host_bfm_pkg::*;

  import "DPI-C" function void mly_gen_config(
    input string name,
    input int value
  );
  import "DPI-C" function void mly_gen_start();
  import "DPI-C" function int mly_gen_next(
    output byte unsigned bytes[],
    output int len,
    output int port,
    output int flow
  );

  localparam longint unsigned DRAIN_CYCLES = 20000;
  localparam int unsigned HIT_LIMIT = 64;
  localparam int unsigned MISS_EXTRA = 24;
  localparam int unsigned MEM_LATENCY = 144;
  localparam real LINE_RATE = 297.6 / 360.0;
  localparam int unsigned HOLD_LIMIT = 16;
  localparam longint unsigned CROSS_PORT_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Ports
  mly_stream_if #(512, RX_USER_W, 1) rx0_if (
      clk,
      rst_n
  );
  mly_stream_if #(512, RX_USER_W, 1) rx1_if (
      clk,
      rst_n
  );
  mly_stream_if #(512, OUT_USER_W, 4) out_if (
      clk,
      rst_n
  );
  mly_stream_if #(HOST_W, 1, 1) cmd_if (
      clk,
      rst_n
  );
  mly_stream_if #(HOST_W, 1, 1) evt_if (
      clk,
      rst_n
  );
  mly_credit_if credit_if (
      clk,
      rst_n
  );
  mly_apb_if apb_if (
      clk,
      rst_n
  );
  mly_axi_if tab0_if (
      clk,
      rst_n
  );
  mly_axi_if tab1_if (
      clk,
      rst_n
  );
  mly_axi_if seg_if (
      clk,
      rst_n
  );

  mly_top #(
      .CTX_CACHE_SETS(CTX_CACHE_SETS),
      .SEG_BLOCKS(SEG_BLOCKS)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rx0_tvalid(rx0_if.tvalid),
      .o_rx0_tready(rx0_if.tready),
      .i_rx0_tdata(rx0_if.tdata),
      .i_rx0_tkeep(rx0_if.tkeep),
      .i_rx0_tlast(rx0_if.tlast),
      .i_rx0_tuser(rx0_if.tuser),
      .i_rx1_tvalid(rx1_if.tvalid),
      .o_rx1_tready(rx1_if.tready),
      .i_rx1_tdata(rx1_if.tdata),
      .i_rx1_tkeep(rx1_if.tkeep),
      .i_rx1_tlast(rx1_if.tlast),
      .i_rx1_tuser(rx1_if.tuser),
      .o_tab0_awvalid(tab0_if.awvalid),
      .i_tab0_awready(tab0_if.awready),
      .o_tab0_awid(tab0_if.awid),
      .o_tab0_awaddr(tab0_if.awaddr),
      .o_tab0_awlen(tab0_if.awlen),
      .o_tab0_awsize(tab0_if.awsize),
      .o_tab0_awburst(tab0_if.awburst),
      .o_tab0_wvalid(tab0_if.wvalid),
      .i_tab0_wready(tab0_if.wready),
      .o_tab0_wdata(tab0_if.wdata),
      .o_tab0_wstrb(tab0_if.wstrb),
      .o_tab0_wlast(tab0_if.wlast),
      .i_tab0_bvalid(tab0_if.bvalid),
      .o_tab0_bready(tab0_if.bready),
      .i_tab0_bid(tab0_if.bid),
      .i_tab0_bresp(tab0_if.bresp),
      .o_tab0_arvalid(tab0_if.arvalid),
      .i_tab0_arready(tab0_if.arready),
      .o_tab0_arid(tab0_if.arid),
      .o_tab0_araddr(tab0_if.araddr),
      .o_tab0_arlen(tab0_if.arlen),
      .o_tab0_arsize(tab0_if.arsize),
      .o_tab0_arburst(tab0_if.arburst),
      .i_tab0_rvalid(tab0_if.rvalid),
      .o_tab0_rready(tab0_if.rready),
      .i_tab0_rid(tab0_if.rid),
      .i_tab0_rdata(tab0_if.rdata),
      .i_tab0_rresp(tab0_if.rresp),
      .i_tab0_rlast(tab0_if.rlast),
      .o_tab1_awvalid(tab1_if.awvalid),
      .i_tab1_awready(tab1_if.awready),
      .o_tab1_awid(tab1_if.awid),
      .o_tab1_awaddr(tab1_if.awaddr),
      .o_tab1_awlen(tab1_if.awlen),
      .o_tab1_awsize(tab1_if.awsize),
      .o_tab1_awburst(tab1_if.awburst),
      .o_tab1_wvalid(tab1_if.wvalid),
      .i_tab1_wready(tab1_if.wready),
      .o_tab1_wdata(tab1_if.wdata),
      .o_tab1_wstrb(tab1_if.wstrb),
      .o_tab1_wlast(tab1_if.wlast),
      .i_tab1_bvalid(tab1_if.bvalid),
      .o_tab1_bready(tab1_if.bready),
      .i_tab1_bid(tab1_if.bid),
      .i_tab1_bresp(tab1_if.bresp),
      .o_tab1_arvalid(tab1_if.arvalid),
      .i_tab1_arready(tab1_if.arready),
      .o_tab1_arid(tab1_if.arid),
      .o_tab1_araddr(tab1_if.araddr),
      .o_tab1_arlen(tab1_if.arlen),
      .o_tab1_arsize(tab1_if.arsize),
      .o_tab1_arburst(tab1_if.arburst),
      .i_tab1_rvalid(tab1_if.rvalid),
      .o_tab1_rready(tab1_if.rready),
      .i_tab1_rid(tab1_if.rid),
      .i_tab1_rdata(tab1_if.rdata),
      .i_tab1_rresp(tab1_if.rresp),
      .i_tab1_rlast(tab1_if.rlast),
      .o_seg_awvalid(seg_if.awvalid),
      .i_seg_awready(seg_if.awready),
      .o_seg_awid(seg_if.awid),
      .o_seg_awaddr(seg_if.awaddr),
      .o_seg_awlen(seg_if.awlen),
      .o_seg_awsize(seg_if.awsize),
      .o_seg_awburst(seg_if.awburst),
      .o_seg_wvalid(seg_if.wvalid),
      .i_seg_wready(seg_if.wready),
      .o_seg_wdata(seg_if.wdata),
      .o_seg_wstrb(seg_if.wstrb),
      .o_seg_wlast(seg_if.wlast),
      .i_seg_bvalid(seg_if.bvalid),
      .o_seg_bready(seg_if.bready),
      .i_seg_bid(seg_if.bid),
      .i_seg_bresp(seg_if.bresp),
      .o_seg_arvalid(seg_if.arvalid),
      .i_seg_arready(seg_if.arready),
      .o_seg_arid(seg_if.arid),
      .o_seg_araddr(seg_if.araddr),
      .o_seg_arlen(seg_if.arlen),
      .o_seg_arsize(seg_if.arsize),
      .o_seg_arburst(seg_if.arburst),
      .i_seg_rvalid(seg_if.rvalid),
      .o_seg_rready(seg_if.rready),
      .i_seg_rid(seg_if.rid),
      .i_seg_rdata(seg_if.rdata),
      .i_seg_rresp(seg_if.rresp),
      .i_seg_rlast(seg_if.rlast),
      .o_out_tvalid(out_if.tvalid),
      .i_out_tready(out_if.tready),
      .o_out_tdata(out_if.tdata),
      .o_out_tkeep(out_if.tkeep),
      .o_out_tlast(out_if.tlast),
      .o_out_tdest(out_if.tdest),
      .o_out_tuser(out_if.tuser),
      .i_credit_valid(credit_if.valid),
      .i_credit_queue(credit_if.queue_index),
      .i_credit_beats(credit_if.beats),
      .i_cmd_tvalid(cmd_if.tvalid),
      .o_cmd_tready(cmd_if.tready),
      .i_cmd_tdata(cmd_if.tdata),
      .i_cmd_tlast(cmd_if.tlast),
      .o_evt_tvalid(evt_if.tvalid),
      .i_evt_tready(evt_if.tready),
      .o_evt_tdata(evt_if.tdata),
      .o_evt_tlast(evt_if.tlast),
      .i_psel(apb_if.psel),
      .i_penable(apb_if.penable),
      .i_pwrite(apb_if.pwrite),
      .i_paddr(apb_if.paddr),
      .i_pwdata(apb_if.pwdata),
      .o_prdata(apb_if.prdata),
      .o_pready(apb_if.pready),
      .o_pslverr(apb_if.pslverr)
  );

  // Memory models, one per port
  axi_b_t tab0_b;
  axi_r_t tab0_r;
  axi_b_t tab1_b;
  axi_r_t tab1_r;
  axi_b_t seg_b;
  axi_r_t seg_r;

  mly_axi_mem #(
      .SEED(64'h7ab0)
  ) u_tab0_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_aw_valid(tab0_if.awvalid),
      .o_aw_ready(tab0_if.awready),
      .i_aw({tab0_if.awid, tab0_if.awaddr, tab0_if.awlen}),
      .i_w_valid(tab0_if.wvalid),
      .o_w_ready(tab0_if.wready),
      .i_w({tab0_if.wdata, tab0_if.wstrb, tab0_if.wlast}),
      .o_b_valid(tab0_if.bvalid),
      .i_b_ready(tab0_if.bready),
      .o_b(tab0_b),
      .i_ar_valid(tab0_if.arvalid),
      .o_ar_ready(tab0_if.arready),
      .i_ar({tab0_if.arid, tab0_if.araddr, tab0_if.arlen}),
      .o_r_valid(tab0_if.rvalid),
      .i_r_ready(tab0_if.rready),
      .o_r(tab0_r)
  );

  mly_axi_mem #(
      .SEED(64'h7ab1)
  ) u_tab1_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_aw_valid(tab1_if.awvalid),
      .o_aw_ready(tab1_if.awready),
      .i_aw({tab1_if.awid, tab1_if.awaddr, tab1_if.awlen}),
      .i_w_valid(tab1_if.wvalid),
      .o_w_ready(tab1_if.wready),
      .i_w({tab1_if.wdata, tab1_if.wstrb, tab1_if.wlast}),
      .o_b_valid(tab1_if.bvalid),
      .i_b_ready(tab1_if.bready),
      .o_b(tab1_b),
      .i_ar_valid(tab1_if.arvalid),
      .o_ar_ready(tab1_if.arready),
      .i_ar({tab1_if.arid, tab1_if.araddr, tab1_if.arlen}),
      .o_r_valid(tab1_if.rvalid),
      .i_r_ready(tab1_if.rready),
      .o_r(tab1_r)
  );

  mly_axi_mem #(
      .SEED(64'h5e90)
  ) u_seg_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_aw_valid(seg_if.awvalid),
      .o_aw_ready(seg_if.awready),
      .i_aw({seg_if.awid, seg_if.awaddr, seg_if.awlen}),
      .i_w_valid(seg_if.wvalid),
      .o_w_ready(seg_if.wready),
      .i_w({seg_if.wdata, seg_if.wstrb, seg_if.wlast}),
      .o_b_valid(seg_if.bvalid),
      .i_b_ready(seg_if.bready),
      .o_b(seg_b),
      .i_ar_valid(seg_if.arvalid),
      .o_ar_ready(seg_if.arready),
      .i_ar({seg_if.arid, seg_if.araddr, seg_if.arlen}),
      .o_r_valid(seg_if.rvalid),
      .i_r_ready(seg_if.rready),
      .o_r(seg_r)
  );

  assign {tab0_if.bid, tab0_if.bresp} = tab0_b;
  assign {tab0_if.rid, tab0_if.rdata, tab0_if.rresp, tab0_if.rlast} = tab0_r;
  assign {tab1_if.bid, tab1_if.bresp} = tab1_b;
  assign {tab1_if.rid, tab1_if.rdata, tab1_if.rresp, tab1_if.rlast} = tab1_r;
  assign {seg_if.bid, seg_if.bresp} = seg_b;
  assign {seg_if.rid, seg_if.rdata, seg_if.rresp, seg_if.rlast} = seg_r;

  // Testbench state
  mly_mac_bfm mac[2];
  mly_host_bfm host;
  mly_apb_master apb;
  string test_name;
  int errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  longint unsigned watchdog_limit = 200000;
  longint unsigned max_cycles = 20000000;
  bit scoreboard_on = 1'b1;

  // Without the scoreboard, the model may still take every frame for its counters
  bit model_fed = 1'b0;
  bit verbose;

  // Expected records by flow and direction, or by frame for exception records
  mly_out_record expected[string][$];
  bit lenient[NUM_QUEUES];
  longint unsigned next_offset[string];
  event_t expected_events[$];
  int flow_inflight[int];
  int bucket_last_port[longint unsigned];
  longint unsigned bucket_last_end[longint unsigned];
  int bucket_busy[longint unsigned];
  longint unsigned frame_end[longint unsigned];
  longint unsigned latency_of[longint unsigned];
  int records_checked = 0;
  int records_unchecked = 0;
  int events_checked = 0;
  int skipped_expected = 0;

  // The output takes one beat per cycle and the two inputs bring up to two, so a queue may pass its
  // mark in any test. Records it skips are tolerated here and must add up to CNT_QUEUE_SKIP.
  bit overflow_ok = 1'b1;
  bit flows_deleted = 1'b0;
  int overflow_skips = 0;
  int overflow_start_skips = 0;
  int overflow_gaps = 0;
  string counters_ignored[$];
  bit event_tolerated[16];

  // Memory-error and queue-overflow events are compared only with +mem_events and +overflow_events,
  // because the block does not send them yet
  bit mem_events_on = 1'b0;
  bit overflow_events_on = 1'b0;
  longint unsigned overflow_event_bytes[NUM_QUEUES];

  // An anomaly event may carry several flags the model raised one at a time, and one raised by a
  // gap at a full queue may leave before that gap reaches the scoreboard, so unmatched ones wait
  event_body_t anomalies_waiting[$];
  bit gap_flag_free[int unsigned];

  // Waiting anomalies are tried again only after an expected event or a free gap flag was added,
  // because nothing else can let one match, and a failing run may hold thousands of each
  int unsigned anomaly_epoch = 0;
  int unsigned anomaly_epoch_tried = 0;

  // A run that holds the event stream lets events be dropped; the ones that never came are counted
  bit events_may_drop = 1'b0;
  int events_dropped = 0;

  // With +stream_compare, data records are checked byte by byte against the stream wherever they
  // are cut, FIN by the offset it ends, and ts and flags.conflict not at all. It helps to tell a
  // wrong byte from a wrong cut.
  bit stream_compare = 1'b0;
  longint unsigned fin_want_at[string];
  longint unsigned fin_seen_at[string];
  int default_byte_limit = -1;

  byte unsigned frame_buf[MODEL_BUF_BYTES];
  byte unsigned payload_buf[MODEL_BUF_BYTES];

  // A run stops after +max_errors errors (200 by default), so that a badly failing run does not
  // spend its time on the checks of everything after the first faults
  int max_errors = 200;

  function automatic void fail(string text);
    errors++;
    $display("ERROR: [%0d] %s", cycle, text);
    if (errors >= max_errors) $fatal(1, "%s: stopped after %0d errors", test_name, errors);
  endfunction

  function automatic string stream_key(out_hdr_t hdr);
    if (hdr.rtype == REC_EXCEPTION) return $sformatf("x%0d", hdr.ts);
    return $sformatf("%08h.%0d", hdr.flow_id, hdr.dir);
  endfunction

  // Flow ID the model gave each key, for tests that name streams by key
  bit flow_of_key_on = 1'b0;
  int unsigned flow_of_key[string];

  function automatic void note_flow_of_key(int len);
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    int unsigned id = mly_dpi_last_flow_id();
    string name;
    if (id == 0 || mly_dpi_frame_key(frame_buf, len, key, h1, h2) == 0) return;
    name = $sformatf("%h", key);
    if (!flow_of_key.exists(name)) flow_of_key[name] = id;
  endfunction

  // Model feed: frames in the order their last beats were taken, rx0 first within a cycle
  function automatic void feed_frame(int port, mly_frame frame, bit to_model = 1'b1);
    longint unsigned bucket;
    for (int i = 0; i < frame.bytes.size() && i < MODEL_BUF_BYTES; i++)
    frame_buf[i] = frame.bytes[i];
    if (to_model) mly_dpi_frame(port, frame.ts, int'(frame.status), frame_buf, frame.bytes.size());
    if (to_model && flow_of_key_on) note_flow_of_key(frame.bytes.size());
    if (frame_bucket(frame.bytes.size(), bucket)) begin
      longint unsigned slot = bucket * 2 + longint'(port);
      bucket_last_port[bucket] = port;
      bucket_last_end[bucket]  = frame.last_cycle;
      if (bucket_busy.exists(slot) && bucket_busy[slot] > 0) bucket_busy[slot]--;
    end
    if (verbose)
      $display(
          "[%0d] frame rx%0d ts %0d len %0d status %0d cycles %0d-%0d",
          cycle,
          port,
          frame.ts,
          frame.bytes.size(),
          frame.status,
          frame.first_cycle,
          frame.last_cycle
      );
    frame_end[frame.ts] = frame.last_cycle;
    if (frame.flow >= 0 && flow_inflight.exists(frame.flow)) flow_inflight[frame.flow]--;
    last_progress = cycle;
  endfunction

  function automatic void feed_command(mly_command command);
    mly_dpi_command(command.beats[0], command.beats[1], command.beats[2], command.beats[3],
                    command.count);
    last_progress = cycle;
  endfunction

  function automatic void collect_model();
    int queue_index;
    bit [OUT_USER_W-1:0] hdr_bits;
    bit [EVENT_W-1:0] event_bits;
    // The payload array is copied in and out on every call, so the model is asked first
    while (mly_dpi_any_waiting() != 0) begin
      mly_out_record r = new();
      void'(mly_dpi_next_any(queue_index, hdr_bits, payload_buf));
      r.hdr = out_hdr_t'(hdr_bits);
      r.queue_index = queue_index;
      if (r.hdr.rtype != REC_GAP)
        for (int i = 0; i < int'(r.hdr.len); i++) r.bytes.push_back(payload_buf[i]);
      expected[stream_key(r.hdr)].push_back(r);
    end
    while (mly_dpi_next_event(event_bits) != 0) begin
      event_t e = event_t'(event_bits);
      if (e.body.etype == EVT_MEM_ERROR && !mem_events_on) continue;
      expected_events.push_back(e);
      anomaly_epoch++;
    end
  endfunction

  function automatic bit same_record(mly_out_record seen, mly_out_record want);
    return seen.hdr == want.hdr && seen.queue_index == want.queue_index && seen.bytes == want.bytes;
  endfunction

  // Header fields that stream_compare keeps
  function automatic bit same_stream_fields(mly_out_record seen, mly_out_record want);
    return seen.queue_index == want.queue_index && seen.hdr.rtype == want.hdr.rtype &&
        seen.hdr.flow_id == want.hdr.flow_id && seen.hdr.dir == want.hdr.dir &&
        seen.hdr.flags.udp == want.hdr.flags.udp && seen.hdr.flags.pickup == want.hdr.flags.pickup &&
        seen.hdr.flags.flow_start == want.hdr.flags.flow_start &&
        seen.hdr.flags.flow_end == want.hdr.flags.flow_end && seen.hdr.flags.rst == want.hdr.flags.rst;
  endfunction

  // The data record seen takes its bytes from the head of the expected stream, splitting or joining
  // expected records as needed
  function automatic bit consume_stream(string key, mly_out_record seen);
    int taken = 0;
    if (seen.hdr.flags.fin) fin_seen_at[key] = seen.hdr.offset + 64'(seen.hdr.len);
    if (seen.hdr.len == 0 && !seen.hdr.flags.flow_start) return seen.hdr.flags.fin;
    while (taken < int'(seen.hdr.len) || (taken == 0 && seen.hdr.len == 0)) begin
      mly_out_record want;
      int n;
      if (expected[key].size() == 0) return 1'b0;
      want = expected[key][0];
      if (want.hdr.rtype != REC_DATA || !same_stream_fields(seen, want) ||
          want.hdr.offset != seen.hdr.offset + 64'(taken))
        return 1'b0;
      n = int'(want.hdr.len) < int'(seen.hdr.len) - taken ? int'(want.hdr.len) : int'(seen.hdr.len) - taken;
      for (int i = 0; i < n; i++) if (seen.bytes[taken+i] != want.bytes[i]) return 1'b0;
      if (n == int'(want.hdr.len)) begin
        if (want.hdr.flags.fin) fin_want_at[key] = want.hdr.offset + 64'(want.hdr.len);
        void'(expected[key].pop_front());
      end else begin
        want.bytes = want.bytes[n:$];
        want.hdr.offset += 64'(n);
        want.hdr.len -= 32'(n);
      end
      taken += n;
      if (seen.hdr.len == 0) break;
    end
    return 1'b1;
  endfunction

  // A record the block skipped at a full queue, and its bytes for the queue-overflow event
  function automatic void note_skip(mly_out_record want);
    overflow_skips++;
    if (want.hdr.flags.flow_start) overflow_start_skips++;
    if (want.hdr.rtype == REC_DATA) mly_dpi_queue_skip(want.queue_index, want.hdr.len);
  endfunction

  // A skipped record leaves a gap, which covers whole expected records of its stream and raises
  // the flow's gap-sent flag
  function automatic bit consume_gap(string key, mly_out_record seen);
    longint unsigned covered = 0;
    case (mly_dpi_gap_seen(seen.hdr.flow_id))
      1: collect_model();
      0: ;
      default: begin
        gap_flag_free[seen.hdr.flow_id] = 1'b1;
        anomaly_epoch++;
      end
    endcase
    while (expected[key].size() > 0 && covered < 64'(seen.hdr.len)) begin
      mly_out_record want = expected[key][0];
      if (want.hdr.offset != seen.hdr.offset + covered) return 1'b0;
      covered += 64'(want.hdr.len);
      note_skip(want);
      void'(expected[key].pop_front());
    end
    if (covered != 64'(seen.hdr.len))
      $display(
          "  expected records of the stream cover %0d of its %0d bytes", covered, seen.hdr.len
      );
    return covered == 64'(seen.hdr.len);
  endfunction

  function automatic void check_record(mly_out_record seen);
    string key = stream_key(seen.hdr);
    if (verbose)
      $display("[%0d] record queue %0d %s", cycle, seen.queue_index, hdr_string(seen.hdr));
    last_progress = cycle;
    records_checked++;

    // Offsets of every flow and direction cover its stream exactly once
    if (seen.hdr.rtype == REC_DATA || seen.hdr.rtype == REC_GAP) begin
      longint unsigned want = next_offset.exists(key) ? next_offset[key] : 0;
      if (seen.hdr.offset != want)
        fail($sformatf(
             "stream %s: record at offset %0d, stream continues at %0d", key, seen.hdr.offset, want
             ));
      next_offset[key] = seen.hdr.offset + 64'(seen.hdr.len);
    end

    if (frame_end.exists(
            seen.hdr.ts
        ) && seen.hdr.rtype == REC_DATA && !latency_of.exists(
            seen.hdr.ts
        ))
      latency_of[seen.hdr.ts] = seen.first_cycle - frame_end[seen.hdr.ts];

    if (!expected.exists(key) || expected[key].size() == 0) begin
      fail($sformatf("unexpected record on queue %0d: %s", seen.queue_index, hdr_string(seen.hdr)));
      return;
    end
    // Flow-start and header records that find their queue full are dropped without a gap
    while ((overflow_ok || lenient[seen.queue_index]) && expected[key].size() > 1 &&
           (expected[key][0].hdr.flags.flow_start || expected[key][0].hdr.rtype == REC_HEADER) &&
           !same_record(
        seen, expected[key][0]
    )) begin
      note_skip(expected[key][0]);
      void'(expected[key].pop_front());
    end
    if ((overflow_ok || lenient[seen.queue_index]) && seen.hdr.rtype == REC_GAP &&
        expected[key][0].hdr.rtype != REC_GAP) begin
      overflow_gaps++;
      if (!consume_gap(key, seen)) begin
        fail($sformatf("gap does not cover whole records: %s", hdr_string(seen.hdr)));
        for (int i = 0; i < expected[key].size() && i < 3; i++)
        $display("  expected next %s", hdr_string(expected[key][i].hdr));
      end
      return;
    end
    if (stream_compare && seen.hdr.rtype == REC_DATA && consume_stream(key, seen)) return;
    if (stream_compare && seen.hdr.rtype == REC_GAP && expected[key][0].hdr.rtype == REC_GAP &&
        seen.queue_index == expected[key][0].queue_index && seen.hdr.offset == expected[key][0].hdr.offset &&
        seen.hdr.len == expected[key][0].hdr.len && seen.hdr.flow_id == expected[key][0].hdr.flow_id) begin
      void'(expected[key].pop_front());
      return;
    end
    begin
      // After a mismatch we resynchronise on a later expected record, or keep the expected one when
      // the record seen matches none, so one fault gives one error and not one per later record
      mly_out_record want = expected[key][0];
      int match = -1;
      if (same_record(seen, want)) begin
        void'(expected[key].pop_front());
        return;
      end
      fail($sformatf("record mismatch on stream %s", key));
      $display("  seen     queue %0d %s, %0d bytes", seen.queue_index, hdr_string(seen.hdr),
               seen.bytes.size());
      $display("  expected queue %0d %s, %0d bytes", want.queue_index, hdr_string(want.hdr),
               want.bytes.size());
      for (int i = 1; i < expected[key].size() && i < 4 && match < 0; i++)
      if (same_record(seen, expected[key][i])) match = i;
      if (match > 0) begin
        $display("  %0d expected records of the stream were skipped", match);
        repeat (match + 1) void'(expected[key].pop_front());
      end else if (seen.hdr.offset != want.hdr.offset || seen.hdr.rtype != want.hdr.rtype ||
                   seen.hdr.len != want.hdr.len) begin
        $display("  taken as an extra record");
      end else begin
        void'(expected[key].pop_front());
      end
    end
  endfunction

  // Only the fields the specification lists for an event type are compared
  function automatic event_body_t listed_fields(event_body_t e);
    event_body_t k = '0;
    k.etype = e.etype;
    case (e.etype)
      EVT_FLOW_END: begin
        k.reason = e.reason;
        k.flow_id = e.flow_id;
        k.anomalies = e.anomalies;
        k.pkts0 = e.pkts0;
        k.pkts1 = e.pkts1;
        k.bytes0 = e.bytes0;
        k.bytes1 = e.bytes1;
      end
      EVT_CONFLICT: begin
        k.flow_id = e.flow_id;
        k.dir = e.dir;
        k.offset = e.offset;
        k.len = e.len;
      end
      EVT_ANOMALY: begin
        k.flow_id   = e.flow_id;
        k.anomalies = e.anomalies;
      end
      EVT_QUERY: begin
        k.tag = e.tag;
        k.status = e.status;
        k.flow_id = e.flow_id;
        k.pkts0 = e.pkts0;
        k.pkts1 = e.pkts1;
        k.bytes0 = e.bytes0;
        k.bytes1 = e.bytes1;
      end
      EVT_CMD_DONE: begin
        k.tag = e.tag;
        k.status = e.status;
      end
      EVT_QUEUE_OVERFLOW: begin
        k.offset = e.offset;
        k.len = e.len;
      end
      default: begin
        k.flow_id = e.flow_id;
        k.status  = e.status;
      end
    endcase
    return k;
  endfunction

  // An anomaly event takes every expected one of its flow whose flags it carries, and must carry no
  // other flag
  function automatic bit match_anomaly(event_body_t s);
    bit [7:0] taken = '0;
    int matched[$];
    foreach (expected_events[i]) begin
      event_body_t w = listed_fields(expected_events[i].body);
      if (w.etype == EVT_ANOMALY && w.flow_id == s.flow_id && (w.anomalies & ~s.anomalies) == 0 &&
          (w.anomalies & ~taken) != 0) begin
        taken |= w.anomalies;
        matched.push_front(i);
      end
    end
    if (taken != s.anomalies && s.anomalies[ANOM_GAP] && !taken[ANOM_GAP] &&
        gap_flag_free.exists(s.flow_id)) begin
      gap_flag_free.delete(s.flow_id);
      taken[ANOM_GAP] = 1'b1;
    end
    if (taken != s.anomalies) return 1'b0;
    foreach (matched[i]) expected_events.delete(matched[i]);
    return 1'b1;
  endfunction

  function automatic void retry_anomalies();
    for (int i = anomalies_waiting.size() - 1; i >= 0; i--)
      if (match_anomaly(anomalies_waiting[i])) anomalies_waiting.delete(i);
  endfunction

  function automatic void check_event(event_t seen);
    event_body_t s = listed_fields(seen.body);
    last_progress = cycle;
    events_checked++;
    if (s.etype == EVT_QUEUE_OVERFLOW && overflow_events_on) begin
      overflow_event_bytes[s.offset[3:0]] += 64'(s.len);
      return;
    end
    if (s.etype == EVT_ANOMALY && !event_tolerated[EVT_ANOMALY]) begin
      if (!match_anomaly(s)) anomalies_waiting.push_back(s);
      return;
    end
    if (s.etype == EVT_MEM_ERROR && !mem_events_on) return;
    if (verbose)
      $display(
          "[%0d] event type %0d flow %08h tag %0d reason %0d status %0d anomalies %02h offset %0d len %0d",
          cycle,
          s.etype,
          s.flow_id,
          s.tag,
          s.reason,
          s.status,
          s.anomalies,
          s.offset,
          s.len
      );
    foreach (expected_events[i]) begin
      event_body_t w = listed_fields(expected_events[i].body);
      if (w.etype == s.etype && w.flow_id == s.flow_id && w.tag == s.tag && w.reason == s.reason &&
          (s.etype != EVT_MEM_ERROR || w.status == s.status)) begin
        // The model does not see queue overflow, so a gap it caused may raise the gap-sent flag
        if (overflow_ok && overflow_gaps > 0 && s.etype == EVT_FLOW_END) begin
          w.anomalies[ANOM_GAP] = s.anomalies[ANOM_GAP];
        end
        if (w != s)
          fail($sformatf(
               "event type %0d flow %08h: fields differ (seen %h, expected %h)",
               s.etype,
               s.flow_id,
               s,
               w
               ));
        expected_events.delete(i);
        return;
      end
    end
    if (!event_tolerated[s.etype])
      fail($sformatf(
           "unexpected event type %0d flow %08h tag %0d reason %0d status %0d",
           s.etype,
           s.flow_id,
           s.tag,
           s.reason,
           s.status
           ));
  endfunction

  function automatic int pending_expected();
    int n = 0;
    foreach (expected[k]) n += expected[k].size();
    return n + expected_events.size() + anomalies_waiting.size();
  endfunction

  // Checker, once per cycle between the handshake edges
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (scoreboard_on && mac[0] != null) begin
        for (int p = 0; p < 2; p++)
        while (mac[p].done.size() > 0) feed_frame(p, mac[p].done.pop_front());
        while (host.commands_done.size() > 0) feed_command(host.commands_done.pop_front());
        collect_model();
        while (host.records.size() > 0) check_record(host.records.pop_front());
        while (host.events.size() > 0) check_event(host.events.pop_front());
        if (anomalies_waiting.size() > 0 && anomaly_epoch != anomaly_epoch_tried) begin
          anomaly_epoch_tried = anomaly_epoch;
          retry_anomalies();
        end
      end else if (mac[0] != null) begin
        // Without the scoreboard, frames still free their flows and buckets for the next frame,
        // and frames taken and records seen count as progress
        for (int p = 0; p < 2; p++)
        while (mac[p].done.size() > 0) feed_frame(p, mac[p].done.pop_front(), model_fed);
        if (host.records.size() != records_unchecked) last_progress = cycle;
        records_unchecked = host.records.size();
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > watchdog_limit || cycle > max_cycles) begin
      $display(
          "watchdog: rx0 held %0d cycles, rx1 held %0d cycles, %0d records and %0d events expected",
          mac[0].hold, mac[1].hold, pending_expected() - expected_events.size(),
          expected_events.size());
      $fatal(1, "watchdog: test %s stopped making progress at cycle %0d", test_name, cycle);
    end
  end

  // Registers
  task automatic reg_write(string name, bit [31:0] value);
    int address = mly_dpi_reg(name);
    if (address < 0) $fatal(1, "no register %s", name);
    apb.write(address, value);
    last_progress = cycle;
  endtask

  task automatic reg_read(string name, output bit [31:0] value);
    int address = mly_dpi_reg(name);
    if (address < 0) $fatal(1, "no register %s", name);
    apb.read(address, value);
    last_progress = cycle;
  endtask

  task automatic counter_read(int index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    int address = mly_dpi_reg(mly_dpi_counter_name(index));
    apb.read(address, low);
    apb.read(address + 4, high);
    value = {high, low};
  endtask

  // Register write that the model mirrors
  task automatic config_write(string name, bit [31:0] value);
    reg_write(name, value);
    void'(mly_dpi_set(name, 64'(value)));
  endtask

  int unsigned mode_action = 0;
  bit mode_last_wins = 0;
  bit mode_pickup = 0;
  bit mode_csum = 1;
  bit mode_exc_malformed = 1;
  bit mode_exc_other = 1;

  task automatic write_mode();
    bit [31:0] mode = 32'(mode_action);
    if (mode_last_wins) mode |= mly_dpi_field("OVERLAP_LAST_WINS");
    if (mode_pickup) mode |= mly_dpi_field("PICKUP_EN");
    if (mode_csum) mode |= mly_dpi_field("CSUM_ENFORCE");
    if (mode_exc_malformed) mode |= mly_dpi_field("EXC_MALFORMED_EN");
    if (mode_exc_other) mode |= mly_dpi_field("EXC_OTHER_EN");
    reg_write("MODE", mode);
    void'(mly_dpi_set("DEFAULT_ACTION", 64'(mode_action)));
    void'(mly_dpi_set("OVERLAP_LAST_WINS", 64'(mode_last_wins)));
    void'(mly_dpi_set("PICKUP_EN", 64'(mode_pickup)));
    void'(mly_dpi_set("CSUM_ENFORCE", 64'(mode_csum)));
    void'(mly_dpi_set("EXC_MALFORMED_EN", 64'(mode_exc_malformed)));
    void'(mly_dpi_set("EXC_OTHER_EN", 64'(mode_exc_other)));
  endtask

  // Reset of the block and of everything that mirrors it
  // Everything that mirrors on-chip state restarts with a reset; records in flight are lost
  function automatic void reset_mirrors();
    foreach (expected[k]) skipped_expected += expected[k].size();
    expected.delete();
    expected_events.delete();
    anomalies_waiting.delete();
    gap_flag_free.delete();
    foreach (overflow_event_bytes[q]) overflow_event_bytes[q] = 0;
    overflow_skips = 0;
    overflow_start_skips = 0;
    overflow_gaps = 0;
    next_offset.delete();
    flow_inflight.delete();
    bucket_last_port.delete();
    bucket_last_end.delete();
    bucket_busy.delete();
    host.reset_credits();
    mly_dpi_reset(0);
  endfunction

  task automatic grant_credits(int beats);
    for (int q = 0; q < int'(NUM_QUEUES); q++)
      if (host.credit_auto[q]) host.give_credit(q, beats, q);
  endtask

  int table_log2 = 12;

  // A table larger than any test can initialize in simulation is initialized at table_log2 and then
  // grown to table_log2_run before the datapath is enabled. Its memory reads as zero, which is what
  // initialization writes.
  int table_log2_run = 0;
  int queue_count = 16;
  int time_shift = 4;

  // Configuration through APB and table initialization
  task automatic configure();
    bit [31:0] value;
    int polls = 0;
    reg_read("ID", value);
    if (value != 32'h4D4C5953) fail($sformatf("ID reads %h", value));
    config_write("TABLE_LOG2", 32'(table_log2));
    config_write("QUEUE_COUNT", 32'(queue_count));
    config_write("TIME_SHIFT", 32'(time_shift));
    config_write("IDLE_TIMEOUT", 32'hffff_ffff);
    config_write("CLOSED_TIMEOUT", 32'hffff_ffff);
    config_write("HOLE_TIMEOUT", 32'hffff_ffff);
    config_write("HO_TIMEOUT", 32'hffff_ffff);
    config_write("HO_SYNACK_FLOOR", 32'hffff_ffff);
    config_write("QUEUE_MARK", 32'hff);
    config_write("QUEUE_CELL_LIMIT", 32'd768);
    config_write("TOTAL_CELL_LIMIT", 32'd768);
    for (int i = 0; i < 4; i++) begin
      config_write($sformatf("H1_KEY%0d", i), 32'h1357_9bdf ^ 32'(i * 32'h0101_0101));
      config_write($sformatf("H2_KEY%0d", i), 32'h2468_ace0 ^ 32'(i * 32'h1010_1010));
    end
    if (default_byte_limit >= 0) config_write("DEFAULT_BYTE_LIMIT", 32'(default_byte_limit));
    write_mode();
    reg_write("CTRL", mly_dpi_field("INIT_START"));
    do begin
      repeat (64) @(posedge clk);
      reg_read("STATUS", value);
      polls++;
    end while ((value & mly_dpi_field(
        "INIT_DONE"
    )) == 0 && polls < 100000);
    if ((value & mly_dpi_field("INIT_DONE")) == 0) fail("table initialization never finished");
    mly_dpi_table_init();
    if (table_log2_run > 0) begin
      config_write("TABLE_LOG2", 32'(table_log2_run));
      mly_dpi_table_init();
      table_log2 = table_log2_run;
    end
    wait_inputs_idle();
    reg_write("CTRL", mly_dpi_field("DP_ENABLE"));
    void'(mly_dpi_set("DP_ENABLE", 1));
  endtask

  // Frames that end within a cycle or two of each other on different inputs may meet the merge in
  // either order, and the model cannot know which. Unless a test needs both inputs at once, a frame
  // starts only when the other input is idle, so the model sees the order of the merge.
  bit serial_ports = 1'b1;

  // Records expected and not yet seen on the fullest queue
  int pace_limit = 8;
  function automatic int fullest_queue();
    int count[NUM_QUEUES];
    int most = 0;
    foreach (count[q]) count[q] = 0;
    foreach (expected[k]) foreach (expected[k][i]) count[expected[k][i].queue_index]++;
    foreach (count[q]) if (count[q] > most) most = count[q];
    return most;
  endfunction

  // Tests that are not about overflow keep every queue well below its mark, so no record is skipped
  task automatic pace_output();
    if (pace_limit == 0) return;
    for (int waited = 0; fullest_queue() >= pace_limit; waited += 4) begin
      if (waited >= 4000) begin
        $display("note: [%0d] records stopped coming, traffic is no longer paced", cycle);
        pace_limit = 0;
        return;
      end
      repeat (4) @(negedge clk);
    end
  endtask

  // Table bucket of the frame in frame_buf, when the frame forms a flow key
  function automatic bit frame_bucket(int len, output longint unsigned bucket);
    bit [KEY_W-1:0] key;
    int unsigned h1;
    int unsigned h2;
    bucket = 0;
    if (mly_dpi_frame_key(frame_buf, len, key, h1, h2) == 0) return 1'b0;
    bucket = longint'(32'(h1 & ((32'd1 << table_log2) - 1)));
    return 1'b1;
  endfunction

  // Two frames on different inputs reach the flow table in the order of their last beats only when
  // these are at least 16 cycles apart. A frame therefore waits until every frame of its bucket on the
  // other input has ended 16 cycles ago, so the model's order is the block's for one flow and for the
  // inserts of one bucket.
  task automatic wait_cross_port(int port, longint unsigned bucket);
    longint unsigned other = bucket * 2 + longint'(32'(port ^ 1));
    while (bucket_busy.exists(other) && bucket_busy[other] > 0) @(negedge clk);
    if (!bucket_last_port.exists(bucket) || bucket_last_port[bucket] == port) return;
    while (mac[port].cycle < bucket_last_end[bucket] + CROSS_PORT_CYCLES) @(negedge clk);
  endtask

  // Traffic from the generator, one frame of a flow at a time
  task automatic send_frame(int port, int flow, int len, int gap);
    mly_frame frame = new();
    longint unsigned bucket;
    bit keyed;
    keyed = frame_bucket(len, bucket);
    for (int i = 0; i < len; i++) frame.bytes.push_back(frame_buf[i]);
    frame.gap  = gap;
    frame.flow = flow;
    if (flow >= 0) begin
      while (flow_inflight.exists(flow) && flow_inflight[flow] > 0) @(negedge clk);
      if (!flow_inflight.exists(flow)) flow_inflight[flow] = 0;
      flow_inflight[flow]++;
    end
    if (keyed) begin
      longint unsigned slot = bucket * 2 + longint'(port);
      wait_cross_port(port, bucket);
      if (!bucket_busy.exists(slot)) bucket_busy[slot] = 0;
      bucket_busy[slot]++;
    end
    while (mac[port].pending.size() >= 2) @(negedge clk);
    pace_output();
    while (serial_ports && !mac[port^1].idle_now()) @(negedge clk);
    mac[port].push(frame);
  endtask

  task automatic run_generator(longint unsigned frames, int gap_max);
    int len;
    int port;
    int flow;
    for (longint unsigned n = 0; n < frames; n++) begin
      if (mly_gen_next(frame_buf, len, port, flow) == 0) break;
      send_frame(port, flow, len, gap_max > 0 ? $urandom_range(0, gap_max) : 0);
    end
  endtask

  task automatic wait_inputs_idle();
    while (!mac[0].idle_now() || !mac[1].idle_now()) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Waits until every expected record and event came out, or until nothing moved for a while
  task automatic drain();
    longint unsigned quiet = 0;
    wait_inputs_idle();
    while (quiet < DRAIN_CYCLES && pending_expected() > 0) begin
      int seen_before = records_checked + events_checked;
      @(negedge clk);
      quiet = records_checked + events_checked == seen_before ? quiet + 1 : 0;
    end
    repeat (200) @(negedge clk);
  endtask

  function automatic bit counter_ignored(string name);
    foreach (counters_ignored[i]) if (counters_ignored[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  // +counters=N checks only the first N counters, for a build whose register block does not serve
  // the later ones yet
  task automatic check_counters();
    longint unsigned value;
    longint unsigned want;
    int count = int'(NUM_COUNTERS);
    void'($value$plusargs("counters=%d", count));
    for (int i = 0; i < count; i++) begin
      string name = mly_dpi_counter_name(i);
      if (counter_ignored(name)) continue;
      counter_read(i, value);
      if (name == "QUEUE_SKIP") want = mly_dpi_counter(i) + longint'(overflow_skips);
      else if (name == "GAP_RECORDS") want = mly_dpi_counter(i) + longint'(overflow_gaps);
      else if (name == "EVT_DROP") want = mly_dpi_counter(i) + longint'(events_dropped);
      else want = mly_dpi_counter(i);
      if (value != want) fail($sformatf("counter %s = %0d, expected %0d", name, value, want));
      else if (value != 0) $display("counter %s = %0d, as the model counts", name, value);
    end
  endtask

  task automatic finish_test();
    drain();
    // Skipped records at the end of a stream leave a gap that stays pending until the flow ends. Once
    // every flow was deleted, only skipped flow-start records may be left.
    foreach (expected[k]) begin
      while (overflow_ok && expected[k].size() > 0 && (flows_deleted ? expected[k][0].hdr.flags.flow_start :
                                                         overflow_gaps > 0)) begin
        if (verbose)
          $display(
              "note: pending at the end on queue %0d: %s",
              expected[k][0].queue_index,
              hdr_string(
                  expected[k][0].hdr
              )
          );
        note_skip(expected[k][0]);
        void'(expected[k].pop_front());
      end
      if (expected[k].size() == 0) continue;
      if (lenient[expected[k][0].queue_index]) begin
        $display("note: %0d records of stream %s skipped on a starved queue", expected[k].size(),
                 k);
        continue;
      end
      fail($sformatf(
           "%0d expected records of stream %s never came, first %s",
           expected[k].size(),
           k,
           hdr_string(
               expected[k][0].hdr
           )
           ));
    end
    retry_anomalies();
    foreach (anomalies_waiting[i])
      fail($sformatf(
           "unexpected anomaly event flow %08h flags %02h",
           anomalies_waiting[i].flow_id,
           anomalies_waiting[i].anomalies
           ));
    foreach (expected_events[i]) begin
      // Completions and query answers have room reserved in the event queue
      if (events_may_drop && !(expected_events[i].body.etype inside {EVT_QUERY, EVT_CMD_DONE})) begin
        events_dropped++;
        continue;
      end
      fail($sformatf(
           "expected event type %0d flow %08h tag %0d never came",
           expected_events[i].body.etype,
           expected_events[i].body.flow_id,
           expected_events[i].body.tag
           ));
    end
    if (overflow_events_on)
      for (int q = 0; q < int'(NUM_QUEUES); q++)
        if (overflow_event_bytes[q] != mly_dpi_queue_skipped(q))
          fail($sformatf(
               "queue-overflow events of queue %0d name %0d skipped bytes, the queue skipped %0d",
               q,
               overflow_event_bytes[q],
               mly_dpi_queue_skipped(q)
               ));
    foreach (fin_want_at[k])
      if (!fin_seen_at.exists(k) || fin_seen_at[k] != fin_want_at[k])
        fail($sformatf("stream %s: FIN expected after offset %0d", k, fin_want_at[k]));
    foreach (fin_seen_at[k])
      if (!fin_want_at.exists(k)) fail($sformatf("stream %s: FIN not expected", k));
    check_counters();
    if (host.protocol_errors != 0)
      fail($sformatf("%0d output protocol errors", host.protocol_errors));
    if (apb.slverr_count != 0) fail($sformatf("%0d APB errors", apb.slverr_count));
    $display(
        "%s: %0d records and %0d events checked, %0d records skipped at a full queue (%0d flow-start), %0d cycles",
        test_name, records_checked, events_checked, overflow_skips, overflow_start_skips, cycle);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("TEST PASSED");
    $finish;
  endtask

  function automatic void gen_defaults(int flows, int seed);
    mly_gen_config("FLOWS", flows);
    mly_gen_config("SEED", seed);
    mly_gen_config("UDP_PCT", 0);
    mly_gen_config("IPV6_PCT", 0);
    mly_gen_config("VLAN_PCT", 0);
    mly_gen_config("PICKUP", 0);
    mly_gen_config("MIN_PAYLOAD", 1);
    mly_gen_config("MAX_PAYLOAD", 1400);
    mly_gen_config("STREAM_BYTES", 4000);
    mly_gen_config("RETRANS_PCT", 0);
    mly_gen_config("DISPLACE_PCT", 0);
    mly_gen_config("ACTIVE", 16);
    mly_gen_config("FRAME_LEN", 0);
    mly_gen_config("FIN", 1);
    mly_gen_config("HANDSHAKE_FIRST", 0);
    mly_gen_config("FLOW_BASE", 0);
    mly_gen_config("WRAP", 0);
  endfunction

  // Table reads in flight on both table ports, sampled every cycle while a run measures
  bit reads_sampling = 1'b0;
  longint unsigned reads_sum = 0;
  longint unsigned reads_samples = 0;
  int unsigned reads_max = 0;

  always @(negedge clk) begin
    if (reads_sampling) begin
      int unsigned open;
      open = u_tab0_mem.rd_open + u_tab1_mem.rd_open;
      reads_sum += longint'(open);
      reads_samples++;
      if (open > reads_max) reads_max = open;
    end
  end

  `include "tb_top_tests.svh"
  `include "tb_top_ooo2.svh"
  `include "tb_top_random.svh"
  `include "tb_top_rules.svh"

  // Protocol checks at the ports
`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_n |-> !rx0_if.tready && !rx1_if.tready && !cmd_if.tready && !apb_if.pready)
  else fail("a port accepts a transfer during reset");

  assert property (@(posedge clk) !rst_n |-> !out_if.tvalid)
  else fail("o_out_tvalid is high during reset");

  assert property (@(posedge clk) !rst_n |-> !evt_if.tvalid)
  else fail("o_evt_tvalid is high during reset");

  assert property (@(posedge clk) !rst_n |-> !tab0_if.arvalid && !tab0_if.awvalid && !tab0_if.wvalid &&
                   !tab1_if.arvalid && !tab1_if.awvalid && !tab1_if.wvalid && !seg_if.arvalid &&
                   !seg_if.awvalid && !seg_if.wvalid)
  else fail("a memory request is valid during reset");

  assert property (@(posedge clk) disable iff (!rst_n) out_if.tvalid && !out_if.tready |=> out_if.tvalid &&
                   $stable(
      out_if.tdata
  ) && $stable(
      out_if.tkeep
  ) && $stable(
      out_if.tlast
  ) && $stable(
      out_if.tdest
  ) && $stable(
      out_if.tuser
  ))
  else fail("output beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) evt_if.tvalid && !evt_if.tready |=> evt_if.tvalid &&
                   $stable(
      evt_if.tdata
  ) && $stable(
      evt_if.tlast
  ))
  else fail("event beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) apb_if.psel && apb_if.penable && !apb_if.pready |=>
                   apb_if.psel && apb_if.penable)
  else fail("APB access dropped before pready");
`endif

  // Table reads by bucket, so a test can tell a cache miss from a hit
  longint unsigned bucket_read_cycle[longint unsigned];
  always @(posedge clk) begin
    if (tab0_if.arvalid && tab0_if.arready) bucket_read_cycle[64'(tab0_if.araddr)>>8] = cycle;
    if (tab1_if.arvalid && tab1_if.arready) bucket_read_cycle[64'(tab1_if.araddr)>>8] = cycle;
  end

  // Memory requests: 64-byte INCR beats within 256-byte lines, held until taken
  mly_axi_check #(.PORT(0)) u_tab0_check (.bus(tab0_if));
  mly_axi_check #(.PORT(1)) u_tab1_check (.bus(tab1_if));
  mly_axi_check #(.PORT(2)) u_seg_check (.bus(seg_if));

  // Every stream covered exactly once, at the output and at mly_reasm's return channel
  bind mly_top mly_stream_check u_stream_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_out_tvalid(o_out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tlast(o_out_tlast),
      .o_out_tuser(o_out_tuser),
      .o_evt_tvalid(o_evt_tvalid),
      .i_evt_tready(i_evt_tready),
      .o_evt_tdata(o_evt_tdata),
      .o_evt_tlast(o_evt_tlast),
      .o_rret_valid(u_reasm.o_rret_valid),
      .i_rret_ready(u_reasm.i_rret_ready),
      .o_rret(u_reasm.o_rret)
  );

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "handshake";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    verbose = $test$plusargs("verbose");
    stream_compare = $test$plusargs("stream_compare");

    mem_events_on = $test$plusargs("mem_events");
    overflow_events_on = $test$plusargs("overflow_events");
    event_tolerated[EVT_MEM_ERROR] = !mem_events_on;
    event_tolerated[EVT_QUEUE_OVERFLOW] = !overflow_events_on;
    foreach (overflow_event_bytes[q]) overflow_event_bytes[q] = 0;

    mac[0] = new(rx0_if, 0);
    mac[1] = new(rx1_if, 1);
    host = new(out_if, credit_if, cmd_if, evt_if);
    apb = new(apb_if);
    apb.init();
    mly_dpi_init();
    fork
      mac[0].run();
      mac[1].run();
      host.run();
    join_none

    repeat (8) @(posedge clk);
    #2 rst_n = 1'b1;
    run_test(test_name, seed);
  end

endmodule
