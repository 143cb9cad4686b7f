// Proof harness of the flow table's two-place request queue
module fv_ftab_inq
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter bit REGISTERED_READY = 1'b1
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_valid,
    input ftab_req_t i_req,
    input older_t    i_older,
    input logic      i_other_left,
    input logic      i_pop,
    input logic      i_watch
);

  logic ready;
  logic valid;
  ftab_req_t req;
  older_t older;
  logic [1:0] place_valid;
  bucket_t [1:0] place_bucket;

  mly_ftab_inq #(
      .REGISTERED_READY(REGISTERED_READY)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .o_ready       (ready),
      .i_req         (i_req),
      .i_older       (i_older),
      .i_other_left  (i_other_left),
      .o_valid       (valid),
      .i_pop         (i_pop),
      .o_req         (req),
      .o_older       (older),
      .o_place_valid (place_valid),
      .o_place_bucket(place_bucket)
  );

  logic push;
  logic pop;

  assign push = i_valid && ready;
  assign pop  = i_pop && valid;

  // Places held, and one watched operation with the places ahead of it. The solver picks the
  // watched operation with i_watch, so every operation is covered. Its count of older operations
  // of the other channel drops by one for each that leaves, down to zero.
  logic [1:0] held_r;
  logic watch_r;
  logic ahead_r;
  ftab_req_t watch_req_r;
  older_t watch_older_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      watch_r <= 1'b0;
      ahead_r <= 1'b0;
    end else begin
      held_r <= held_r + 2'(push) - 2'(pop);
      if (watch_r) begin
        if (pop) begin
          if (!ahead_r) watch_r <= 1'b0;
          else ahead_r <= 1'b0;
        end
      end else if (push && i_watch) begin
        watch_r <= 1'b1;
        ahead_r <= (held_r - 2'(pop)) != '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watch_r && push && i_watch) begin
      watch_req_r   <= i_req;
      watch_older_r <= i_older;
    end else begin
      watch_older_r <= watch_older_r - older_t'(i_other_left && watch_older_r != '0);
    end
  end

  // The proof starts in reset
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // The properties
  always_comb begin
    if (i_rst_n) begin
      a_held : assert (held_r <= 2'd2);
      a_places : assert (place_valid == (held_r == 2'd0 ? 2'b00 : held_r == 2'd1 ? 2'b01 : 2'b11));
      a_valid : assert (valid == (held_r != '0));
      a_ready : assert (ready == (held_r != 2'd2 || (!REGISTERED_READY && i_pop)));
      a_watched_inside : assert (!watch_r || 2'(ahead_r) < held_r);
      a_watched_order : assert (!(watch_r && !ahead_r) || req == watch_req_r);
      a_watched_older : assert (!(watch_r && !ahead_r) || older == watch_older_r);
      a_watched_bucket : assert (!watch_r || place_bucket[ahead_r] == watch_req_r.bucket);
    end
  end

  // Strengthening for the induction: the second place holds the watched operation's count too
  always_comb begin
    if (i_rst_n && watch_r && ahead_r) begin
      assert (dut.req_r[1] == watch_req_r);
      assert (dut.older_r[1] == watch_older_r);
    end
  end

endmodule
