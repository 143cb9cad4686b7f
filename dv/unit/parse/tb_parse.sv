// Unit testbench of mly_parse: frames and expected fields from dv/tests/cases/parse_frames.txt
module tb_parse;
  import mly_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned LATENCY = 8;
  localparam int unsigned WATCHDOG_IDLE = 20000;
  localparam int unsigned WATCHDOG_TOTAL = 3000000;

  class frame_c;
    int fcs;
    int trunc;
    int dp_en;
    int csum_en;
    frame_mode_t mode;
    int len;
    byte unsigned data[];
    logic [TS_W-1:0] ts;
    logic [4:0] err_en;
    logic [4:0] err_dis;
    logic [1:0] vlan_count;
    logic [11:0] vid;
    logic ipv6;
    logic [127:0] src;
    logic [127:0] dst;
    logic [7:0] proto;
    logic [15:0] sport;
    logic [15:0] dport;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0] flags;
    logic [15:0] window;
    logic mss_valid;
    logic [15:0] mss;
    logic ws_valid;
    logic [3:0] ws;
    logic sack_ok;
    logic ts_valid;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [11:0] l4_offset;
    logic [11:0] pl_offset;
    logic [15:0] pl_len;
    logic [11:0] frame_len;
    logic [PS_CELL_W-1:0] store_cell;
    longint last_cycle;

    function int beats();
      return (len + 63) / 64;
    endfunction
  endclass

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic rx_tvalid;
  logic rx_tready;
  logic [DATA_W-1:0] rx_tdata;
  logic [KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic [RX_USER_W-1:0] rx_tuser;
  logic ps_valid;
  logic ps_ready;
  ps_wr_t ps_wr;
  logic [PS_CELL_W-1:0] ps_cell;
  logic desc_valid;
  logic desc_ready;
  pdesc_t desc;
  cnt_inc_t cnt_inc;

  always #1 clk = !clk;

  mly_parse #(
      .PORT(PORT)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_rx_tvalid (rx_tvalid),
      .o_rx_tready (rx_tready),
      .i_rx_tdata  (rx_tdata),
      .i_rx_tkeep  (rx_tkeep),
      .i_rx_tlast  (rx_tlast),
      .i_rx_tuser  (rx_tuser),
      .o_ps_valid  (ps_valid),
      .i_ps_ready  (ps_ready),
      .o_ps_wr     (ps_wr),
      .i_ps_cell   (ps_cell),
      .o_desc_valid(desc_valid),
      .i_desc_ready(desc_ready),
      .o_desc      (desc),
      .o_cnt_inc   (cnt_inc)
  );

  // Test settings
  string test_name;
  string case_file;
  int seed;
  int idle_pct;
  int ps_ready_pct;
  int desc_ready_pct;
  int reset_gap;
  int dp_toggle;
  int cfg_noise;
  logic check_latency;
  int one_beat_only;
  int passes;
  frame_c all_frames[$];
  frame_c frames[$];
  int errors = 0;

  function automatic string perr_name(int code);
    perr_e e;
    e = perr_e'(code);
    return e.name();
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int hexval(byte c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    return int'(c) - int'("A") + 10;
  endfunction

  task automatic load_cases();
    int fd;
    string line;
    string hex;
    int n;
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", case_file);
    while (!$feof(
        fd
    )) begin
      frame_c f;
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 8 || line[0] == "#") continue;
      f = new();
      n = $sscanf(
          line,
          "%d %d %d %d %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f.fcs,
          f.trunc,
          f.dp_en,
          f.len,
          hex,
          f.err_en,
          f.err_dis,
          f.vlan_count,
          f.vid,
          f.ipv6,
          f.src,
          f.dst,
          f.proto,
          f.sport,
          f.dport,
          f.seq,
          f.ack,
          f.flags,
          f.window,
          f.mss_valid,
          f.mss,
          f.ws_valid,
          f.ws,
          f.sack_ok,
          f.ts_valid,
          f.tsval,
          f.tsecr,
          f.l4_offset,
          f.pl_offset,
          f.pl_len,
          f.frame_len
      );
      if (n != 31 || hex.len() != 2 * f.len)
        $fatal(1, "bad case line %0d: %s", all_frames.size(), line);
      f.data = new[f.len];
      for (int i = 0; i < f.len; i++) begin
        f.data[i] = byte'(16 * hexval(hex[2*i]) + hexval(hex[2*i+1]));
      end
      f.dst = final_destination(f);
      all_frames.push_back(f);
    end
    $fclose(fd);
  endtask

  function automatic int frame_byte(frame_c f, int index);
    return (index < f.len && index < 256) ? int'(f.data[index]) : 0;
  endfunction

  // The flow key takes the final destination: the last routing header of type 0, 2 or 4 with
  // segments left and at least one address, among the first eight extension headers that end
  // within the first 256 bytes. Written from the interface document, apart from the case file.
  function automatic logic [127:0] final_destination(frame_c f);
    int start = 14;
    int next_header;
    int pos;
    int final_at = -1;
    if (frame_byte(f, 12) * 256 + frame_byte(f, 13) inside {16'h8100, 16'h88A8}) begin
      start = 18;
      if (frame_byte(f, 16) * 256 + frame_byte(f, 17) == 16'h8100) start = 22;
    end
    if (frame_byte(f, start - 2) * 256 + frame_byte(f, start - 1) != 16'h86DD) return f.dst;
    if (frame_byte(f, start) / 16 != 6) return f.dst;
    next_header = frame_byte(f, start + 6);
    pos = start + 40;
    for (int count = 0; count < 8 && next_header inside {0, 43, 60}; count++) begin
      int length = 8 * (frame_byte(f, pos + 1) + 1);
      int kind = frame_byte(f, pos + 2);
      int addresses = frame_byte(f, pos + 1) / 2;
      if (pos + length > 256) break;
      if (next_header == 43 && frame_byte(f, pos + 3) != 0 && addresses > 0 && kind inside {0, 2, 4})
        final_at = (kind == 4) ? pos + 8 : pos + 8 + 16 * (addresses - 1);
      next_header = frame_byte(f, pos);
      pos += length;
    end
    if (final_at < 0) return f.dst;
    final_destination = '0;
    for (int i = 0; i < 16; i++) final_destination[127-8*i-:8] = 8'(frame_byte(f, final_at + i));
  endfunction

  function automatic frame_c copy_frame(frame_c src);
    frame_c f = new src;
    return f;
  endfunction

  // Test lists
  task automatic build_list();
    case (test_name)
      "directed": begin
        idle_pct = 0;
        ps_ready_pct = 100;
        desc_ready_pct = 100;
        passes = 2;
      end
      "minimum": begin
        idle_pct = 0;
        ps_ready_pct = 100;
        desc_ready_pct = 100;
        passes = 4;
        one_beat_only = 1;
      end
      "backpressure": begin
        idle_pct = 20;
        ps_ready_pct = 60;
        desc_ready_pct = 40;
        passes = 1;
      end
      "descstall": begin
        idle_pct = 0;
        ps_ready_pct = 100;
        desc_ready_pct = 5;
        passes = 1;
        one_beat_only = 1;
      end
      "reset": begin
        idle_pct = 10;
        ps_ready_pct = 80;
        desc_ready_pct = 70;
        passes = 2;
        reset_gap = 300;
      end
      "disable": begin
        idle_pct = 5;
        ps_ready_pct = 70;
        desc_ready_pct = 70;
        passes = 1;
        dp_toggle = 1;
        cfg_noise = 1;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int p = 0; p < passes; p++) begin
      foreach (all_frames[i]) begin
        frame_c f;
        if (one_beat_only != 0 && all_frames[i].len > 64) continue;
        f = copy_frame(all_frames[i]);
        if (test_name == "directed") f.csum_en = int'(p == 0);
        else f.csum_en = int'($urandom_range(1, 0));
        if (dp_toggle != 0) f.dp_en = int'($urandom_range(1, 0));
        f.ts   = {$urandom(), $urandom()};
        f.mode = random_mode();
        frames.push_back(f);
      end
    end
  endtask

  function automatic frame_mode_t random_mode();
    frame_mode_t m;
    m = $bits(frame_mode_t)'($urandom());
    return m;
  endfunction

  task automatic set_mode(frame_mode_t m);
    cfg.default_action <= m.default_action;
    cfg.default_byte_limit <= m.default_byte_limit;
    cfg.overlap_last_wins <= m.overlap_last_wins;
    cfg.pickup_en <= m.pickup_en;
    cfg.exc_malformed_en <= m.exc_malformed_en;
    cfg.exc_other_en <= m.exc_other_en;
  endtask

  // Driver, with the reset control in the same block so a frame can start right after reset
  int drive_index = 0;
  int drive_beat = 0;
  longint cycle = 0;
  int reset_timer = 0;
  int resets = 0;
  int lost = 0;
  logic started = 1'b0;

  task automatic put_beat(frame_c f, int b);
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
    data = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    keep = '0;
    for (int i = 0; i < 64; i++) begin
      if (64 * b + i < f.len) begin
        data[8*i+:8] = f.data[64*b+i];
        keep[i] = 1'b1;
      end
    end
    last = (b == f.beats() - 1);
    rx_tvalid <= 1'b1;
    rx_tdata  <= data;
    rx_tkeep  <= keep;
    rx_tlast  <= last;
    rx_tuser  <= {f.ts, last ? 1'(f.trunc) : 1'($urandom()), last ? 1'(f.fcs) : 1'($urandom())};
    // Only the values offered with the first beat count for the frame
    if (b == 0 || cfg_noise == 0) begin
      cfg.dp_enable <= 1'(f.dp_en);
      cfg.csum_enforce <= 1'(f.csum_en);
      set_mode(f.mode);
    end else begin
      cfg.dp_enable <= 1'($urandom());
      cfg.csum_enforce <= 1'($urandom());
      set_mode(random_mode());
    end
  endtask

  always @(posedge clk) begin
    logic rst_next;
    cycle <= cycle + 1;
    rst_next = rst_n;
    if (started) begin
      if (reset_gap != 0) begin
        if (reset_timer > 0) begin
          reset_timer <= reset_timer - 1;
        end else if (rst_n) begin
          rst_next = 1'b0;
          reset_timer <= $urandom_range(3, 1);
          resets <= resets + 1;
        end else begin
          rst_next = 1'b1;
          reset_timer <= $urandom_range(2 * reset_gap, 20);
        end
      end else begin
        rst_next = 1'b1;
      end
    end
    rst_n <= rst_next;

    if (!started) begin
      rx_tvalid <= 1'b0;
    end else if (!rst_n || !rst_next) begin
      // The frame in progress is cut and the next one waits at the input
      if (drive_beat != 0 || (rx_tvalid && rx_tready)) begin
        drive_index = drive_index + 1;
      end
      drive_beat = 0;
      if (drive_index < frames.size()) begin
        put_beat(frames[drive_index], 0);
      end else begin
        rx_tvalid <= 1'b0;
      end
    end else begin
      if (rx_tvalid && rx_tready) begin
        if (rx_tlast) begin
          drive_index = drive_index + 1;
          drive_beat  = 0;
        end else begin
          drive_beat = drive_beat + 1;
        end
      end
      if (rx_tvalid && !rx_tready) begin
        if (cfg_noise != 0) begin
          cfg.dp_enable <= 1'($urandom());
          cfg.csum_enforce <= 1'($urandom());
          set_mode(random_mode());
        end
      end else if (drive_index < frames.size() && $urandom_range(99, 0) >= idle_pct) begin
        put_beat(frames[drive_index], drive_beat);
      end else begin
        rx_tvalid <= 1'b0;
      end
    end
    ps_ready   <= ($urandom_range(99, 0) < ps_ready_pct);
    desc_ready <= ($urandom_range(99, 0) < desc_ready_pct);
  end

  // Monitor
  frame_c expected[$];
  frame_c current;
  int beat_in = 0;
  int stalls = 0;
  int frames_in = 0;
  int disabled_in = 0;
  int descs_out = 0;
  int cnt_seen[NUM_COUNTERS];
  int class_out[32];
  longint last_progress = 0;
  logic rst_prev = 1'b0;
  int cuts = 0;
  int starts_after_reset = 0;
  int queue_stalls = 0;
  int store_stalls = 0;

  // A pulse is counted when it was registered outside reset. Before the first reset the counter
  // register holds its random initial value.
  always @(posedge clk) begin
    for (int i = 0; i < int'(NUM_COUNTERS); i++) begin
      if ((rst_n || rst_prev) && cnt_inc[i]) cnt_seen[i]++;
    end
    rst_prev <= rst_n;
    if (!rst_n) begin
      if (ps_valid || rx_tready) fail("input or store active in reset");
      if (beat_in != 0) cuts++;
      lost += expected.size();
      expected.delete();
      beat_in = 0;
    end else begin
      // Input and store
      if (rx_tvalid && !rx_tready && ps_ready_pct == 100 && desc_ready_pct == 100) stalls++;
      if (rx_tvalid && !rx_tready && ps_ready) queue_stalls++;
      if (rx_tvalid && !rx_tready && !ps_ready) store_stalls++;
      if (rx_tvalid && rx_tready && !rst_prev && beat_in == 0) starts_after_reset++;
      if (rx_tvalid && rx_tready) begin
        logic want_store;
        last_progress = cycle;
        if (beat_in == 0) begin
          current = frames[drive_index];
          current.store_cell = ps_cell;
        end
        want_store = current.dp_en != 0 && beat_in < 32;
        if (ps_valid != want_store)
          fail($sformatf("store write %0d for beat %0d", ps_valid, beat_in));
        if (want_store) begin
          if (ps_wr.sop != (beat_in == 0)) fail("sop");
          if (ps_wr.eop != (rx_tlast || beat_in == 31)) fail("eop");
          for (int i = 0; i < 64; i++) begin
            if (64 * beat_in + i < current.len && ps_wr.data[8*i+:8] != current.data[64*beat_in+i])
              fail($sformatf("stored byte %0d of beat %0d", i, beat_in));
          end
        end
        if (rx_tlast) begin
          if (beat_in != current.beats() - 1) fail("beat count");
          frames_in++;
          if (current.dp_en != 0) begin
            current.last_cycle = cycle;
            expected.push_back(current);
          end else begin
            disabled_in++;
          end
          beat_in = 0;
        end else begin
          beat_in++;
        end
      end else if (ps_valid && ps_ready) begin
        fail("store write without an input beat");
      end

      // Descriptors
      if (desc_valid && desc_ready) begin
        frame_c f;
        logic [4:0] err;
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail("descriptor without a frame");
        end else begin
          f   = expected.pop_front();
          err = (f.csum_en != 0) ? f.err_en : f.err_dis;
          descs_out++;
          class_out[err]++;
          if (check_latency && cycle - f.last_cycle != longint'(LATENCY))
            fail($sformatf("latency %0d", cycle - f.last_cycle));
          if (desc.port != 1'(PORT)) fail("port");
          if (desc.ts != f.ts) fail("ts");
          if (desc.mode != f.mode) fail($sformatf("modes %h, entered with %h", desc.mode, f.mode));
          if (desc.store_cell != f.store_cell) fail("store_cell");
          if (desc.frame_len != f.frame_len)
            fail($sformatf("frame_len %0d/%0d", desc.frame_len, f.frame_len));
          if (desc.err != perr_e'(err))
            fail($sformatf(
                 "frame %0d: err %s, expected %s", descs_out, desc.err.name(), perr_name(int'(err))
                 ));
          if (desc.vlan_count != f.vlan_count || desc.vid != f.vid) fail("vlan");
          if (desc.ipv6 != f.ipv6 || desc.src_addr != f.src || desc.dst_addr != f.dst)
            fail("addresses");
          if (desc.proto != f.proto) fail($sformatf("proto %0d/%0d", desc.proto, f.proto));
          if (desc.sport != f.sport || desc.dport != f.dport) fail("ports");
          if (desc.seq != f.seq || desc.ack != f.ack || desc.flags != f.flags || desc.window != f.window)
            fail("tcp fields");
          if (desc.opts.mss_valid != f.mss_valid || desc.opts.mss != f.mss) fail("mss");
          if (desc.opts.ws_valid != f.ws_valid || desc.opts.ws != f.ws) fail("window scale");
          if (desc.opts.sack_ok != f.sack_ok) fail("sack permitted");
          if (desc.opts.ts_valid != f.ts_valid || desc.opts.tsval != f.tsval || desc.opts.tsecr != f.tsecr)
            fail("timestamps");
          if (desc.l4_offset != f.l4_offset)
            fail($sformatf("l4_offset %0d/%0d", desc.l4_offset, f.l4_offset));
          if (desc.pl_offset != f.pl_offset || desc.pl_len != f.pl_len)
            fail($sformatf(
                 "payload %0d+%0d / %0d+%0d", desc.pl_offset, desc.pl_len, f.pl_offset, f.pl_len));
        end
      end
    end
    if (cycle - last_progress > longint'(WATCHDOG_IDLE))
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_IDLE);
    if (cycle > longint'(WATCHDOG_TOTAL)) $fatal(1, "watchdog: run too long");
  end

  // Counter check
  task automatic check_counters();
    int frames_cnt;
    frames_cnt = (PORT == 0) ? cnt_seen[CNT_RX0_FRAMES] : cnt_seen[CNT_RX1_FRAMES];
    if (frames_cnt != frames_in)
      fail($sformatf("frame counter %0d, %0d frames", frames_cnt, frames_in));
    if (cnt_seen[(PORT==0)?CNT_RX1_FRAMES : CNT_RX0_FRAMES] != 0) fail("other port's counter");
    if (cnt_seen[CNT_RX_DISABLED] != disabled_in) fail("disabled counter");
    for (int e = 1; e <= int'(PERR_PROTO); e++) begin
      int seen;
      seen = cnt_seen[int'(CNT_RX_FCS)+e-1];
      if (resets == 0 && seen != class_out[e])
        fail($sformatf("%s counter %0d, %0d descriptors", perr_name(e), seen, class_out[e]));
      if (resets != 0 && (seen < class_out[e] || seen > class_out[e] + lost))
        fail($sformatf("%s counter %0d out of range", perr_name(e), seen));
    end
    for (int i = int'(CNT_RX_DISABLED) + 1; i < int'(NUM_COUNTERS); i++) begin
      if (cnt_seen[i] != 0) fail("foreign counter");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", case_file)) case_file = "../../../dv/tests/cases";
    case_file = {case_file, "/parse_frames.txt"};
    void'($urandom(seed));
    cfg = '0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = 1'b0;
    rx_tuser = '0;
    ps_ready = 1'b1;
    desc_ready = 1'b1;
    ps_cell = '0;
    load_cases();
    build_list();
    check_latency = (desc_ready_pct == 100);
    $display("test %s: %0d frames", test_name, frames.size());
    repeat (5) @(posedge clk);
    started = 1'b1;
    wait (drive_index >= frames.size());
    repeat (200) @(posedge clk);
    desc_ready_pct = 100;
    repeat (100) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d descriptors missing", expected.size()));
    if (test_name == "directed" || test_name == "minimum") begin
      if (stalls != 0) fail($sformatf("input held off %0d cycles without back-pressure", stalls));
    end
    check_counters();
    $display(
        "cut frames %0d, starts in the first cycle after reset %0d, held off by store %0d, by queue %0d",
        cuts, starts_after_reset, store_stalls, queue_stalls);
    if (test_name == "reset" && (cuts == 0 || starts_after_reset == 0))
      fail("reset cases not reached");
    if (test_name == "descstall" && queue_stalls == 0) fail("descriptor queue never filled");
    if (test_name == "backpressure" && store_stalls == 0) fail("store never held off");
    $display("frames in %0d, descriptors %0d, disabled %0d, resets %0d, lost %0d, cycles %0d",
             frames_in, descs_out, disabled_in, resets, lost, cycle);
    if (descs_out == 0) fail("no descriptors checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Store cell numbers
  always @(posedge clk) begin
    if (ps_valid && ps_ready) ps_cell <= ps_cell + 1'b1;
  end

endmodule
