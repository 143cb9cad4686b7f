// In-flight table of the context manager. One entry per flow that is loading, live or draining, at
// index (engine, cell). The signature CAM and every per-entry field are flops, so a lookup reads the
// current state in the cycle it decides. Each command names one entry, and commands on the same entry
// in one cycle are merged (a join and a retire cancel, a park during the last leave keeps the list).
module mly_ctxm_ift
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter  int unsigned ENTRIES = IFT_ENTRIES,
    parameter  int unsigned SLOTS   = TM_SLOTS,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned CNT_W   = $clog2(SLOTS + 1),
    localparam int unsigned REF_W   = CNT_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Signature and bucket search, answered one cycle later
    input  logic                   i_search_valid,
    input  sig_t                   i_search_sig,
    input  bucket_t                i_search_bucket,
    output logic    [ ENTRIES-1:0] o_match,
    output logic    [TAB_WAYS-1:0] o_bucket_way_live,
    output logic    [ ENTRIES-1:0] o_bucket_loading,

    // Decision read
    input  logic       [IDX_W-1:0] i_rd_idx,
    output ift_state_e             o_rd_state,

    // Releaser read
    input  logic [ IDX_W-1:0] i_rel_idx,
    output logic [SLOT_W-1:0] o_rel_head,
    output logic [ CNT_W-1:0] o_rel_count,

    // Allocation, live at once on a cache hit
    input logic                i_alloc_valid,
    input logic    [IDX_W-1:0] i_alloc_idx,
    input sig_t                i_alloc_sig,
    input bucket_t             i_alloc_bucket,
    input logic                i_alloc_live,
    input logic    [WAY_W-1:0] i_alloc_way,

    // Drain read
    input  logic [IDX_W-1:0] i_drn_rd_idx,
    output logic [CNT_W-1:0] o_drn_count,

    // Join a live context
    input logic             i_join_valid,
    input logic [IDX_W-1:0] i_join_idx,

    // Victim ended in the cell of a loading entry
    input logic             i_victim_valid,
    input logic [IDX_W-1:0] i_victim_idx,

    // Park behind the entry
    input  logic              i_park_valid,
    input  logic [ IDX_W-1:0] i_park_idx,
    input  logic [SLOT_W-1:0] i_park_slot,
    output logic [SLOT_W-1:0] o_park_tail,
    output logic [ CNT_W-1:0] o_park_count,

    // Record or outcome arrived, start releasing
    input logic             i_fill_valid,
    input logic [IDX_W-1:0] i_fill_idx,
    input logic             i_fill_loc_valid,
    input logic [WAY_W-1:0] i_fill_way,

    // One parked descriptor leaves
    input logic              i_rel_valid,
    input logic [SLOT_W-1:0] i_rel_next,
    input logic              i_rel_tracked,

    // Retire of a tracked descriptor
    input  logic             i_ret_valid,
    input  logic [IDX_W-1:0] i_ret_idx,
    output logic             o_ret_last,

    // Drain outcome
    input logic                   i_drn_valid,
    input logic       [IDX_W-1:0] i_drn_idx,
    input ift_state_e             i_drn_state,

    // Entries in use
    output logic [IDX_W:0] o_used
);

  // Packed, so that synthesis sees registers and not memories with a write port per entry
  ift_state_e [ENTRIES-1:0]                 state_r;
  logic       [ENTRIES-1:0][SIG_HALF_W-1:0] sig_hi_r;
  logic       [ENTRIES-1:0][SIG_HALF_W-1:0] sig_lo_r;
  logic       [ENTRIES-1:0][     REF_W-1:0] ref_r;
  logic       [ENTRIES-1:0][     CNT_W-1:0] count_r;
  logic       [ENTRIES-1:0][    SLOT_W-1:0] head_r;
  logic       [ENTRIES-1:0][    SLOT_W-1:0] tail_r;
  bucket_t    [ENTRIES-1:0]                 bucket_r;
  logic       [ENTRIES-1:0][     WAY_W-1:0] way_r;
  logic       [ENTRIES-1:0]                 loc_r;

  // Search
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_match <= '0;
      o_bucket_way_live <= '0;
      o_bucket_loading <= '0;
    end else if (i_search_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        o_match[i] <= (state_r[i] != IFT_FREE) && (sig_hi_r[i] == i_search_sig.hi)
            && (sig_lo_r[i] == i_search_sig.lo);
        o_bucket_loading[i] <= (state_r[i] != IFT_FREE) && !loc_r[i]
            && (bucket_r[i] == i_search_bucket);
      end
      for (int w = 0; w < TAB_WAYS; w++) begin
        o_bucket_way_live[w] <= 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          if ((state_r[i] != IFT_FREE) && loc_r[i] && (bucket_r[i] == i_search_bucket)
              && (32'(way_r[i]) == w)) begin
            o_bucket_way_live[w] <= 1'b1;
          end
        end
      end
    end
  end

  // Reads
  assign o_rd_state = state_r[i_rd_idx];
  assign o_rel_head = head_r[i_rel_idx];
  assign o_rel_count = count_r[i_rel_idx];
  assign o_drn_count = count_r[i_drn_rd_idx];

  assign o_ret_last = i_ret_valid && (ref_r[i_ret_idx] == REF_W'(1))
      && !(i_join_valid && (i_join_idx == i_ret_idx))
      && !(i_rel_valid && i_rel_tracked && (i_rel_idx == i_ret_idx))
      && !(i_victim_valid && (i_victim_idx == i_ret_idx))
      && (state_r[i_ret_idx] == IFT_LIVE);

  // Per-entry update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        state_r[i] <= IFT_FREE;
        ref_r[i]   <= '0;
        count_r[i] <= '0;
        loc_r[i]   <= 1'b0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic alloc;
        logic join_live;
        logic victim;
        logic park;
        logic fill;
        logic leave;
        logic retire;
        logic drain;
        logic [REF_W-1:0] ref_next;
        logic [CNT_W-1:0] count_next;
        ift_state_e state_next;

        alloc = i_alloc_valid && (32'(i_alloc_idx) == i);
        join_live = i_join_valid && (32'(i_join_idx) == i);
        victim = i_victim_valid && (32'(i_victim_idx) == i);
        park = i_park_valid && (32'(i_park_idx) == i);
        fill = i_fill_valid && (32'(i_fill_idx) == i);
        leave = i_rel_valid && (32'(i_rel_idx) == i);
        retire = i_ret_valid && (32'(i_ret_idx) == i);
        drain = i_drn_valid && (32'(i_drn_idx) == i);

        state_next = state_r[i];
        ref_next = ref_r[i] + REF_W'(join_live) + REF_W'(leave && i_rel_tracked) + REF_W'(victim)
            - REF_W'(retire);
        count_next = count_r[i] + CNT_W'(park) - CNT_W'(leave);

        // Allocation
        if (alloc) begin
          sig_hi_r[i] <= i_alloc_sig.hi;
          sig_lo_r[i] <= i_alloc_sig.lo;
          bucket_r[i] <= i_alloc_bucket;
          way_r[i] <= i_alloc_way;
          loc_r[i] <= i_alloc_live;
          state_next = i_alloc_live ? IFT_LIVE : IFT_LOADING;
          ref_next   = i_alloc_live ? REF_W'(1) : '0;
          count_next = CNT_W'(park);
        end

        // Outcome of the table
        if (fill) begin
          state_next = IFT_RELEASING;
          if (i_fill_loc_valid) begin
            loc_r[i] <= 1'b1;
            way_r[i] <= i_fill_way;
          end
        end

        // Last parked descriptor gone
        if (leave && (count_next == '0)) begin
          state_next = i_rel_tracked ? IFT_LIVE : IFT_FREE;
        end

        // A park onto a live entry (its last descriptor still on the way to the engine) waits for
        // a walk of its own, and so do the descriptors behind it
        if (park && (state_r[i] == IFT_LIVE)) begin
          state_next = IFT_RELEASING;
        end

        // Last reference gone
        if (retire && (ref_next == '0) && (state_r[i] == IFT_LIVE)) begin
          state_next = IFT_DRAINING;
        end

        if (drain) begin
          state_next = i_drn_state;
          if (i_drn_state == IFT_LOADING) begin
            loc_r[i] <= 1'b0;
          end
        end

        // Parked list
        if (park) begin
          if (count_r[i] == '0 || (leave && count_r[i] == CNT_W'(1))) begin
            head_r[i] <= i_park_slot;
          end else if (leave) begin
            head_r[i] <= i_rel_next;
          end
          tail_r[i] <= i_park_slot;
        end else if (leave) begin
          head_r[i] <= i_rel_next;
        end

        if (state_next == IFT_FREE) begin
          loc_r[i] <= 1'b0;
        end
        state_r[i] <= state_next;
        ref_r[i]   <= ref_next;
        count_r[i] <= count_next;
      end
    end
  end

  // Entries in use, counted live: one allocation and up to two frees per cycle
  logic [IDX_W:0] used_r;
  logic rel_free;
  logic drn_free;

  assign rel_free = i_rel_valid && !i_rel_tracked && (count_r[i_rel_idx] == CNT_W'(1))
      && !(i_park_valid && (i_park_idx == i_rel_idx));
  assign drn_free = i_drn_valid && (i_drn_state == IFT_FREE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + (IDX_W + 1)'(i_alloc_valid) - (IDX_W + 1)'(rel_free)
          - (IDX_W + 1)'(drn_free);
    end
  end

  assign o_used = used_r;

  assign o_park_tail = tail_r[i_park_idx];
  assign o_park_count = count_r[i_park_idx];

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] used_shadow;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      used_shadow[i] = (state_r[i] == IFT_FREE);
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> state_r[i_alloc_idx] == IFT_FREE);
  a_ref_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid |-> ref_r[i_ret_idx] != '0 || (i_join_valid && i_join_idx == i_ret_idx))
  else $error("retire of entry %0d with no reference", i_ret_idx);
  a_release_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid |-> count_r[i_rel_idx] != '0);
  a_join_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_join_valid |-> state_r[i_join_idx] == IFT_LIVE);
  a_victim_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_valid |-> state_r[i_victim_idx] == IFT_LOADING);
  a_fill_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> state_r[i_fill_idx] == IFT_LOADING);
  a_drain_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drn_valid |-> state_r[i_drn_idx] == IFT_DRAINING);
  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) == ENTRIES - 32'($countones(
      used_shadow
  )));
  a_park_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid && !(i_alloc_valid && i_alloc_idx == i_park_idx)
    |-> state_r[i_park_idx] != IFT_FREE);
`endif

endmodule
