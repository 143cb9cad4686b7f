// Flow table read return for one port. Every way read arrives as two beats in order; beat 0 is
// parked in a small RAM and beat 1 completes the record, which is compared with the entry's key.
// Hits of lookups, valid ways of walks and the old record of a replace are answered from here.
// The channel ends in a beat register, with a skid register behind it, so the port sees only
// registers, and the entry RAMs are read at the ID of each beat as it is taken in. A beat 1 that
// waits for its answer keeps the data read for it, because the RAMs skip the reads meanwhile.
module mly_ftab_rd
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter logic PORT = 1'b0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // AXI read data
    input  logic                           i_r_valid,
    output logic                           o_r_ready,
    input  axi_r_t                         i_r,
    // Read commands queued for this port, and writes of the request descriptors and bad bits
    input  logic                           i_ar_we,
    input  axi_a_t                         i_ar,
    input  logic                           i_desc_we,
    input  table_idx_t                     i_desc_idx,
    input  ft_desc_t                       i_desc,
    input  logic                           i_bad_we,
    input  table_idx_t                     i_bad_idx,
    input  logic       [     TAB_WAYS-1:0] i_bad,
    // Lookups that read beside a write-back still in flight
    input  logic       [TABLE_ENTRIES-1:0] i_lk_wait,
    // Key store
    input  logic                           i_key_we,
    input  table_idx_t                     i_key_idx,
    input  flow_key_t                      i_key,
    // Response
    output logic                           o_rsp_valid,
    input  logic                           i_rsp_ready,
    output ftab_rsp_t                      o_rsp,
    // Entry updates, valid in the cycle the beat retires
    output logic                           o_fire,
    output ft_idx_t                        o_idx,
    output logic                           o_last,
    input  logic                           i_last_ready,
    output logic                           o_hit,
    output logic                           o_rehit,
    output logic                           o_err,
    output logic                           o_sum_half,
    output way_sum_t                       o_sum
);

  typedef struct packed {
    logic err;
    logic [DATA_W-1:0] data;
  } beat_t;

  // Only request entries read, and the phase of each is cleared by reset
  logic [TABLE_ENTRIES-1:0] phase_r;

  // Beat and skid registers
  logic beat_valid_r;
  axi_r_t beat_r;
  logic skid_valid_r;
  axi_r_t skid_r;
  logic accept;
  logic beat_free;
  table_idx_t read_idx;

  // Beat in the beat register
  table_idx_t b_idx;
  logic b_second;
  logic b_first;
  beat_t b_beat;

  // Second-beat stage, the beat register holding beat 1 of a way
  logic s_valid;
  ft_idx_t s_idx;
  logic s_last;

  flow_key_t key_rdata;

  flow_rec_t rec;
  logic way_ok;
  logic way_live;
  logic match;
  way_t s_way;
  ftab_op_e s_op;
  logic need_rsp;
  ftab_rsp_t s_rsp;
  logic s_fire;
  logic s_half;

  // The port drives registers only. A beat that comes while the beat register stalls waits in the
  // skid register, and the port is not ready while one waits there.
  assign o_r_ready = i_rst_n && !skid_valid_r;
  assign accept = i_r_valid && o_r_ready;
  assign beat_free = !beat_valid_r || !b_second || s_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (beat_free) begin
        beat_valid_r <= skid_valid_r || accept;
      end
      skid_valid_r <= !beat_free && (skid_valid_r || accept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!skid_valid_r) begin
      skid_r <= i_r;
    end
    if (beat_free) begin
      beat_r <= skid_valid_r ? skid_r : i_r;
    end
  end

  // The entry RAMs and files are read at the entry that the beat register takes next. The address
  // comes from registers and the port alone, and only the read enable waits for the answer of the
  // beat in the beat register, to keep that late signal off the macros' address pins.
  assign read_idx = skid_valid_r ? skid_r.id[TABLE_IDX_W-1:0] : i_r.id[TABLE_IDX_W-1:0];

  // Beats of one ID arrive in order, beat 0 and beat 1 of each way in turn, so one phase bit per
  // ID tells them apart. Beat 1 of a pair read is the lower way unless it is the last beat.
  assign b_idx = beat_r.id[TABLE_IDX_W-1:0];
  assign b_second = phase_r[b_idx];
  assign b_first = beat_valid_r && !b_second;
  assign b_beat.err = (beat_r.resp != AXI_OKAY);
  assign b_beat.data = beat_r.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (beat_valid_r && beat_free) begin
      phase_r[b_idx] <= !b_second;
    end
  end

  // Beat 0 goes from the beat register into a RAM by entry, where beat 1 of its way takes it
  // before beat 2 of a pair read is written. A beat 1 that follows in the very next cycle read the
  // RAM in the cycle of the write, so it takes beat 0 from a copy of the last one written, for as
  // long as it waits.
  logic first_new_r;
  table_idx_t first_idx_r;
  beat_t first_beat_r;
  beat_t first_rdata;
  logic s_forward;
  beat_t s_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_new_r <= 1'b0;
    end else if (beat_free) begin
      first_new_r <= b_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_first) begin
      first_idx_r  <= b_idx;
      first_beat_r <= b_beat;
    end
  end

  mly_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(TABLE_ENTRIES)
  ) u_first (
      .i_clk  (i_clk),
      .i_we   (b_first),
      .i_waddr(b_idx),
      .i_wdata(b_beat),
      .i_re   (beat_free),
      .i_raddr(read_idx),
      .o_rdata(first_rdata)
  );

  assign s_forward = first_new_r && (first_idx_r == b_idx);
  assign s_first   = s_forward ? first_beat_r : first_rdata;

  mly_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_key (
      .i_clk  (i_clk),
      .i_we   (i_key_we),
      .i_waddr(i_key_idx),
      .i_wdata(i_key),
      .i_re   (beat_free),
      .i_raddr(read_idx),
      .o_rdata(key_rdata)
  );

  assign s_valid = beat_valid_r && b_second;
  assign s_idx   = {1'b0, b_idx};
  assign s_last  = beat_r.last;

  // Fields of the entry in the second-beat stage
  /* verilator lint_off UNUSEDSIGNAL */
  // The home way is not needed on return
  ft_desc_t s_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAB_WAYS-1:0] s_bad;

  // Shape of the entry's read on this port, taken from its read command
  typedef struct packed {
    logic pair;
    logic upper;
  } shape_t;

  shape_t ar_shape;
  shape_t s_shape;

  assign ar_shape.pair  = (i_ar.len == AXI_LEN_W'(3));
  assign ar_shape.upper = i_ar.addr[WAY_SHIFT];

  mly_ftab_rf #(
      .WIDTH($bits(shape_t)),
      .DEPTH(TABLE_ENTRIES)
  ) u_shape (
      .i_clk  (i_clk),
      .i_we   (i_ar_we),
      .i_waddr(i_ar.id[TABLE_IDX_W-1:0]),
      .i_wdata(ar_shape),
      .i_re   (beat_free),
      .i_raddr(read_idx),
      .o_rdata(s_shape)
  );

  mly_ftab_desc #(
      .WB(1'b0)
  ) u_desc (
      .i_clk     (i_clk),
      .i_req_we  (i_desc_we),
      .i_req_idx (i_desc_idx),
      .i_req_desc(i_desc),
      .i_wb_we   (1'b0),
      .i_wb_idx  ('0),
      .i_wb_desc ('0),
      .i_re      (beat_free),
      .i_raddr   ({1'b0, read_idx}),
      .o_desc    (s_desc)
  );

  mly_ftab_rf #(
      .WIDTH(TAB_WAYS),
      .DEPTH(TABLE_ENTRIES)
  ) u_bad (
      .i_clk  (i_clk),
      .i_we   (i_bad_we),
      .i_waddr(i_bad_idx),
      .i_wdata(i_bad),
      .i_re   (beat_free),
      .i_raddr(read_idx),
      .o_rdata(s_bad)
  );

  // Compare
  assign rec = {beat_r.data, s_first.data};
  assign way_ok = !b_beat.err && !s_first.err;
  assign s_half = s_shape.pair ? s_last : s_shape.upper;
  assign s_way = {PORT, s_half};
  assign s_op = s_desc.op;
  // A way whose last write failed reads as empty
  assign way_live = way_ok && rec.body.valid && !s_bad[s_way];
  assign match = way_live && (rec.body.key == key_rdata);

  always_comb begin
    need_rsp = 1'b0;
    s_rsp = '0;
    s_rsp.op = s_op;
    s_rsp.tag = s_desc.tag;
    s_rsp.bucket = s_desc.bucket;
    s_rsp.way = s_way;
    s_rsp.rec = rec;
    if (!s_desc.init) begin
      case (s_op)
        FOP_LOOKUP, FOP_LOOKUP_INSERT: begin
          need_rsp = match;
          s_rsp.status = FST_HIT;
        end
        FOP_WALK: begin
          need_rsp = way_live;
          s_rsp.status = FST_HIT;
        end
        FOP_REPLACE: begin
          // A free way has no victim, and a bad way is answered as a full bucket
          need_rsp = way_live && (s_way == s_desc.way);
          s_rsp.status = FST_DONE;
        end
        default: begin
          need_rsp = 1'b0;
          s_rsp.status = FST_DONE;
        end
      endcase
    end
  end

  // A hit of a lookup that reads beside a write-back must not be answered before the write-back.
  // It waits in the hold register until the write-back has finished, and a second such hit while
  // the register is taken is dropped and read again.
  logic hold_r;
  logic hold_go_r;
  table_idx_t hold_idx_r;
  ftab_rsp_t hold_rsp_r;
  logic hold_offer;
  logic s_beside;
  logic s_hit;

  assign s_hit = match && (s_op == FOP_LOOKUP || s_op == FOP_LOOKUP_INSERT);
  assign s_beside = s_hit && i_lk_wait[b_idx];
  assign hold_offer = hold_r && (hold_go_r || !i_lk_wait[hold_idx_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_go_r <= 1'b0;
    end else if (hold_offer && i_rsp_ready) begin
      hold_r <= 1'b0;
      hold_go_r <= 1'b0;
    end else if (s_fire && s_beside && !hold_r) begin
      hold_r <= 1'b1;
    end else begin
      hold_go_r <= hold_offer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_fire && s_beside && !hold_r) begin
      hold_idx_r <= b_idx;
      hold_rsp_r <= s_rsp;
    end
  end

  assign o_rsp = hold_offer ? hold_rsp_r : s_rsp;
  assign o_rsp_valid = hold_offer || (s_valid && need_rsp && !s_beside && (!s_last || i_last_ready));
  assign s_fire = s_valid && (!need_rsp || s_beside || (i_rsp_ready && !hold_offer)) &&
      (!s_last || i_last_ready);

  // Entry updates
  assign o_fire = s_fire;
  assign o_idx = s_idx;
  assign o_last = s_fire && s_last;
  assign o_hit = s_fire && s_hit && !(s_beside && hold_r);
  assign o_rehit = s_fire && s_beside && hold_r;
  assign o_err = s_fire && !way_ok;
  assign o_sum_half = s_half;
  assign o_sum = summarize(rec, way_ok);

`ifndef SYNTHESIS
  // Beat count of each ID, to check the last flag against the read command
  logic [TABLE_ENTRIES-1:0][1:0] beat_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_cnt_r <= '0;
    end else if (beat_valid_r && beat_free) begin
      beat_cnt_r[b_idx] <= beat_r.last ? 2'd0 : beat_cnt_r[b_idx] + 2'd1;
    end
  end

  a_r_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!accept || !i_r.id[TABLE_IDX_W]) && (!i_ar_we || !i_ar.id[TABLE_IDX_W]));
  // The last flag must end the burst that the read command asked for
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !beat_valid_r || ((b_second == beat_cnt_r[b_idx][0]) &&
    (s_last == (b_second && (!s_shape.pair || beat_cnt_r[b_idx] == 2'd3)))));
  // Only a stalled beat 1 fills the skid register
  a_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> s_valid);
  // The key RAM gets no bypass, so a key must not change under a read that waits
  a_key_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(beat_valid_r && !beat_free && i_key_we && i_key_idx == b_idx));
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r && s_forward |-> b_second);
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !hold_offer && !i_rsp_ready |=> s_valid && $stable(
      s_idx
  ));
`endif

endmodule
