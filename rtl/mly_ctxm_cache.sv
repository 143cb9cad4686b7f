// Write-back context cache, set-associative on the bucket index. A hit moves the record out of the
// cache (the line is invalidated when the lookup decides), so a record is either here or in an engine.
// A fill takes a free way or the set's round-robin victim, whose record is read in the cycle the new
// one is written and comes out on the evict port three cycles later. Each way has its own record RAM,
// so a take and an evicting fill read in the same cycle, and a fill whose victim way is being taken
// elsewhere evicts the next way instead. Tags and records sit in RAMs fed from registered copies of
// their inputs, so every read returns three cycles after it is issued.
module mly_ctxm_cache
  import mly_pkg::*;
  import mly_ctxm_pkg::*;
#(
    parameter int unsigned SETS = CACHE_SETS,
    parameter int unsigned WAYS = CACHE_WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W_C = $clog2(WAYS),
    localparam int unsigned LOC_W = $bits(loc_t)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag read in stage 1, compare in stage 4 (the p1 names are of the compare stage)
    input  logic                  i_lk_valid,
    input  logic      [SET_W-1:0] i_lk_set,
    input  flow_key_t             i_p1_key,
    output logic      [ WAYS-1:0] o_p1_hit,
    output logic      [ WAYS-1:0] o_p1_valid,
    output loc_t      [ WAYS-1:0] o_p1_loc,

    // Take a line out in stage 4, record three cycles later. Stage 4 may take only when it holds a
    // lookup.
    input  logic                    i_take_maybe,
    input  logic                    i_take_valid,
    input  logic      [  SET_W-1:0] i_take_set,
    input  logic      [WAY_W_C-1:0] i_take_way,
    output flow_rec_t               o_take_rec,

    // Fill from a drain, its set given a cycle ahead
    input  logic                  i_fill_next_load,
    input  logic      [SET_W-1:0] i_fill_next_set,
    output logic                  o_fill_hold,
    input  logic                  i_fill_valid,
    input  logic      [SET_W-1:0] i_fill_set,
    input  flow_key_t             i_fill_key,
    input  loc_t                  i_fill_loc,
    input  flow_rec_t             i_fill_rec,
    output logic                  o_fill_evicts,

    // Victim of the fill three cycles back, and evictions still on their way
    output logic            o_evict_valid,
    output flow_rec_t       o_evict_rec,
    output loc_t            o_evict_loc,
    output logic      [1:0] o_evict_pending,

    // Age walk read, served when the record port is idle
    input  logic                    i_walk_valid,
    output logic                    o_walk_ready,
    input  logic      [  SET_W-1:0] i_walk_set,
    input  logic      [WAY_W_C-1:0] i_walk_way,
    output logic                    o_walk_rvalid,
    output logic                    o_walk_live,
    output flow_id_t                o_walk_id,
    output flow_rec_t               o_walk_rec
);

  localparam int unsigned TAG_W = KEY_W + LOC_W;
  localparam int unsigned DATA_W_C = REC_W + LOC_W;

  typedef struct packed {
    flow_key_t key;
    loc_t loc;
  } tag_t;

  logic [WAYS-1:0][SETS-1:0] valid_r;
  logic [SETS-1:0][WAY_W_C-1:0] victim_r;
  logic [SET_W-1:0] set_r;
  logic [WAYS-1:0] valid_bits_r;
  logic [WAYS-1:0][TAG_W-1:0] tag_rd;
  logic [WAYS-1:0] fill_free;
  logic [WAY_W_C-1:0] fill_way;
  logic fill_evicts;
  logic [2:0] evict_r;
  logic [WAYS-1:0][DATA_W_C-1:0] data_rd;
  logic [WAYS-1:0] data_re;
  logic [WAYS-1:0][SET_W-1:0] data_raddr;
  logic [WAY_W_C-1:0] victim_way;
  logic victim_taken;
  tag_t fill_tag;
  logic walk_read;

  // Valid bits and victim pointers. Each reader and writer has a registered copy of its set for
  // every slice of SLICE_SETS sets, so no set bit drives more than a slice. Takes and fills reach
  // the flops one cycle after they are decided. A lookup reads them in stage 3, so it misses the
  // takes of the two cycles before its decision, which the same-flow interlock covers. A fill waits
  // when a take or fill of its set was decided in the cycle before.
  localparam int unsigned SLICE_SETS = (SETS < 32) ? SETS : 32;
  localparam int unsigned SLICES = SETS / SLICE_SETS;

  typedef logic [SLICES-1:0][SET_W-1:0] copies_t;

  function automatic logic [SETS-1:0] select(input copies_t copies);
    logic [SETS-1:0] hit;
    for (int set = 0; set < SETS; set++) begin
      hit[set] = (copies[set/SLICE_SETS] == SET_W'(set));
    end
    return hit;
  endfunction

  function automatic logic [WAY_W_C-1:0] pick_victim(input logic [SETS-1:0] hit,
                                                     input logic [SETS-1:0][WAY_W_C-1:0] victims);
    logic [WAY_W_C-1:0] way;
    way = '0;
    for (int set = 0; set < SETS; set++) begin
      way |= victims[set] & {WAY_W_C{hit[set]}};
    end
    return way;
  endfunction

  copies_t look_copy_r;
  copies_t fill_copy_r;
  copies_t walk_copy_r;
  copies_t take_copy_r;
  copies_t fill_write_copy_r;
  copies_t decide_copy_r;
  logic [SETS-1:0] look_select;
  logic [SETS-1:0] fill_select;
  logic [SETS-1:0] walk_select;
  logic [SETS-1:0] take_hit;
  logic [SETS-1:0] fill_hit;
  logic [SLICES-1:0] take_valid_r;
  logic [SLICES-1:0][WAY_W_C-1:0] take_way_r;
  logic [SLICES-1:0] fill_valid_r;
  logic [SLICES-1:0][WAY_W_C-1:0] fill_way_r;
  logic [SLICES-1:0] fill_evicts_r;
  logic [WAYS-1:0] fill_valid_bits;

  // Tags, one RAM per way
  assign fill_tag.key = i_fill_key;
  assign fill_tag.loc = i_fill_loc;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    mly_ram_1r1w #(
        .WIDTH       (TAG_W),
        .DEPTH       (SETS),
        .READ_LATENCY(3)
    ) u_tag (
        .i_clk  (i_clk),
        .i_we   (i_fill_valid && (32'(fill_way) == w)),
        .i_waddr(i_fill_set),
        .i_wdata(fill_tag),
        .i_re   (i_lk_valid),
        .i_raddr(i_lk_set),
        .o_rdata(tag_rd[w])
    );

    tag_t tag_p1;
    assign tag_p1 = tag_t'(tag_rd[w]);
    assign o_p1_valid[w] = valid_bits_r[w];
    assign o_p1_hit[w] = valid_bits_r[w] && (tag_p1.key == i_p1_key);
    assign o_p1_loc[w] = tag_p1.loc;
  end


  // Set of stage 2
  always_ff @(posedge i_clk) begin
    set_r <= i_lk_set;
  end

  // Copies of the set of stage 3, then stage 4, of the next fill and of a walk read
  (* keep *)
  always_ff @(posedge i_clk) begin
    look_copy_r   <= {SLICES{set_r}};
    decide_copy_r <= look_copy_r;
  end

  // Valid bits read in stage 3 for the compare of stage 4
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      valid_bits_r[w] <= |(look_select & valid_r[w]);
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (i_fill_next_load) begin
      fill_copy_r <= {SLICES{i_fill_next_set}};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      walk_copy_r <= {SLICES{i_walk_set}};
    end
  end

  assign look_select  = select(look_copy_r);
  assign fill_select  = select(fill_copy_r);
  assign walk_select  = select(walk_copy_r);

  // Way for a fill. A full set gives up its victim's neighbour when a take reads the victim's way
  // in the same cycle, because each way's record RAM has one read port.
  assign victim_way   = pick_victim(fill_select, victim_r);
  assign victim_taken = i_take_valid && (i_take_way == victim_way);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      fill_valid_bits[w] = |(fill_select & valid_r[w]);
    end
    fill_way = victim_taken ? victim_way + 1'b1 : victim_way;
    for (int w = WAYS - 1; w >= 0; w--) begin
      fill_free[w] = !fill_valid_bits[w];
      if (fill_free[w]) begin
        fill_way = WAY_W_C'(w);
      end
    end
  end

  assign fill_evicts = i_fill_valid && !(|fill_free);
  assign o_fill_evicts = !(|fill_free);
  assign o_fill_hold   = (take_valid_r[0] && (take_copy_r[0] == i_fill_set))
      || (fill_valid_r[0] && (fill_write_copy_r[0] == i_fill_set));

  // Takes and fills, one cycle later
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= '0;
      fill_valid_r <= '0;
    end else begin
      take_valid_r <= {SLICES{i_take_valid}};
      fill_valid_r <= {SLICES{i_fill_valid}};
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    take_copy_r <= decide_copy_r;
    take_way_r <= {SLICES{i_take_way}};
    fill_write_copy_r <= fill_copy_r;
    fill_way_r <= {SLICES{fill_way}};
    fill_evicts_r <= {SLICES{fill_evicts}};
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      take_hit[set] = take_valid_r[set/SLICE_SETS] && (take_copy_r[set/SLICE_SETS] == SET_W'(set));
      fill_hit[set] = fill_valid_r[set/SLICE_SETS]
          && (fill_write_copy_r[set/SLICE_SETS] == SET_W'(set));
    end
  end

  // Both are packed, so that synthesis sees registers and not a memory with a write port per reset
  // element. One block per set keeps each loop short.
  for (genvar set = 0; set < SETS; set++) begin : g_set
    localparam int unsigned SLICE = set / SLICE_SETS;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int w = 0; w < WAYS; w++) begin
          valid_r[w][set] <= 1'b0;
        end
        victim_r[set] <= '0;
      end else begin
        for (int w = 0; w < WAYS; w++) begin
          if (take_hit[set] && (32'(take_way_r[SLICE]) == w)) begin
            valid_r[w][set] <= 1'b0;
          end
          if (fill_hit[set] && (32'(fill_way_r[SLICE]) == w)) begin
            valid_r[w][set] <= 1'b1;
          end
        end
        if (fill_hit[set] && fill_evicts_r[SLICE]) begin
          victim_r[set] <= fill_way_r[SLICE] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_r <= '0;
    end else begin
      evict_r <= {evict_r[1:0], fill_evicts};
    end
  end

  // Records. A take and an evicting fill read different ways. The age walk reads only when neither
  // reads its way, and each reader takes its record exactly three cycles after the read.
  logic [2:0] walk_rsp_r;
  logic [2:1] walk_live_r;
  logic [WAY_W_C-1:0] walk_way_r;
  logic [WAYS-1:0] walk_live_ways;
  logic [2:0][WAY_W_C-1:0] take_way_d;
  logic [2:0][WAY_W_C-1:0] evict_way_d;
  logic [DATA_W_C-1:0] evict_data;

  // A walk read keeps off every way that stage 4 could take, so the port never waits on the decision
  assign o_walk_ready = i_rst_n && !fill_evicts && !(i_take_maybe && valid_bits_r[i_walk_way]);
  assign walk_read = i_walk_valid && o_walk_ready;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      data_re[w] = 1'b0;
      data_raddr[w] = i_walk_set;
      if (i_take_valid && (32'(i_take_way) == w)) begin
        data_re[w] = 1'b1;
        data_raddr[w] = i_take_set;
      end else if (fill_evicts && (32'(fill_way) == w)) begin
        data_re[w] = 1'b1;
        data_raddr[w] = i_fill_set;
      end else if (walk_read && (32'(i_walk_way) == w)) begin
        data_re[w] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_rsp_r <= '0;
    end else begin
      walk_rsp_r <= {walk_rsp_r[1:0], walk_read};
    end
  end

  // The flops lag the decisions by a cycle, so one cycle after the read they hold the state the
  // record was read in
  always_ff @(posedge i_clk) begin
    if (walk_read) begin
      walk_way_r <= i_walk_way;
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      walk_live_ways[w] = |(walk_select & valid_r[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    walk_live_r <= {walk_live_r[1], walk_live_ways[walk_way_r]};
  end

  assign o_walk_rvalid = walk_rsp_r[2];
  assign o_walk_live = walk_live_r[2];
  assign o_walk_id = o_evict_loc.flow_id;
  assign o_walk_rec = o_evict_rec;

  for (genvar w = 0; w < WAYS; w++) begin : g_data
    mly_ram_1r1w #(
        .WIDTH       (DATA_W_C),
        .DEPTH       (SETS),
        .READ_LATENCY(3)
    ) u_data (
        .i_clk  (i_clk),
        .i_we   (i_fill_valid && (32'(fill_way) == w)),
        .i_waddr(i_fill_set),
        .i_wdata({i_fill_loc, i_fill_rec}),
        .i_re   (data_re[w]),
        .i_raddr(data_raddr[w]),
        .o_rdata(data_rd[w])
    );
  end

  // Ways of the reads in flight. The walk shares the evict port, which is idle when it returns.
  always_ff @(posedge i_clk) begin
    take_way_d  <= {take_way_d[1:0], i_take_way};
    evict_way_d <= {evict_way_d[1:0], fill_evicts ? fill_way : i_walk_way};
  end

  assign evict_data = data_rd[evict_way_d[2]];
  assign o_take_rec = flow_rec_t'(data_rd[take_way_d[2]][REC_W-1:0]);
  assign o_evict_valid = evict_r[2];
  assign o_evict_pending = 2'(evict_r[0]) + 2'(evict_r[1]) + 2'(evict_r[2]);
  assign o_evict_rec = flow_rec_t'(evict_data[REC_W-1:0]);
  assign o_evict_loc = loc_t'(evict_data[DATA_W_C-1:REC_W]);

`ifndef SYNTHESIS
  // Each way's read port serves one user per cycle
  a_take_foreseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> i_take_maybe && valid_bits_r[i_take_way]);
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_take_valid && fill_evicts && (i_take_way == fill_way)));
  a_walk_own_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_read |-> !(i_take_valid && (i_take_way == i_walk_way)) && !fill_evicts);
  // A dodged victim is still a valid line of a full set
  a_victim_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_evicts |-> fill_valid_bits[fill_way]);
  a_walk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_rsp_r[2] && evict_r[2]));
  a_take_valid_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> valid_r[i_take_way][i_take_set]);
  a_no_take_and_fill_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_take_valid && i_fill_valid && i_take_set == i_fill_set));
  // The copies name the sets of their stages
  a_take_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> decide_copy_r[0] == i_take_set);
  a_fill_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> fill_copy_r[0] == i_fill_set);
  a_fill_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> !o_fill_hold);
`endif

endmodule
