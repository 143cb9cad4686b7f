// In-flight table of the context manager. One entry per flow that is loading, live or draining, at
// index (engine, cell). The state, signatures and buckets that every lookup compares are flops. The
// parked lists (count, head, tail) are register files written only by parks, and the releaser's entry
// is followed in registers, because only the releaser takes descriptors off a list. Reference counts
// are kept by mly_ctxm_refs, so a retire takes effect one cycle after it arrives.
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

    // Signature and bucket search, compared in the next cycle and answered in the one after. The
    // mask of the entries a lookup searches comes with the compare, and the answer is the lowest
    // matching entry.
    input  logic                   i_search_valid,
    input  sig_t                   i_search_sig,
    input  bucket_t                i_search_bucket,
    input  logic    [ ENTRIES-1:0] i_search_mask,
    output logic                   o_match_any,
    output logic    [   IDX_W-1:0] o_match_idx,
    output logic    [TAB_WAYS-1:0] o_bucket_way_live,
    output logic    [ ENTRIES-1:0] o_bucket_loading,

    // Decision read
    input  logic       [IDX_W-1:0] i_rd_idx,
    output ift_state_e             o_rd_state,

    // Releaser read, loaded when the releaser takes a job
    input  logic              i_rel_load,
    input  logic              i_rel_load_valid,
    input  logic [ IDX_W-1:0] i_rel_load_idx,
    input  logic [ IDX_W-1:0] i_rel_idx,
    output logic [SLOT_W-1:0] o_rel_head,
    output logic [ CNT_W-1:0] o_rel_count,

    // Allocation, live at once on a cache hit. The next free entry takes the lookup's signature,
    // bucket and way whenever stage 4 may allocate, so only its state waits for the decision.
    input logic                i_claim,
    input logic                i_alloc_valid,
    input logic    [IDX_W-1:0] i_alloc_idx,
    input sig_t                i_alloc_sig,
    input bucket_t             i_alloc_bucket,
    input logic                i_alloc_live,
    input logic    [WAY_W-1:0] i_alloc_way,

    // Drain read
    input  logic [IDX_W-1:0] i_drn_rd_idx,
    output logic             o_drn_parked,

    // Join a live context
    input logic             i_join_valid,
    input logic [IDX_W-1:0] i_join_idx,

    // Victim ended in the cell of a loading entry
    input logic             i_victim_valid,
    input logic [IDX_W-1:0] i_victim_idx,

    // Park behind the entry, with stage 3's matched entry named one cycle ahead
    input  logic              i_p3_valid,
    input  logic [ IDX_W-1:0] i_p3_idx,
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

    // One parked descriptor leaves, and its next pointer follows a cycle later
    input logic              i_rel_valid,
    input logic [SLOT_W-1:0] i_rel_next,
    input logic              i_rel_tracked,

    // Retire of a tracked descriptor, taking effect in the next cycle
    input  logic             i_ret_valid,
    input  logic [IDX_W-1:0] i_ret_idx,
    output logic             o_ret_last,
    output logic [IDX_W-1:0] o_ret_last_idx,

    // Drain outcome
    input logic                   i_drn_valid,
    input logic       [IDX_W-1:0] i_drn_idx,
    input ift_state_e             i_drn_state,

    output logic           o_init_done,
    // Entries in use
    output logic [IDX_W:0] o_used
);

  // Packed, so that synthesis sees registers and not memories with a write port per entry
  ift_state_e [ENTRIES-1:0]                 state_r;
  logic       [ENTRIES-1:0][SIG_HALF_W-1:0] sig_hi_r;
  logic       [ENTRIES-1:0][SIG_HALF_W-1:0] sig_lo_r;
  bucket_t    [ENTRIES-1:0]                 bucket_r;
  logic       [ENTRIES-1:0][     WAY_W-1:0] way_r;
  logic       [ENTRIES-1:0]                 loc_r;

  // An entry's stored count is current only in the states that can hold parked descriptors. A
  // free, live or draining entry has none, whatever its stored count says.
  logic       [ENTRIES-1:0]                 counted;
  logic       [ENTRIES-1:0]                 drain_parked;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      counted[i] = (state_r[i] == IFT_LOADING) || (state_r[i] == IFT_RELEASING)
          || (state_r[i] == IFT_DRAIN_PARKED);
      drain_parked[i] = (state_r[i] == IFT_DRAIN_PARKED);
    end
  end

  // Search. Each group of SEARCH_GROUP entries compares against its own registered copy of the
  // signature and bucket, so no search bit drives more than a group.
  localparam int unsigned SEARCH_GROUP = 16;
  localparam int unsigned GROUPS = (ENTRIES + SEARCH_GROUP - 1) / SEARCH_GROUP;

  logic search_valid_r;
  sig_t [GROUPS-1:0] search_sig_r;
  bucket_t [GROUPS-1:0] search_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_valid_r <= 1'b0;
    end else begin
      search_valid_r <= i_search_valid;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (i_search_valid) begin
      search_sig_r <= {GROUPS{i_search_sig}};
      search_bucket_r <= {GROUPS{i_search_bucket}};
    end
  end

  // Matches are encoded within each group as they are compared, and across the groups in the next
  // cycle, so neither cycle holds a priority encoder of every entry
  localparam int unsigned GROUP_W = $clog2(SEARCH_GROUP);

  logic [ENTRIES-1:0] match;
  logic [GROUPS-1:0] group_any_r;
  logic [GROUPS-1:0][GROUP_W-1:0] group_idx_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match[i] = i_search_mask[i] && (state_r[i] != IFT_FREE)
          && (sig_hi_r[i] == search_sig_r[i/SEARCH_GROUP].hi)
          && (sig_lo_r[i] == search_sig_r[i/SEARCH_GROUP].lo);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r <= '0;
    end else if (search_valid_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_r[g] <= 1'b0;
        for (int k = 0; k < SEARCH_GROUP; k++) begin
          if ((g * SEARCH_GROUP + k < ENTRIES) && match[g*SEARCH_GROUP+k]) begin
            group_any_r[g] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (search_valid_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_idx_r[g] <= '0;
        for (int k = SEARCH_GROUP - 1; k >= 0; k--) begin
          if ((g * SEARCH_GROUP + k < ENTRIES) && match[g*SEARCH_GROUP+k]) begin
            group_idx_r[g] <= GROUP_W'(k);
          end
        end
      end
    end
  end

  always_comb begin
    o_match_any = |group_any_r;
    o_match_idx = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) begin
        o_match_idx = IDX_W'(g * SEARCH_GROUP) + IDX_W'(group_idx_r[g]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bucket_way_live <= '0;
      o_bucket_loading  <= '0;
    end else if (search_valid_r) begin
      for (int i = 0; i < ENTRIES; i++) begin
        o_bucket_loading[i] <= (state_r[i] != IFT_FREE) && !loc_r[i]
            && (bucket_r[i] == search_bucket_r[i/SEARCH_GROUP]);
      end
      for (int w = 0; w < TAB_WAYS; w++) begin
        o_bucket_way_live[w] <= 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          if ((state_r[i] != IFT_FREE) && loc_r[i]
              && (bucket_r[i] == search_bucket_r[i/SEARCH_GROUP]) && (32'(way_r[i]) == w)) begin
            o_bucket_way_live[w] <= 1'b1;
          end
        end
      end
    end
  end

  // Reads
  assign o_rd_state   = state_r[i_rd_idx];
  assign o_drn_parked = drain_parked[i_drn_rd_idx];

  // Parked lists
  logic [CNT_W-1:0] park_count;
  logic [SLOT_W-1:0] park_tail;
  logic [CNT_W-1:0] park_count_next;
  logic park_head;
  logic [CNT_W-1:0] lk_count_rd;
  logic [SLOT_W-1:0] lk_tail_rd;
  logic [1:0] write_valid_r;
  logic [1:0][IDX_W-1:0] write_idx_r;
  logic [1:0][CNT_W-1:0] write_count_r;
  logic [1:0][SLOT_W-1:0] write_slot_r;

  logic walk_valid_r;
  logic walk_count_ram_r;
  logic walk_head_ram_r;
  logic walk_counted_r;
  logic [CNT_W-1:0] walk_count_r;
  logic [CNT_W-1:0] walk_count;
  logic [CNT_W-1:0] walk_count_rd;
  logic [SLOT_W-1:0] walk_head_r;
  logic [SLOT_W-1:0] walk_head;
  logic [SLOT_W-1:0] walk_head_rd;
  logic walk_head_next_r;
  logic walk_new;
  logic walk_park;
  logic [CNT_W-1:0] walk_count_next;
  logic load_park;

  // The count and tail of a park come from the park one or two cycles back when it named the same
  // entry, else from the read that stage 3 made for its matched entry. Any other entry reached
  // through the stage 4 forwarding was joined, not parked, so it has no list. A park is onto the
  // decided entry, or onto a new entry when stage 4 allocates. Both are worked out from indices
  // known early in the cycle, and the allocation picks one at the end.
  logic found_walked;
  logic new_walked;
  logic [CNT_W-1:0] found_count;
  logic [SLOT_W-1:0] found_tail;
  logic [CNT_W-1:0] new_count;
  logic [CNT_W-1:0] found_count_next;
  logic [CNT_W-1:0] new_count_next;
  logic found_head;
  logic new_head;

  assign found_walked = walk_valid_r && (i_rd_idx == i_rel_idx);
  assign new_walked   = walk_valid_r && (i_alloc_idx == i_rel_idx);

  always_comb begin
    if (write_valid_r[0] && (write_idx_r[0] == i_rd_idx)) begin
      found_count = write_count_r[0];
      found_tail  = write_slot_r[0];
    end else if (write_valid_r[1] && (write_idx_r[1] == i_rd_idx)) begin
      found_count = write_count_r[1];
      found_tail  = write_slot_r[1];
    end else begin
      found_count = lk_count_rd;
      found_tail  = lk_tail_rd;
    end
    if (found_walked) begin
      found_count = walk_count;
    end else if (!counted[i_rd_idx]) begin
      found_count = '0;
    end
  end

  assign new_count = new_walked ? walk_count : '0;
  assign found_count_next = found_count + CNT_W'(1) - CNT_W'(found_walked && i_rel_valid);
  assign new_count_next = new_count + CNT_W'(1) - CNT_W'(new_walked && i_rel_valid);
  assign found_head = (found_count == '0)
      || (found_walked && i_rel_valid && (found_count == CNT_W'(1)));
  assign new_head = (new_count == '0) || (new_walked && i_rel_valid && (new_count == CNT_W'(1)));

  assign park_count = i_alloc_valid ? new_count : found_count;
  assign park_tail = found_tail;
  assign park_count_next = i_alloc_valid ? new_count_next : found_count_next;
  assign park_head = i_alloc_valid ? new_head : found_head;
  assign o_park_tail = park_tail;
  assign o_park_count = park_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= '0;
    end else begin
      write_valid_r <= {write_valid_r[0], i_park_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    write_idx_r   <= {write_idx_r[0], i_park_idx};
    write_count_r <= {write_count_r[0], park_count_next};
    write_slot_r  <= {write_slot_r[0], i_park_slot};
  end

  // Count and tail for stage 4, count and head for the releaser
  mly_ram_1r1w #(
      .WIDTH(CNT_W + SLOT_W),
      .DEPTH(ENTRIES)
  ) u_lk_list (
      .i_clk  (i_clk),
      .i_we   (i_park_valid),
      .i_waddr(i_park_idx),
      .i_wdata({park_count_next, i_park_slot}),
      .i_re   (i_p3_valid),
      .i_raddr(i_p3_idx),
      .o_rdata({lk_count_rd, lk_tail_rd})
  );

  mly_ram_1r1w #(
      .WIDTH(CNT_W),
      .DEPTH(ENTRIES)
  ) u_rel_count (
      .i_clk  (i_clk),
      .i_we   (i_park_valid),
      .i_waddr(i_park_idx),
      .i_wdata(park_count_next),
      .i_re   (i_rel_load_valid),
      .i_raddr(i_rel_load_idx),
      .o_rdata(walk_count_rd)
  );

  mly_ram_1r1w #(
      .WIDTH(SLOT_W),
      .DEPTH(ENTRIES)
  ) u_rel_head (
      .i_clk  (i_clk),
      .i_we   (i_park_valid && park_head),
      .i_waddr(i_park_idx),
      .i_wdata(i_park_slot),
      .i_re   (i_rel_load_valid),
      .i_raddr(i_rel_load_idx),
      .o_rdata(walk_head_rd)
  );

  // Releaser's entry. Its count and head are read from the register files in the cycle after a
  // new job is taken, and kept here from then on, so the lists in the register files fall behind
  // only for this entry.
  assign walk_new = i_rel_load && !(walk_valid_r && (i_rel_load_idx == i_rel_idx));
  assign load_park = i_park_valid
      && (i_alloc_valid ? (i_alloc_idx == i_rel_load_idx) : (i_rd_idx == i_rel_load_idx));
  assign walk_park = i_park_valid
      && (i_alloc_valid ? (i_alloc_idx == i_rel_idx) : (i_rd_idx == i_rel_idx));

  always_comb begin
    walk_count = walk_count_r;
    walk_head  = walk_head_r;
    if (walk_count_ram_r) begin
      walk_count = walk_counted_r ? walk_count_rd : '0;
    end
    if (walk_head_ram_r) begin
      walk_head = walk_head_rd;
    end else if (walk_head_next_r) begin
      walk_head = i_rel_next;
    end
  end

  assign walk_count_next = walk_count + CNT_W'(walk_park) - CNT_W'(i_rel_valid);
  assign o_rel_count = walk_count;
  assign o_rel_head = walk_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_count_ram_r <= 1'b0;
      walk_head_ram_r <= 1'b0;
      walk_head_next_r <= 1'b0;
    end else begin
      walk_valid_r <= walk_valid_r || i_rel_load;
      walk_count_ram_r <= walk_new && !load_park;
      walk_head_ram_r <= walk_new && !(load_park && park_head);
      walk_head_next_r <= !walk_new && i_rel_valid && !(walk_park && park_head);
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_new) begin
      walk_counted_r <= counted[i_rel_load_idx];
      walk_count_r   <= park_count_next;
      walk_head_r    <= i_park_slot;
    end else begin
      walk_count_r <= walk_count_next;
      walk_head_r  <= (walk_park && park_head) ? i_park_slot : walk_head;
    end
  end

  // Reference counts
  logic ret_valid;
  logic [IDX_W-1:0] ret_idx;
  logic [REF_W-1:0] ret_count;

  mly_ctxm_refs #(
      .ENTRIES(ENTRIES),
      .REF_W  (REF_W)
  ) u_refs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(o_init_done),
      .i_lk_valid (i_join_valid || (i_alloc_valid && i_alloc_live)),
      .i_lk_idx   (i_join_valid ? i_join_idx : i_alloc_idx),
      .i_rel_valid((i_rel_valid && i_rel_tracked) || i_victim_valid),
      .i_rel_idx  (i_victim_valid ? i_victim_idx : i_rel_idx),
      .i_ret_valid(i_ret_valid),
      .i_ret_idx  (i_ret_idx),
      .o_ret_valid(ret_valid),
      .o_ret_idx  (ret_idx),
      .o_ret_count(ret_count)
  );

  assign o_ret_last = ret_valid && (ret_count == REF_W'(1))
      && !(i_join_valid && (i_join_idx == ret_idx))
      && !(i_rel_valid && i_rel_tracked && (i_rel_idx == ret_idx))
      && !(i_victim_valid && (i_victim_idx == ret_idx))
      && (state_r[ret_idx] == IFT_LIVE);
  assign o_ret_last_idx = ret_idx;

  // Per-entry update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        state_r[i] <= IFT_FREE;
        loc_r[i]   <= 1'b0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic alloc;
        logic park;
        logic fill;
        logic leave;
        logic drain;
        ift_state_e state_next;

        alloc = i_alloc_valid && (32'(i_alloc_idx) == i);
        // A park onto a new entry changes no state, so only the decided entry is decoded
        park = i_park_valid && !i_alloc_valid && (32'(i_rd_idx) == i);
        fill = i_fill_valid && (32'(i_fill_idx) == i);
        leave = i_rel_valid && (32'(i_rel_idx) == i);
        drain = i_drn_valid && (32'(i_drn_idx) == i);

        state_next = state_r[i];

        // Allocation. A free entry's fields are never compared, so they are written early.
        if (i_claim && (32'(i_alloc_idx) == i)) begin
          sig_hi_r[i] <= i_alloc_sig.hi;
          sig_lo_r[i] <= i_alloc_sig.lo;
          bucket_r[i] <= i_alloc_bucket;
          way_r[i] <= i_alloc_way;
        end
        if (alloc) begin
          loc_r[i] <= i_alloc_live;
          state_next = i_alloc_live ? IFT_LIVE : IFT_LOADING;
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
        if (leave && (walk_count_next == '0)) begin
          state_next = i_rel_tracked ? IFT_LIVE : IFT_FREE;
        end

        // A park onto a live entry (its last descriptor still on the way to the engine) waits for
        // a walk of its own, and so do the descriptors behind it
        if (park && (state_r[i] == IFT_LIVE)) begin
          state_next = IFT_RELEASING;
        end
        if (park && (state_r[i] == IFT_DRAINING)) begin
          state_next = IFT_DRAIN_PARKED;
        end

        // Last reference gone
        if (o_ret_last && (32'(ret_idx) == i)) begin
          state_next = IFT_DRAINING;
        end

        if (drain) begin
          state_next = i_drn_state;
          if (i_drn_state == IFT_LOADING) begin
            loc_r[i] <= 1'b0;
          end
        end

        if (state_next == IFT_FREE) begin
          loc_r[i] <= 1'b0;
        end
        state_r[i] <= state_next;
      end
    end
  end

  // Entries in use, counted live: one allocation and up to two frees per cycle
  logic [IDX_W:0] used_r;
  logic rel_free;
  logic drn_free;

  assign rel_free = i_rel_valid && !i_rel_tracked && (walk_count == CNT_W'(1)) && !walk_park;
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

`ifndef SYNTHESIS
  // Parked lists kept whole in flops, to check what the register files and the releaser's copy
  // give out
  logic [ENTRIES-1:0][CNT_W-1:0] count_ref_r;
  logic [ENTRIES-1:0][SLOT_W-1:0] head_ref_r;
  logic [ENTRIES-1:0][SLOT_W-1:0] tail_ref_r;
  logic [SLOT_W-1:0] next_ref_r[SLOTS];
  logic [ENTRIES-1:0][REF_W-1:0] ref_ref_r;
  logic uncounted_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_ref_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        ref_ref_r[i] <= ref_ref_r[i] + REF_W'(i_join_valid && (32'(i_join_idx) == i))
            + REF_W'(i_rel_valid && i_rel_tracked && (32'(i_rel_idx) == i))
            + REF_W'(i_victim_valid && (32'(i_victim_idx) == i))
            - REF_W'(ret_valid && (32'(ret_idx) == i));
        if (i_alloc_valid && (32'(i_alloc_idx) == i)) begin
          ref_ref_r[i] <= i_alloc_live ? REF_W'(1) : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ref_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic park;
        logic leave;
        park  = i_park_valid && (32'(i_park_idx) == i);
        leave = i_rel_valid && (32'(i_rel_idx) == i);
        count_ref_r[i] <= count_ref_r[i] + CNT_W'(park) - CNT_W'(leave);
        if (i_alloc_valid && (32'(i_alloc_idx) == i)) begin
          count_ref_r[i] <= CNT_W'(park);
        end
        if (park) begin
          if (count_ref_r[i] == '0 || (leave && count_ref_r[i] == CNT_W'(1))) begin
            head_ref_r[i] <= i_park_slot;
          end else if (leave) begin
            head_ref_r[i] <= next_ref_r[head_ref_r[i]];
          end
          tail_ref_r[i] <= i_park_slot;
        end else if (leave) begin
          head_ref_r[i] <= next_ref_r[head_ref_r[i]];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park_valid && (count_ref_r[i_park_idx] != '0)
        && !(i_alloc_valid && (i_alloc_idx == i_park_idx))) begin
      next_ref_r[tail_ref_r[i_park_idx]] <= i_park_slot;
    end
  end

  always_comb begin
    uncounted_empty = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (!counted[i] && (count_ref_r[i] != '0)) begin
        uncounted_empty = 1'b0;
      end
    end
  end

  a_rel_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> o_rel_count == count_ref_r[i_rel_idx]);
  a_rel_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r && (count_ref_r[i_rel_idx] != '0) |-> o_rel_head == head_ref_r[i_rel_idx]);
  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> o_park_count == count_ref_r[i_park_idx]);
  a_park_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid && (count_ref_r[i_park_idx] != '0) |-> o_park_tail == tail_ref_r[i_park_idx]);
  a_drain_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drn_valid |-> o_drn_parked == (count_ref_r[i_drn_rd_idx] != '0));
  a_uncounted_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uncounted_empty);

  logic [ENTRIES-1:0] used_shadow;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      used_shadow[i] = (state_r[i] == IFT_FREE);
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> state_r[i_alloc_idx] == IFT_FREE);
  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_claim |-> state_r[i_alloc_idx] == IFT_FREE);
  a_alloc_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> i_claim);
  a_ref_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_valid |-> ref_ref_r[ret_idx] != '0 || (i_join_valid && i_join_idx == ret_idx))
  else $error("retire of entry %0d with no reference", ret_idx);
  a_ret_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_valid |-> ret_count == ref_ref_r[ret_idx]);
  a_alloc_unreferenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> ref_ref_r[i_alloc_idx] == '0);
  a_release_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid |-> count_ref_r[i_rel_idx] != '0);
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
    i_drn_valid |-> state_r[i_drn_idx] == IFT_DRAINING || state_r[i_drn_idx] == IFT_DRAIN_PARKED);
  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) == ENTRIES - 32'($countones(
      used_shadow
  )));
  a_park_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid |-> i_park_idx == (i_alloc_valid ? i_alloc_idx : i_rd_idx));
  a_park_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_park_valid && !(i_alloc_valid && i_alloc_idx == i_park_idx)
    |-> state_r[i_park_idx] != IFT_FREE);
`endif

endmodule
