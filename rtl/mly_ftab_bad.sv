// Flow table places whose last write failed, kept in a small CAM of buckets until a write or delete
// succeeds, and ways whose directory may be stale, kept until a directory write succeeds. When the
// CAM has no room for a mark, the bucket is marked in a bucket filter instead, whose buckets read
// with every way bad until the next table initialization.
module mly_ftab_bad
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned ENTRIES = BAD_ENTRIES,
    parameter int unsigned FILTER  = BAD_FILTER
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear_all,
    // Bad ways of a request's bucket and of a write-back's bucket, from the current contents
    input  bucket_t                i_query_bucket,
    output logic    [TAB_WAYS-1:0] o_query_bad,
    output logic                   o_query_marked,
    input  bucket_t                i_wb_bucket,
    output logic    [TAB_WAYS-1:0] o_wb_bad,
    // Mark or release ways of one bucket
    input  logic                   i_upd_valid,
    input  bucket_t                i_upd_bucket,
    input  bad_upd_t               i_upd,
    // A mark that found the CAM full, and whether that ever happened since initialization
    output logic                   o_overflow,
    output logic                   o_full_seen
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned FILTER_W = $clog2(FILTER);

  logic [ENTRIES-1:0] valid_r;
  bucket_t [ENTRIES-1:0] bucket_r;
  logic [ENTRIES-1:0][TAB_WAYS-1:0] ways_r;
  logic [ENTRIES-1:0][TAB_WAYS-1:0] dirs_r;
  logic [FILTER-1:0] filter_r;
  logic full_seen_r;

  logic [ENTRIES-1:0] upd_hit;
  logic [ENTRIES-1:0] free_onehot;
  logic [IDX_W-1:0] free_idx;
  logic full;
  logic take;
  logic upd_set;
  logic [TAB_WAYS-1:0] place_next;
  logic [TAB_WAYS-1:0] dir_next;

  // Queries
  function automatic logic [TAB_WAYS-1:0] query(bucket_t bucket);
    logic [TAB_WAYS-1:0] ways;
    ways = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && bucket_r[e] == bucket) begin
        ways = ways | ways_r[e];
      end
    end
    if (filter_r[bucket[FILTER_W-1:0]]) begin
      ways = '1;
    end
    return ways;
  endfunction

  assign o_query_bad = query(i_query_bucket);
  assign o_wb_bad = query(i_wb_bucket);

  always_comb begin
    o_query_marked = filter_r[i_query_bucket[FILTER_W-1:0]];
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && bucket_r[e] == i_query_bucket) begin
        o_query_marked = 1'b1;
      end
    end
  end

  // Update
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      upd_hit[e] = valid_r[e] && bucket_r[e] == i_upd_bucket;
    end
  end

  assign free_onehot = ~valid_r & (valid_r + 1'b1);
  assign full = (valid_r == '1);

  always_comb begin
    free_idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_onehot[e]) begin
        free_idx = free_idx | IDX_W'(e);
      end
    end
  end

  // Marks of the hit entry after the update, or of a new entry
  always_comb begin
    place_next = '0;
    dir_next = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (upd_hit[e]) begin
        place_next = ways_r[e];
        dir_next = dirs_r[e];
      end
    end
    place_next = (place_next & ~i_upd.place_clr) | i_upd.place_set;
    dir_next = (dir_next & ~i_upd.dir_clr) | i_upd.dir_set;
  end

  // A bucket in the filter is bad and marked whole already, so a mark for it needs no entry
  assign upd_set = ((i_upd.place_set != '0) || (i_upd.dir_set != '0)) &&
      !filter_r[i_upd_bucket[FILTER_W-1:0]];
  assign take = i_upd_valid && upd_set && (upd_hit == '0) && !full;
  assign o_overflow = i_upd_valid && upd_set && (upd_hit == '0) && full;
  assign o_full_seen = full_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      filter_r <= '0;
      full_seen_r <= 1'b0;
    end else if (i_clear_all) begin
      valid_r <= '0;
      filter_r <= '0;
      full_seen_r <= 1'b0;
    end else if (i_upd_valid) begin
      if (take) begin
        valid_r[free_idx] <= 1'b1;
      end else if (o_overflow) begin
        filter_r[i_upd_bucket[FILTER_W-1:0]] <= 1'b1;
        full_seen_r <= 1'b1;
      end else begin
        for (int e = 0; e < ENTRIES; e++) begin
          if (upd_hit[e] && place_next == '0 && dir_next == '0) begin
            valid_r[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      bucket_r[free_idx] <= i_upd_bucket;
      ways_r[free_idx]   <= place_next;
      dirs_r[free_idx]   <= dir_next;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_upd_valid && upd_hit[e]) begin
        ways_r[e] <= place_next;
        dirs_r[e] <= dir_next;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(upd_hit) <= 1);
  a_no_empty_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && place_next == '0 && dir_next == '0));
  a_set_or_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> (i_upd.place_set & i_upd.place_clr) == '0 && (i_upd.dir_set & i_upd.dir_clr) == '0);
`endif

endmodule
