// Frame parser of one direction. Every beat goes to the packet store as it arrives, and the first
// four beats of a frame also form a 256-byte window for the header pipeline. The checksum of the IP
// datagram is summed on the stream, and the frame's descriptor is offered eight cycles after its
// last beat.
module mly_parse
  import mly_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The parser reads dp_enable, csum_enforce and the modes a frame carries
    input  cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_rx_tvalid,
    output logic                     o_rx_tready,
    input  logic     [   DATA_W-1:0] i_rx_tdata,
    input  logic     [   KEEP_W-1:0] i_rx_tkeep,
    input  logic                     i_rx_tlast,
    input  logic     [RX_USER_W-1:0] i_rx_tuser,
    output logic                     o_ps_valid,
    input  logic                     i_ps_ready,
    output ps_wr_t                   o_ps_wr,
    input  logic     [PS_CELL_W-1:0] i_ps_cell,
    output logic                     o_desc_valid,
    input  logic                     i_desc_ready,
    output pdesc_t                   o_desc,
    output cnt_inc_t                 o_cnt_inc
);

  localparam int unsigned DESC_DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned STORE_BEATS = MAX_FRAME / BEAT_BYTES;
  localparam int unsigned WIN_BEATS = 4;
  localparam int unsigned BEAT_IDX_W = 10;
  localparam int unsigned BYTES_W = 12;
  localparam int unsigned IP_END_W = 17;
  localparam int unsigned HDR_END_W = 12;
  localparam int unsigned ADJ_W = 17;
  localparam int unsigned TOTAL_W = 28;
  localparam int unsigned CUM_W = 23;
  localparam int unsigned NUM_PERR = 17;
  localparam int unsigned META_STAGES = 7;
  localparam int unsigned SUM_STAGE = 5;
  localparam int unsigned DESC_W = $bits(pdesc_t);

  localparam cnt_e CNT_FRAMES = (PORT == 0) ? CNT_RX0_FRAMES : CNT_RX1_FRAMES;

  typedef struct packed {
    logic want;
    logic [TS_W-1:0] ts;
    logic [PS_CELL_W-1:0] store_cell;
    logic [BYTES_W-1:0] bytes;
    logic fcs_err;
    logic trunc;
    logic csum_en;
    frame_mode_t mode;
  } meta_t;

  // Input side
  logic in_frame_r;
  logic [BEAT_IDX_W-1:0] beat_r;
  logic store_r;
  logic csum_en_r;
  frame_mode_t mode_r;
  logic [TS_W-1:0] ts_r;
  logic [PS_CELL_W-1:0] cell_r;
  logic [IP_END_W-1:0] ip_end_r;
  logic wait_r;
  logic wait_en_r;
  logic wait_csum_r;
  frame_mode_t wait_mode_r;
  logic [COUNT_W-1:0] inflight_r;
  logic [COUNT_W-1:0] fifo_count;
  logic desc_push;
  logic [ARRIVAL_W-1:0] arrival_r;

  logic first;
  logic enable_first;
  logic csum_first;
  frame_mode_t mode_now;
  frame_mode_t mode_first;
  logic store_frame;
  logic store_beat;
  logic room;
  logic accept;
  logic frame_end;
  logic [DATA_W-1:0] data;
  logic [IP_END_W-1:0] ip_end_first;
  logic [IP_END_W-1:0] ip_end;

  assign first = !in_frame_r;
  // A first beat held off keeps the modes it was first offered with
  assign enable_first = wait_r ? wait_en_r : i_cfg.dp_enable;
  assign csum_first = wait_r ? wait_csum_r : i_cfg.csum_enforce;
  assign mode_first = wait_r ? wait_mode_r : mode_now;

  always_comb begin
    mode_now.default_action = i_cfg.default_action;
    mode_now.default_byte_limit = i_cfg.default_byte_limit;
    mode_now.overlap_last_wins = i_cfg.overlap_last_wins;
    mode_now.pickup_en = i_cfg.pickup_en;
    mode_now.exc_malformed_en = i_cfg.exc_malformed_en;
    mode_now.exc_other_en = i_cfg.exc_other_en;
  end
  assign store_frame = first ? enable_first : store_r;
  assign store_beat = store_frame && beat_r < BEAT_IDX_W'(STORE_BEATS);
  assign room = 32'(fifo_count) + 32'(inflight_r) < DESC_DEPTH;
  assign o_rx_tready = i_rst_n && room && (!store_beat || i_ps_ready);
  assign accept = i_rx_tvalid && o_rx_tready;
  assign frame_end = accept && i_rx_tlast;

  // Packet store write
  assign o_ps_valid = i_rst_n && i_rx_tvalid && room && store_beat;
  assign o_ps_wr.data = i_rx_tdata;
  assign o_ps_wr.sop = first;
  assign o_ps_wr.eop = i_rx_tlast || beat_r == BEAT_IDX_W'(STORE_BEATS - 1);

  // Beat bytes past TKEEP read as zero
  always_comb begin
    for (int i = 0; i < int'(KEEP_W); i++) begin
      data[8*i+:8] = i_rx_tkeep[i] ? i_rx_tdata[8*i+:8] : 8'h00;
    end
  end

  // End of the IP datagram, from the first beat
  always_comb begin
    logic [15:0] type0;
    logic [15:0] type1;
    logic [15:0] ethertype;
    logic [ 4:0] l3_start;
    logic [ 7:0] len_hi;
    logic [ 7:0] len_lo;
    type0 = {data[8*12+:8], data[8*13+:8]};
    type1 = {data[8*16+:8], data[8*17+:8]};
    if (type0 == 16'h8100 || type0 == 16'h88A8) begin
      if (type1 == 16'h8100) begin
        l3_start  = 5'd22;
        ethertype = {data[8*20+:8], data[8*21+:8]};
      end else begin
        l3_start  = 5'd18;
        ethertype = type1;
      end
    end else begin
      l3_start  = 5'd14;
      ethertype = type0;
    end
    ip_end_first = '0;
    len_hi = '0;
    len_lo = '0;
    if (ethertype == 16'h0800) begin
      len_hi = data[8*(int'(l3_start)+2)+:8];
      len_lo = data[8*(int'(l3_start)+3)+:8];
      ip_end_first = IP_END_W'(l3_start) + IP_END_W'({len_hi, len_lo});
    end else if (ethertype == 16'h86DD) begin
      len_hi = data[8*(int'(l3_start)+4)+:8];
      len_lo = data[8*(int'(l3_start)+5)+:8];
      ip_end_first = IP_END_W'(l3_start) + IP_END_W'(40) + IP_END_W'({len_hi, len_lo});
    end
  end

  assign ip_end = first ? ip_end_first : ip_end_r;

  // Frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      beat_r <= '0;
      wait_r <= 1'b0;
      wait_en_r <= 1'b0;
      wait_csum_r <= 1'b0;
      wait_mode_r <= '0;
      inflight_r <= '0;
    end else begin
      wait_r <= first && i_rx_tvalid && !o_rx_tready;
      wait_en_r <= enable_first;
      wait_csum_r <= csum_first;
      wait_mode_r <= mode_first;
      if (accept) begin
        in_frame_r <= !i_rx_tlast;
        if (i_rx_tlast) begin
          beat_r <= '0;
        end else if (beat_r != '1) begin
          beat_r <= beat_r + 1'b1;
        end
      end
      inflight_r <= inflight_r + COUNT_W'(frame_end && store_frame) - COUNT_W'(desc_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ip_end_r <= ip_end;
      if (first) begin
        store_r <= enable_first;
        csum_en_r <= csum_first;
        mode_r <= mode_first;
        ts_r <= i_rx_tuser[RX_USER_W-1:2];
        cell_r <= i_ps_cell;
      end
    end
  end

  // Header window of the first four beats
  logic [WIN_BEATS-2:0][DATA_W-1:0] win_r;
  logic [WIN_BEATS-1:0][DATA_W-1:0] snapshot;
  logic snapshot_valid;

  always_ff @(posedge i_clk) begin
    if (accept && beat_r < BEAT_IDX_W'(WIN_BEATS - 1)) begin
      win_r[beat_r[1:0]] <= data;
    end
  end

  always_comb begin
    for (int b = 0; b < int'(WIN_BEATS); b++) begin
      if (BEAT_IDX_W'(b) == beat_r) begin
        snapshot[b] = data;
      end else if (BEAT_IDX_W'(b) < beat_r) begin
        snapshot[b] = win_r[b];
      end else begin
        snapshot[b] = '0;
      end
    end
    snapshot_valid = accept && beat_r < BEAT_IDX_W'(WIN_BEATS) &&
        (i_rx_tlast || beat_r == BEAT_IDX_W'(WIN_BEATS - 1));
  end

  pdesc_t hdr_desc;
  logic hdr_valid;
  logic [NUM_PERR-1:0] hdr_flags;
  logic hdr_ip_valid;
  logic [IP_END_W-1:0] hdr_ip_end;
  logic [HDR_END_W-1:0] hdr_end;
  logic [1:0] hdr_l4_beat;
  logic hdr_csum_check;
  logic [ADJ_W-1:0] hdr_csum_adj;

  mly_parse_hdr u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (snapshot_valid),
      .i_window    (snapshot),
      .i_ip_end    (ip_end),
      .o_valid     (hdr_valid),
      .o_desc      (hdr_desc),
      .o_flags     (hdr_flags),
      .o_ip_valid  (hdr_ip_valid),
      .o_ip_end    (hdr_ip_end),
      .o_hdr_end   (hdr_end),
      .o_l4_beat   (hdr_l4_beat),
      .o_csum_check(hdr_csum_check),
      .o_csum_adj  (hdr_csum_adj)
  );

  // Stream checksum
  logic d1_valid_r;
  logic [DATA_W-1:0] d1_data_r;
  logic d1_sop_r;
  logic d1_eop_r;
  logic [BEAT_IDX_W-1:0] d1_beat_r;
  logic [IP_END_W-1:0] d1_ip_end_r;
  logic sum_valid;
  logic [TOTAL_W-1:0] sum_total;
  logic [2:0][CUM_W-1:0] sum_cum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= accept;
    end
    d1_data_r <= data;
    d1_sop_r <= first;
    d1_eop_r <= i_rx_tlast;
    d1_beat_r <= beat_r;
    d1_ip_end_r <= ip_end;
  end

  mly_parse_csum u_csum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (d1_valid_r),
      .i_data  (d1_data_r),
      .i_sop   (d1_sop_r),
      .i_eop   (d1_eop_r),
      .i_beat  (d1_beat_r),
      .i_ip_end(d1_ip_end_r),
      .o_valid (sum_valid),
      .o_total (sum_total),
      .o_cum   (sum_cum)
  );

  // Frame status from the last beat to the descriptor stages
  meta_t meta;
  logic [META_STAGES:1] meta_valid_r;
  meta_t meta_r[META_STAGES:1];

  always_comb begin
    meta.want = store_frame;
    meta.ts = first ? i_rx_tuser[RX_USER_W-1:2] : ts_r;
    meta.store_cell = first ? i_ps_cell : cell_r;
    meta.bytes = '0;
    meta.fcs_err = i_rx_tuser[0];
    meta.trunc = i_rx_tuser[1];
    meta.csum_en = first ? csum_first : csum_en_r;
    meta.mode = first ? mode_first : mode_r;
  end

  // The frame length is counted from the last beat's TKEEP one cycle later
  logic [KEEP_W-1:0] last_keep_r;
  logic [BEAT_IDX_W-1:0] last_beat_r;

  always_ff @(posedge i_clk) begin
    logic [BEAT_IDX_W+6:0] length;
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[META_STAGES-1:1], frame_end};
    end
    meta_r[1]   <= meta;
    last_keep_r <= i_rx_tkeep;
    last_beat_r <= beat_r;
    for (int s = 2; s <= int'(META_STAGES); s++) begin
      meta_r[s] <= meta_r[s-1];
    end
    length = {1'b0, last_beat_r, 6'b0} + (BEAT_IDX_W + 7)'($countones(last_keep_r));
    meta_r[2].bytes <= (length > (BEAT_IDX_W + 7)'((1 << BYTES_W) - 1)) ? '1 : BYTES_W'(length);
  end

  // Frame sum less the part before each possible L4 beat, folded to 16 bits. The beat sums are up
  // to 96 words, so we add 96 times 0xFFFF (zero in the checksum) to stay positive.
  localparam logic [TOTAL_W-1:0] FRONT_BIAS = TOTAL_W'(96 * 65535);

  logic [3:0][TOTAL_W-1:0] rest_r;
  logic [3:0][15:0] rest_folded_r;

  always_ff @(posedge i_clk) begin
    logic [16:0] half;
    rest_r[0] <= sum_total;
    for (int k = 1; k < 4; k++) begin
      rest_r[k] <= sum_total + FRONT_BIAS - TOTAL_W'(sum_cum[k-1]);
    end
    for (int k = 0; k < 4; k++) begin
      half = 17'(rest_r[k][15:0]) + 17'(rest_r[k][TOTAL_W-1:16]);
      rest_folded_r[k] <= half[15:0] + 16'(half[16]);
    end
  end

  // Descriptor stage: checksum verdict, frame-length checks and error priority
  meta_t meta_last;
  pdesc_t desc_in;
  perr_e err;
  logic [NUM_PERR-1:0] flags;

  assign meta_last = meta_r[META_STAGES];

  always_comb begin
    logic [17:0] l4_sum;
    l4_sum = 18'(rest_folded_r[hdr_l4_beat]) + 18'(hdr_csum_adj);
    flags = hdr_flags;
    flags[PERR_FCS] = meta_last.fcs_err;
    flags[PERR_TRUNC] = meta_last.trunc;
    flags[PERR_OVERSIZE] = 32'(meta_last.bytes) > MAX_FRAME;
    flags[PERR_RUNT] = meta_last.bytes < hdr_end;
    flags[PERR_IP_LEN] = hdr_flags[PERR_IP_LEN] ||
        (hdr_ip_valid && 32'(hdr_ip_end) > 32'(meta_last.bytes));
    flags[PERR_L4_CSUM] = meta_last.csum_en && hdr_csum_check &&
        l4_sum != 18'd0 && l4_sum != 18'd65535 && l4_sum != 18'd131070;
    err = PERR_NONE;
    for (int i = NUM_PERR - 1; i >= 1; i--) begin
      if (flags[i]) begin
        err = perr_e'(i);
      end
    end
    desc_in = hdr_desc;
    desc_in.port = 1'(PORT);
    desc_in.ts = meta_last.ts;
    desc_in.arrival = arrival_r;
    desc_in.store_cell = meta_last.store_cell;
    desc_in.frame_len = (32'(meta_last.bytes) > MAX_FRAME) ? FLEN_W'(MAX_FRAME) : meta_last.bytes;
    desc_in.err = err;
    desc_in.mode = meta_last.mode;
  end

  assign desc_push = meta_valid_r[META_STAGES] && meta_last.want;

  // Cycle stamp of the descriptor, so the merge can take the older frame of the two inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_r <= '0;
    end else begin
      arrival_r <= arrival_r + 1'b1;
    end
  end

  // Descriptor queue. At 16 x 665 bits it is past the flop limit, so mly_fifo keeps it in a RAM.
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is taken from the count and the frames in flight, the ready only feeds an assertion
  logic desc_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mly_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_push),
      .o_ready(desc_fifo_ready),
      .i_data (desc_in),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(fifo_count)
  );

  // Counters
  cnt_inc_t cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= '0;
      if (frame_end) begin
        cnt_r[CNT_FRAMES] <= 1'b1;
        cnt_r[CNT_RX_DISABLED] <= !store_frame;
      end
      if (desc_push && err != PERR_NONE) begin
        cnt_r[int'(CNT_RX_FCS)+int'(err)-1] <= 1'b1;
      end
    end
  end

  assign o_cnt_inc = cnt_r;

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_tready && !o_ps_valid);
  a_rx_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_tvalid && !o_rx_tready |=> i_rx_tvalid && $stable(
      i_rx_tdata
  ) && $stable(
      i_rx_tlast
  ));
  a_ps_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ps_valid && !i_ps_ready |=> o_ps_valid && $stable(
      o_ps_wr
  ));
  a_ps_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ps_valid && i_ps_ready |-> accept);
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> desc_fifo_ready);
  a_one_desc_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_end && store_frame |-> ##(META_STAGES) desc_push);
  a_desc_from_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> inflight_r != '0);
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(fifo_count) + 32'(inflight_r) <= DESC_DEPTH);
  // Header results must be fresh for every frame that reaches the descriptor stages
  logic hdr_fresh_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_fresh_r <= 1'b0;
    end else if (meta_valid_r[META_STAGES]) begin
      hdr_fresh_r <= 1'b0;
    end else if (hdr_valid) begin
      hdr_fresh_r <= 1'b1;
    end
  end
  a_hdr_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_valid_r[META_STAGES] |-> hdr_fresh_r || hdr_valid);
  a_sum_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_valid_r[SUM_STAGE] == sum_valid);
`endif

endmodule
