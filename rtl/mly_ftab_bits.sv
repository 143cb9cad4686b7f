// Hint bits of the request lane. A new lookup reads the hint array when it is taken, and its bits
// wait in a small queue until the lookup reaches I2. A woken lookup reads from I1, and its bits wait
// in a register until it leaves I1 and in another while it is in I2. Bits that wait are updated by
// every hint update taken meanwhile.
module mly_ftab_bits
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned LOG2_MAX = TAB_LOG2_MAX
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // New lookup taken, and whether one could be taken now
    input  logic            i_early,
    input  bucket_t         i_early_bucket,
    output logic            o_early_ready,
    // Woken lookup in I1, its bits in, and I1 going on
    input  logic            i_late,
    input  bucket_t         i_late_bucket,
    output logic            o_late_ready,
    input  logic            i_go,
    // Lookup in I2: a new one, one that brought its bits, and I2 going on
    input  logic            i_i2_early,
    input  logic            i_i2_late,
    input  bucket_t         i_i2_bucket,
    input  logic            i_i2_fire,
    output logic      [1:0] o_bits,
    // Updates of the completion
    input  logic            i_upd_valid,
    output logic            o_upd_ready,
    input  hint_upd_t       i_upd
);

  localparam int unsigned EARLY_DEPTH = 4;

  logic rd_ready;
  logic rd_early;
  logic rd_late;
  logic [1:0] rd_bits;
  bucket_t rd_bucket;
  logic [HINT_LATENCY-1:0] early_stage_r;
  logic [HINT_LATENCY-1:0] late_stage_r;
  logic upd_take;

  // A woken lookup reads once, ahead of new requests, which are not taken in that cycle
  logic late_sent_r;
  logic late_have_r;
  logic [1:0] late_wait_r;

  assign rd_late = i_late && !late_sent_r && rd_ready;
  assign o_early_ready = rd_ready && !rd_late;
  assign rd_early = i_early;
  assign o_late_ready = late_have_r || late_stage_r[HINT_LATENCY-1];
  assign upd_take = i_upd_valid && o_upd_ready;

  mly_ftab_hint #(
      .LOG2_MAX(LOG2_MAX)
  ) u_hint (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_en    (rd_early || rd_late),
      .i_rd_bucket(rd_late ? i_late_bucket : i_early_bucket),
      .o_rd_ready (rd_ready),
      .o_rd_bits  (rd_bits),
      .o_rd_bucket(rd_bucket),
      .i_upd_valid(i_upd_valid),
      .o_upd_ready(o_upd_ready),
      .i_upd      (i_upd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_stage_r <= '0;
      late_stage_r  <= '0;
    end else begin
      early_stage_r <= {early_stage_r[HINT_LATENCY-2:0], rd_early};
      late_stage_r  <= {late_stage_r[HINT_LATENCY-2:0], rd_late};
    end
  end

  // Bits of new lookups in arrival order
  logic [EARLY_DEPTH-1:0] early_valid_r;
  bucket_t [EARLY_DEPTH-1:0] early_bucket_r;
  logic [EARLY_DEPTH-1:0][1:0] early_bits_r;
  logic early_take;
  logic early_push;
  logic [1:0] arrival;

  assign early_take = i_i2_fire && i_i2_early;
  assign early_push = early_stage_r[HINT_LATENCY-1] && !(early_take && !early_valid_r[0]);
  assign arrival = hint_patched(rd_bits, rd_bucket, upd_take, i_upd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_valid_r <= '0;
    end else begin
      logic [EARLY_DEPTH-1:0] valid;
      valid = early_valid_r;
      if (early_take && valid[0]) begin
        valid = valid >> 1;
      end
      if (early_push) begin
        valid = {valid[EARLY_DEPTH-2:0], 1'b1};
      end
      early_valid_r <= valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bucket_t [EARLY_DEPTH-1:0] bucket;
    logic [EARLY_DEPTH-1:0][1:0] bits;
    int unsigned count;
    bucket = early_bucket_r;
    count  = 0;
    for (int k = 0; k < EARLY_DEPTH; k++) begin
      bits[k] = hint_patched(early_bits_r[k], early_bucket_r[k], upd_take, i_upd);
      count += 32'(early_valid_r[k]);
    end
    if (early_take && early_valid_r[0]) begin
      for (int k = 0; k < EARLY_DEPTH - 1; k++) begin
        bucket[k] = bucket[k+1];
        bits[k]   = bits[k+1];
      end
      count -= 1;
    end
    if (early_push) begin
      bucket[count] = rd_bucket;
      bits[count]   = arrival;
    end
    early_bucket_r <= bucket;
    early_bits_r   <= bits;
  end

  // Bits of a woken lookup, in I1 from the cycle they arrive, then in I2
  logic [1:0] late_now;
  logic [1:0] i2_late_bits_r;

  assign late_now = late_have_r ? late_wait_r : arrival;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_sent_r <= 1'b0;
      late_have_r <= 1'b0;
    end else if (i_go) begin
      late_sent_r <= 1'b0;
      late_have_r <= 1'b0;
    end else begin
      if (rd_late) begin
        late_sent_r <= 1'b1;
      end
      if (late_stage_r[HINT_LATENCY-1]) begin
        late_have_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    late_wait_r <= hint_patched(late_now, i_late_bucket, upd_take, i_upd);
    if (i_go) begin
      i2_late_bits_r <= hint_patched(late_now, i_late_bucket, upd_take, i_upd);
    end else begin
      i2_late_bits_r <= hint_patched(i2_late_bits_r, i_i2_bucket, upd_take, i_upd);
    end
  end

  always_comb begin
    if (i_i2_late) begin
      o_bits = i2_late_bits_r;
    end else if (early_valid_r[0]) begin
      o_bits = early_bits_r[0];
    end else begin
      o_bits = rd_bits;
    end
  end

`ifndef SYNTHESIS
  // A new lookup's bits are in by the time it reaches I2, and none are left over
  a_early_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_i2_early |-> early_valid_r[0] || early_stage_r[HINT_LATENCY-1]);
  a_early_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    early_push |-> !early_valid_r[EARLY_DEPTH-1] || (early_take && early_valid_r[0]));
  a_early_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_early |-> o_early_ready);
  // A woken lookup goes on only with its bits, and its read is the only one in flight
  a_late_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && i_late |-> o_late_ready);
  a_late_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_stage_r[HINT_LATENCY-1] |-> late_sent_r && !late_have_r);
`endif

endmodule
