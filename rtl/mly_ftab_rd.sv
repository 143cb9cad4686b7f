// Flow table read return for one port. Every way read arrives as two beats in order; beat 0 is
// parked in a small RAM and beat 1 completes the record, which is compared with the entry's key.
// Hits of lookups, valid ways of walks and the old record of a replace are answered from here.
module mly_ftab_rd
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter logic PORT = 1'b0
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // AXI read data
    input  logic                                     i_r_valid,
    output logic                                     o_r_ready,
    input  axi_r_t                                   i_r,
    // Tracking entries
    input  ftab_op_e  [FT_ENTRIES-1:0]               i_op,
    input  logic      [FT_ENTRIES-1:0]               i_init,
    input  logic      [FT_ENTRIES-1:0][    TM_W-1:0] i_tag,
    input  bucket_t   [FT_ENTRIES-1:0]               i_bucket,
    input  way_t      [FT_ENTRIES-1:0]               i_way,
    input  logic      [FT_ENTRIES-1:0]               i_rd_pair,
    input  logic      [FT_ENTRIES-1:0]               i_rd_sel,
    input  logic      [FT_ENTRIES-1:0][TAB_WAYS-1:0] i_bad,
    // Key store
    input  logic                                     i_key_we,
    input  ft_idx_t                                  i_key_idx,
    input  flow_key_t                                i_key,
    // Response
    output logic                                     o_rsp_valid,
    input  logic                                     i_rsp_ready,
    output ftab_rsp_t                                o_rsp,
    // Entry updates, valid in the cycle the beat retires
    output logic                                     o_fire,
    output ft_idx_t                                  o_idx,
    output logic                                     o_last,
    input  logic                                     i_last_ready,
    output logic                                     o_hit,
    output logic                                     o_err,
    output logic                                     o_sum_half,
    output way_sum_t                                 o_sum
);

  typedef struct packed {
    logic err;
    logic [DATA_W-1:0] data;
  } beat_t;

  logic [FT_ENTRIES-1:0][1:0] beat_cnt_r;

  // Second-beat stage
  logic s_valid_r;
  ft_idx_t s_idx_r;
  logic s_half_r;
  logic s_last_r;
  logic s_err_r;
  logic [DATA_W-1:0] s_data_r;

  logic accept;
  ft_idx_t r_idx;
  logic [1:0] r_cnt;
  logic r_half;
  logic r_second;
  logic r_last;

  beat_t first_wdata;
  beat_t first_rdata;
  flow_key_t key_rdata;

  flow_rec_t rec;
  logic way_ok;
  logic way_live;
  logic match;
  way_t s_way;
  ftab_op_e s_op;
  logic need_rsp;
  logic s_fire;

  // Beat position inside the entry's read
  assign r_idx = i_r.id;
  assign r_cnt = beat_cnt_r[r_idx];
  assign r_half = i_rd_pair[r_idx] ? r_cnt[1] : i_rd_sel[r_idx];
  assign r_second = r_cnt[0];
  assign r_last = i_rd_pair[r_idx] ? (r_cnt == 2'd3) : (r_cnt == 2'd1);

  assign o_r_ready = i_rst_n && (!s_valid_r || s_fire);
  assign accept = i_r_valid && o_r_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < FT_ENTRIES; e++) begin
        beat_cnt_r[e] <= '0;
      end
    end else if (accept) begin
      beat_cnt_r[r_idx] <= r_last ? 2'd0 : r_cnt + 2'd1;
    end
  end

  // First beats
  assign first_wdata.err  = (i_r.resp != AXI_OKAY);
  assign first_wdata.data = i_r.data;

  mly_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2 * FT_ENTRIES)
  ) u_first (
      .i_clk  (i_clk),
      .i_we   (accept && !r_second),
      .i_waddr({r_idx, r_half}),
      .i_wdata(first_wdata),
      .i_re   (accept && r_second),
      .i_raddr({r_idx, r_half}),
      .o_rdata(first_rdata)
  );

  mly_ram_1r1w #(
      .WIDTH(KEY_W),
      .DEPTH(FT_ENTRIES)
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

  always_ff @(posedge i_clk) begin
    if (accept && r_second) begin
      s_idx_r  <= r_idx;
      s_half_r <= r_half;
      s_last_r <= r_last;
      s_err_r  <= (i_r.resp != AXI_OKAY);
      s_data_r <= i_r.data;
    end
  end

  // Compare
  assign rec = {s_data_r, first_rdata.data};
  assign way_ok = !s_err_r && !first_rdata.err;
  assign s_way = {PORT, s_half_r};
  assign s_op = i_op[s_idx_r];
  // A way whose last write failed reads as empty
  assign way_live = way_ok && rec.body.valid && !i_bad[s_idx_r][s_way];
  assign match = way_live && (rec.body.key == key_rdata);

  always_comb begin
    need_rsp = 1'b0;
    o_rsp = '0;
    o_rsp.op = s_op;
    o_rsp.tag = i_tag[s_idx_r];
    o_rsp.bucket = i_bucket[s_idx_r];
    o_rsp.way = s_way;
    o_rsp.rec = rec;
    if (!i_init[s_idx_r]) begin
      case (s_op)
        FOP_LOOKUP, FOP_LOOKUP_INSERT: begin
          need_rsp = match;
          o_rsp.status = FST_HIT;
        end
        FOP_WALK: begin
          need_rsp = way_live;
          o_rsp.status = FST_HIT;
        end
        FOP_REPLACE: begin
          // A free way has no victim, and a bad way is answered as a full bucket
          need_rsp = way_live && (s_way == i_way[s_idx_r]);
          o_rsp.status = FST_DONE;
        end
        default: begin
          need_rsp = 1'b0;
          o_rsp.status = FST_DONE;
        end
      endcase
    end
  end

  assign o_rsp_valid = s_valid_r && need_rsp && (!s_last_r || i_last_ready);
  assign s_fire = s_valid_r && (!need_rsp || i_rsp_ready) && (!s_last_r || i_last_ready);

  // Entry updates
  assign o_fire = s_fire;
  assign o_idx = s_idx_r;
  assign o_last = s_fire && s_last_r;
  assign o_hit = s_fire && match && (s_op == FOP_LOOKUP || s_op == FOP_LOOKUP_INSERT);
  assign o_err = s_fire && !way_ok;
  assign o_sum_half = s_half_r;
  assign o_sum = summarize(rec, way_ok);

`ifndef SYNTHESIS
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_r.last == r_last));
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> s_valid_r && $stable(
      s_idx_r
  ));
`endif

endmodule
