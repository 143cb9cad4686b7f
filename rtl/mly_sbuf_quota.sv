// Allocation and free of segment blocks against the quotas. Every request runs through a fixed
// pipeline: the sender's prefix is masked and hashed with H1_KEY into a table of per-prefix block
// counters, then the last stage reads the counter, decides, takes a block from the pool and writes
// the counter back. An allocation is therefore answered a fixed number of cycles after it entered.
module mly_sbuf_quota
  import mly_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 16,
    parameter int unsigned OWNER_DEPTH = 16,
    parameter int unsigned FREE_DEPTH = 16,
    parameter int unsigned HASH_LATENCY = 11,
    parameter int unsigned RECORD_FLY = 2,
    localparam int unsigned OWNER_CNT_W = $clog2(OWNER_DEPTH + 1),
    localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Quotas, prefix lengths and the hash key are used here, of the request only the fields of
    // allocations and frees, and of the hash the counter index
    input  cfg_t                        i_cfg,
    // SB_ALLOC and SB_FREE requests
    input  logic                        i_valid,
    output logic                        o_ready,
    input  sb_req_t                     i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pool
    input  logic                        i_avail,
    input  logic      [    BLOCK_W-1:0] i_block,
    output logic                        o_take,
    // Answers to allocations
    output logic                        o_rsp_valid,
    input  logic                        i_rsp_ready,
    output sb_rsp_t                     o_rsp,
    // Owners of new reassembly records
    output logic                        o_owner_valid,
    input  logic      [OWNER_CNT_W-1:0] i_owner_count,
    output sb_owner_t                   o_owner,
    // Blocks to return to the pool
    output logic                        o_free_valid,
    input  logic      [ FREE_CNT_W-1:0] i_free_count,
    output logic      [    BLOCK_W-1:0] o_free_block,
    output cnt_inc_t                    o_cnt_inc
);

  localparam int unsigned STAGES = HASH_LATENCY + 1;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned FLY_W = $clog2(STAGES + 2);

  typedef struct packed {
    logic alloc;
    logic [SB_TAG_W-1:0] tag;
    logic record;
    logic chained;
    logic [15:0] held;
    logic [BLOCK_W-1:0] block;
    logic [PREFIX_W-1:0] prefix;
    logic handoff;
    logic keep_charge;
  } op_t;

  logic accept;
  op_t op_in;
  flow_key_t prefix_key;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] hash;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0] valid_r;
  op_t op_r[STAGES];
  logic [FLY_W-1:0] fly_r;
  logic [RSP_CNT_W-1:0] rsp_count;

  // Entry. Downstream room is reserved for every request in flight, and a reassembly-record
  // allocation also needs a place for its owner beside the pipeline.
  logic record_in;
  logic record_out;
  logic owner_room;
  logic owner_held;

  assign record_in = i_req.op == SB_ALLOC && i_req.record;
  assign o_ready = i_rst_n && (32'(rsp_count) + 32'(fly_r) < RSP_DEPTH) &&
      (32'(i_owner_count) + 32'(fly_r) < OWNER_DEPTH) &&
      (32'(i_free_count) + 32'(fly_r) < FREE_DEPTH) && (!record_in || owner_room);
  assign accept = i_valid && o_ready;

  always_comb begin
    op_in = '0;
    op_in.alloc = i_req.op == SB_ALLOC;
    op_in.tag = i_req.tag;
    op_in.record = i_req.record;
    op_in.chained = i_req.chained;
    op_in.held = i_req.held;
    op_in.block = i_req.block;
    op_in.handoff = i_req.handoff;
    op_in.keep_charge = i_req.keep_charge;
  end

  // Source prefix
  logic [127:0] v6_mask;
  logic [ 31:0] v4_mask;
  logic [  5:0] v4_len;

  assign v4_len  = (i_cfg.prefix_v4 > 6'd32) ? 6'd32 : i_cfg.prefix_v4;
  assign v6_mask = (i_cfg.prefix_v6 == '0) ? '0 : ~(128'(0)) << (8'd128 - 8'(i_cfg.prefix_v6));
  assign v4_mask = (v4_len == '0) ? '0 : ~(32'(0)) << (6'd32 - v4_len);

  always_comb begin
    prefix_key = '0;
    prefix_key.ipv6 = i_req.src_ipv6;
    prefix_key.addr_lo = i_req.src_ipv6 ? (i_req.src_addr & v6_mask) :
        {96'b0, i_req.src_addr[31:0] & v4_mask};
  end

  mly_key_hash u_hash (
      .i_clk     (i_clk),
      .i_en      (1'b1),
      .i_key     (prefix_key),
      .i_hash_key(i_cfg.h1_key),
      .o_hash    (hash)
  );

  // Pipeline beside the hash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[0] <= op_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      op_r[stage] <= op_r[stage-1];
    end
    op_r[HASH_LATENCY].prefix <= hash[PREFIX_W-1:0];
  end

  // Counter table. A valid bit per entry lets reset clear the table at once.
  localparam int unsigned READ = HASH_LATENCY;
  localparam int unsigned LAST = STAGES - 1;

  logic [PREFIX_ENTRIES-1:0] used_r;
  logic used_rd_r;
  logic [15:0] ram_rdata;
  logic [PREFIX_W-1:0] read_index;
  logic wr_en;
  logic [PREFIX_W-1:0] wr_index_r;
  logic [15:0] wr_value;
  logic [15:0] wr_value_r;
  logic wr_en_r;
  logic [15:0] count;
  op_t op;

  assign read_index = hash[PREFIX_W-1:0];

  mly_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(PREFIX_ENTRIES)
  ) u_counts (
      .i_clk  (i_clk),
      .i_we   (wr_en),
      .i_waddr(op.prefix),
      .i_wdata(wr_value),
      .i_re   (valid_r[READ-1]),
      .i_raddr(read_index),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      wr_en_r <= 1'b0;
    end else begin
      if (wr_en) used_r[op.prefix] <= 1'b1;
      wr_en_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[READ-1]) used_rd_r <= used_r[read_index];
    wr_index_r <= op.prefix;
    wr_value_r <= wr_value;
  end

  // Last stage. The write of the cycle before is forwarded because the RAM read missed it.
  logic flow_over;
  logic prefix_over;
  logic granted;

  assign op = op_r[LAST];
  assign count = (wr_en_r && wr_index_r == op.prefix) ? wr_value_r : (used_rd_r ? ram_rdata : '0);
  assign flow_over = op.held >= i_cfg.quota_flow;
  assign prefix_over = count >= i_cfg.quota_prefix;
  assign granted = valid_r[LAST] && op.alloc && !flow_over && !prefix_over && i_avail;
  assign o_take = granted;
  assign wr_en = granted || (valid_r[LAST] && !op.alloc && !op.keep_charge);
  assign wr_value = op.alloc ? count + 1'b1 : ((count == '0) ? '0 : count - 1'b1);

  // Answers, owners and frees
  sb_rsp_t rsp;
  logic rsp_push;

  always_comb begin
    rsp = '0;
    rsp.op = SB_ALLOC;
    rsp.tag = op.tag;
    rsp.block = granted ? i_block : '0;
    rsp.prefix = op.prefix;
    rsp.last = 1'b1;
    if (flow_over) rsp.status = SBS_FLOW_QUOTA;
    else if (prefix_over) rsp.status = SBS_PREFIX_QUOTA;
    else if (!i_avail) rsp.status = SBS_NO_BLOCK;
    else rsp.status = SBS_OK;
  end

  assign rsp_push = valid_r[LAST] && op.alloc;

  mly_fifo #(
      .WIDTH($bits(sb_rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsp_push),
      .o_ready(),
      .i_data (rsp),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count(rsp_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fly_r <= '0;
    end else begin
      fly_r <= fly_r + FLY_W'(accept) - FLY_W'(valid_r[LAST]);
    end
  end

  // Owners wait beside the pipeline, because carrying their keys through every stage costs more
  // than limiting the record allocations in flight
  assign record_out = valid_r[LAST] && op.alloc && op.record;

  /* verilator lint_off PINCONNECTEMPTY */
  mly_fifo #(
      .WIDTH($bits(sb_owner_t)),
      .DEPTH(RECORD_FLY)
  ) u_owner_fly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept && record_in),
      .o_ready(owner_room),
      .i_data (i_req.owner),
      .o_valid(owner_held),
      .i_ready(record_out),
      .o_data (o_owner),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_owner_valid = granted && op.record;
  assign o_free_valid  = valid_r[LAST] && !op.alloc && !op.handoff;
  assign o_free_block  = op.block;

  // A set of chained allocations counts its first refusal only, because the requester gives up
  // the whole set on it while later members are already on their way
  logic refused;
  logic set_refused_r;
  logic counted;

  assign refused = flow_over || prefix_over || !i_avail;
  assign counted = rsp_push && !(op.chained && set_refused_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_refused_r <= 1'b0;
    end else if (rsp_push) begin
      set_refused_r <= refused || (op.chained && set_refused_r);
    end
  end

  // Counters leave through a register, because the quota compares ride on the configuration
  // inputs and would otherwise form a port-to-port path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= '0;
      o_cnt_inc[CNT_SEG_FLOW_QUOTA] <= counted && flow_over;
      o_cnt_inc[CNT_SEG_PREFIX_QUOTA] <= counted && !flow_over && prefix_over;
      o_cnt_inc[CNT_SEG_ALLOC_FAIL] <= counted && !flow_over && !prefix_over && !i_avail;
    end
  end

`ifndef SYNTHESIS
  a_granted_in_quota :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    granted |-> op.held < i_cfg.quota_flow && count < i_cfg.quota_prefix);
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_push |-> 32'(rsp_count) < RSP_DEPTH);
  a_owner_beside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_out |-> owner_held);
  a_free_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LAST] && !op.alloc && !op.keep_charge |-> count != '0);

  // Blocks held per counter, from grants and frees, against the counter the last stage reads
  logic [15:0] held_per_prefix[PREFIX_ENTRIES];
  logic [15:0] prefix_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < PREFIX_ENTRIES; n++) held_per_prefix[n] <= '0;
    end else if (wr_en) begin
      held_per_prefix[op.prefix] <= op.alloc ? prefix_held + 1'b1 : prefix_held - 1'b1;
    end
  end

  assign prefix_held = held_per_prefix[op.prefix];

  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LAST] |-> count == prefix_held);
`endif

endmodule
