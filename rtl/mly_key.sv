// Direction merge and flow keying. Each parser stream enters a two-entry queue, so its ready comes
// from a register. Of the two queue heads the older descriptor goes first, by the parsers' cycle
// stamps, and round-robin breaks ties. Internal commands take free cycles and at least
// one in every four transfers while one waits. Each descriptor gets its canonical key, direction
// and the two keyed hashes, and the whole pipeline advances together whenever its last stage is empty
// or accepted. The descriptors wait for their hashes in a small RAM used as a ring, not in a delay
// line.
module mly_key
  import mly_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the hash keys are used here
    input  cfg_t           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [1:0] i_desc_valid,
    output logic     [1:0] o_desc_ready,
    input  pdesc_t   [1:0] i_desc,
    input  logic           i_cmd_valid,
    output logic           o_cmd_ready,
    input  icmd_t          i_cmd,
    output logic           o_kdesc_valid,
    input  logic           i_kdesc_ready,
    output kdesc_t         o_kdesc,
    output cnt_inc_t       o_cnt_inc
);

  localparam int unsigned LATENCY = 11;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned PDESC_W = $bits(pdesc_t);
  localparam int unsigned ICMD_W = $bits(icmd_t);
  localparam int unsigned BODY_W = (PDESC_W > ICMD_W) ? PDESC_W : ICMD_W;
  localparam int unsigned CMD_WAIT_W = 2;
  localparam logic [CMD_WAIT_W-1:0] CMD_WAIT_MAX = '1;

  // A packet or a command, never both, so they share the body
  typedef struct packed {
    kind_e kind;
    logic [BODY_W-1:0] body;
    flow_key_t key;
    logic dir;
    logic no_lookup;
  } held_t;

  logic advance;
  logic [1:0] in_ready;
  logic [1:0] head_valid;
  pdesc_t [1:0] head;
  logic [1:0] pop;
  logic [1:0] rr_grant;
  logic [1:0] pkt_grant;
  logic pkt_index;
  logic [ARRIVAL_W-1:0] arrival_diff;
  logic by_age;
  logic pkt_any;
  logic take_cmd;
  logic take_pkt;
  logic [CMD_WAIT_W-1:0] cmd_wait_r;
  flow_key_t [1:0] canon_key;
  logic [1:0] canon_dir;
  logic [1:0] canon_exception;
  logic [1:0] canon_other;
  held_t held_in;
  held_t held_out;
  flow_key_t entry_key;
  logic [LATENCY-1:0] valid_r;
  logic [31:0] h1;
  logic [31:0] h2;
  cnt_inc_t cnt_r;

  assign advance  = i_rst_n && (!valid_r[LATENCY-1] || i_kdesc_ready);

  // Merge
  assign take_cmd = i_cmd_valid && (!pkt_any || (cmd_wait_r == CMD_WAIT_MAX));
  assign take_pkt = pkt_any && !take_cmd;

  // Input queues. A ready that followed the merge would run from the arrival stamps straight back
  // to the parsers, so every descriptor waits at least one cycle here.
  for (genvar side = 0; side < 2; side++) begin : g_in
    mly_fifo #(
        .WIDTH(PDESC_W),
        .DEPTH(2)
    ) u_in (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_desc_valid[side]),
        .o_ready(in_ready[side]),
        .i_data (i_desc[side]),
        .o_valid(head_valid[side]),
        .i_ready(pop[side]),
        .o_data (head[side]),
        .o_count()
    );
  end

  assign o_desc_ready = i_rst_n ? in_ready : 2'b00;

  // Older frame first across the inputs, round-robin when both ended in one cycle
  assign arrival_diff = head[0].arrival - head[1].arrival;
  assign by_age = (head_valid == 2'b11) && (arrival_diff != '0);
  assign pkt_grant = by_age ? (arrival_diff[ARRIVAL_W-1] ? 2'b01 : 2'b10) : rr_grant;
  assign pkt_index = pkt_grant[1];

  mly_rr_arb #(
      .N(2)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (head_valid),
      .i_advance(advance && take_pkt && !by_age),
      .o_grant  (rr_grant),
      .o_index  (),
      .o_valid  (pkt_any)
  );

  assign pop = (advance && take_pkt) ? pkt_grant : 2'b00;
  assign o_cmd_ready = advance && take_cmd;

  // Commands waiting behind packets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_wait_r <= '0;
    end else if (advance) begin
      if (take_cmd || !i_cmd_valid) begin
        cmd_wait_r <= '0;
      end else if (take_pkt) begin
        cmd_wait_r <= cmd_wait_r + 1'b1;
      end
    end
  end

  // Canonical keys
  for (genvar side = 0; side < 2; side++) begin : g_canon
    mly_key_canon u_canon (
        .i_desc       (head[side]),
        .o_key        (canon_key[side]),
        .o_dir        (canon_dir[side]),
        .o_exception  (canon_exception[side]),
        .o_other_proto(canon_other[side])
    );
  end

  always_comb begin
    held_in = '0;
    if (take_cmd) begin
      held_in.kind = KIND_CMD;
      held_in.body = BODY_W'(i_cmd);
      held_in.key  = i_cmd.key;
    end else begin
      held_in.kind = canon_exception[pkt_index] ? KIND_EXC : KIND_PKT;
      held_in.body = BODY_W'(head[pkt_index]);
      held_in.key = canon_key[pkt_index];
      held_in.dir = canon_dir[pkt_index];
      held_in.no_lookup = canon_exception[pkt_index];
    end
  end

  assign entry_key = held_in.key;

  // Descriptor ring beside the hashes. Every advance writes one slot and reads the slot written
  // LATENCY - 1 advances earlier, so the read data is the last stage and holds while stalled.
  // The ring writes and reads in every cycle, so that the tiles' enables do not load the advance
  // net. While stalled, the write goes to the next free slot and is repeated at the advance, and
  // the read repeats the slot of the last stage, which is one further back than at an advance.
  logic [SLOT_W-1:0] wr_slot_r;
  logic [SLOT_W-1:0] rd_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
    end else if (advance) begin
      wr_slot_r <= wr_slot_r + 1'b1;
    end
  end

  assign rd_slot = wr_slot_r - (advance ? SLOT_W'(LATENCY - 1) : SLOT_W'(LATENCY));

  // By area the ring takes 21 narrow tiles, about half the area of 15 wide ones
  mly_ram_1r1w #(
      .WIDTH($bits(held_t)),
      .DEPTH(SLOTS),
      .LEAST_AREA(1'b1)
  ) u_ring (
      .i_clk  (i_clk),
      .i_we   (1'b1),
      .i_waddr(wr_slot_r),
      .i_wdata(held_in),
      .i_re   (1'b1),
      .i_raddr(rd_slot),
      .o_rdata(held_out)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[LATENCY-2:0], take_cmd || take_pkt};
    end
  end

  mly_key_hash u_hash1 (
      .i_clk     (i_clk),
      .i_en      (advance),
      .i_key     (entry_key),
      .i_hash_key(i_cfg.h1_key),
      .o_hash    (h1)
  );

  mly_key_hash u_hash2 (
      .i_clk     (i_clk),
      .i_en      (advance),
      .i_key     (entry_key),
      .i_hash_key(i_cfg.h2_key),
      .o_hash    (h2)
  );

  // Output
  assign o_kdesc_valid = valid_r[LATENCY-1];

  always_comb begin
    o_kdesc = '0;
    o_kdesc.kind = held_out.kind;
    o_kdesc.key = held_out.key;
    o_kdesc.dir = held_out.dir;
    o_kdesc.no_lookup = held_out.no_lookup;
    o_kdesc.h1 = h1;
    o_kdesc.h2 = h2;
    if (held_out.kind == KIND_CMD) begin
      o_kdesc.cmd = icmd_t'(held_out.body[ICMD_W-1:0]);
      o_kdesc.pkt.ts = o_kdesc.cmd.ts;
    end else begin
      o_kdesc.pkt = pdesc_t'(held_out.body[PDESC_W-1:0]);
    end
  end

  // Other protocols without a parser error are counted here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= '0;
      cnt_r[CNT_RX_PROTO] <= advance && take_pkt && canon_other[pkt_index];
    end
  end

  assign o_cnt_inc = cnt_r;

`ifndef SYNTHESIS
  for (genvar side = 0; side < 2; side++) begin : g_in_check
    a_desc_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid[side] && !o_desc_ready[side] |=> i_desc_valid[side] && $stable(
        i_desc[side]
    ));
  end
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_kdesc_valid && !i_kdesc_ready |=> o_kdesc_valid && $stable(
      o_kdesc
  ));
  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({pop, o_cmd_ready}));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pop & ~head_valid) == '0) && (!o_cmd_ready || i_cmd_valid));
  a_cmd_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance && i_cmd_valid && cmd_wait_r == CMD_WAIT_MAX |-> o_cmd_ready);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_desc_ready == '0) && !o_cmd_ready);
`endif

endmodule
