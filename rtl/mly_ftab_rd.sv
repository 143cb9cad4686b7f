// Flow table read return for one port. Every way read arrives as two beats in order; beat 0 is
// parked in a small RAM and beat 1 completes the record, which is compared with the entry's key.
// Hits of lookups, valid ways of walks and the old record of a replace are answered from here.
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

  // Only request entries read, and beat counts are cleared by reset
  logic [TABLE_ENTRIES-1:0][1:0] beat_cnt_r;

  // Second-beat stage
  logic s_valid_r;
  ft_idx_t s_idx_r;
  logic s_pos_r;
  logic s_last_r;
  logic s_err_r;
  logic [DATA_W-1:0] s_data_r;

  logic accept;
  table_idx_t r_idx;
  logic [1:0] r_cnt;
  logic r_second;
  logic r_last;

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

  // Beat position inside the entry's read. Which way a one-way read returns is known only in the
  // second-beat stage, so beat 0 is parked by its position in the burst.
  assign r_idx = i_r.id[TABLE_IDX_W-1:0];
  assign r_cnt = beat_cnt_r[r_idx];
  assign r_second = r_cnt[0];
  assign r_last = i_r.last;

  assign o_r_ready = i_rst_n && (!s_valid_r || s_fire);
  assign accept = i_r_valid && o_r_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        beat_cnt_r[e] <= '0;
      end
    end else if (accept) begin
      beat_cnt_r[r_idx] <= r_last ? 2'd0 : r_cnt + 2'd1;
    end
  end

  // First beats. The last one taken waits in a register and is written from there, so the RAM's
  // write port comes from registers. A second beat that comes in the very next cycle reads before
  // that write and takes its first beat from the register. The RAM of each position is read every
  // cycle at the ID on the port, and the second-beat stage keeps the first beat it got while it
  // stalls.
  logic first_r;
  logic first_new_r;
  table_idx_t first_idx_r;
  logic first_pos_r;
  beat_t first_beat_r;
  beat_t [1:0] first_rdata;
  logic s_new_r;
  logic s_forward_r;
  beat_t s_first_hold_r;
  beat_t s_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (accept && !r_second) begin
      first_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !r_second) begin
      first_idx_r <= r_idx;
      first_pos_r <= r_cnt[1];
      first_beat_r.err <= (i_r.resp != AXI_OKAY);
      first_beat_r.data <= i_r.data;
    end
  end

  for (genvar pos = 0; pos < 2; pos++) begin : g_first
    mly_ram_1r1w #(
        .WIDTH($bits(beat_t)),
        .DEPTH(TABLE_ENTRIES)
    ) u_first (
        .i_clk  (i_clk),
        .i_we   (first_r && (first_pos_r == pos[0])),
        .i_waddr(first_idx_r),
        .i_wdata(first_beat_r),
        .i_re   (1'b1),
        .i_raddr(r_idx),
        .o_rdata(first_rdata[pos])
    );
  end

  always_ff @(posedge i_clk) begin
    first_new_r <= accept && !r_second;
    s_new_r <= accept && r_second;
    s_forward_r <= first_new_r && (first_idx_r == r_idx) && (first_pos_r == r_cnt[1]);
    s_first_hold_r <= s_first;
  end

  always_comb begin
    if (!s_new_r) begin
      s_first = s_first_hold_r;
    end else if (s_forward_r) begin
      s_first = first_beat_r;
    end else begin
      s_first = first_rdata[s_pos_r];
    end
  end

  mly_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(TABLE_ENTRIES)
  ) u_key (
      .i_clk  (i_clk),
      .i_we   (i_key_we),
      .i_waddr(i_key_idx),
      .i_wdata(i_key),
      .i_re   (accept && r_second),
      .i_raddr(r_idx),
      .o_rdata(key_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (o_r_ready) begin
      s_valid_r <= accept && r_second;
    end
  end

  // Fields of the entry in the second-beat stage
  ft_idx_t s_idx_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // The home way is not needed on return
  ft_desc_t s_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAB_WAYS-1:0] s_bad;

  assign s_idx_next = (accept && r_second) ? {1'b0, r_idx} : s_idx_r;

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
      .i_raddr(s_idx_next[TABLE_IDX_W-1:0]),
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
      .i_raddr   (s_idx_next),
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
      .i_raddr(s_idx_next[TABLE_IDX_W-1:0]),
      .o_rdata(s_bad)
  );

  always_ff @(posedge i_clk) begin
    if (accept && r_second) begin
      s_idx_r  <= {1'b0, r_idx};
      s_pos_r  <= r_cnt[1];
      s_last_r <= r_last;
      s_err_r  <= (i_r.resp != AXI_OKAY);
      s_data_r <= i_r.data;
    end
  end

  // Compare
  assign rec = {s_data_r, s_first.data};
  assign way_ok = !s_err_r && !s_first.err;
  assign s_half = s_shape.pair ? s_pos_r : s_shape.upper;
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
  assign s_beside = s_hit && i_lk_wait[s_idx_r[TABLE_IDX_W-1:0]];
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
      hold_idx_r <= s_idx_r[TABLE_IDX_W-1:0];
      hold_rsp_r <= s_rsp;
    end
  end

  assign o_rsp = hold_offer ? hold_rsp_r : s_rsp;
  assign o_rsp_valid = hold_offer || (s_valid_r && need_rsp && !s_beside && (!s_last_r || i_last_ready));
  assign s_fire = s_valid_r && (!need_rsp || s_beside || (i_rsp_ready && !hold_offer)) &&
      (!s_last_r || i_last_ready);

  // Entry updates
  assign o_fire = s_fire;
  assign o_idx = s_idx_r;
  assign o_last = s_fire && s_last_r;
  assign o_hit = s_fire && s_hit && !(s_beside && hold_r);
  assign o_rehit = s_fire && s_beside && hold_r;
  assign o_err = s_fire && !way_ok;
  assign o_sum_half = s_half;
  assign o_sum = summarize(rec, way_ok);

`ifndef SYNTHESIS
  a_r_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!accept || !i_r.id[TABLE_IDX_W]) && (!i_ar_we || !i_ar.id[TABLE_IDX_W]));
  // The last flag must end the burst that the read command asked for
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!accept || r_second || !i_r.last) &&
    (!s_valid_r || s_last_r == (!s_shape.pair || s_pos_r)));
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !hold_offer && !i_rsp_ready |=> s_valid_r && $stable(
      s_idx_r
  ));
`endif

endmodule
