// Segment buffer. Owns the seg AXI port and hands out 256-byte blocks of segment memory to the
// out-of-order path under a per-flow and a per-source-prefix quota. Reads and writes of mly_reasm,
// reads of mly_out, free-stack traffic and the eviction list share the port, with reads held behind
// any write of their lines that memory has not answered yet.
module mly_sbuf
  import mly_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = (1 << BLOCK_W) - 1,
    parameter int unsigned CACHE_DEPTH = 128,
    parameter int unsigned RING_ENTRIES = 1 << BLOCK_W,
    parameter int unsigned WR_ENTRIES = 16,
    parameter int unsigned EVICT_GAP = 256,
    parameter int unsigned BAD_ENTRIES = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic       [   TS_W-1:0] i_now_ts,
    // mly_reasm
    input  logic                     i_rq_valid,
    output logic                     o_rq_ready,
    input  sb_req_t                  i_rq,
    output logic                     o_rs_valid,
    input  logic                     i_rs_ready,
    output sb_rsp_t                  o_rs,
    // mly_out
    input  logic                     i_out_valid,
    output logic                     o_out_ready,
    input  ps_rd_req_t               i_out,
    input  logic       [BLOCK_W-1:0] i_out_block,
    input  logic                     i_out_free,
    output logic                     o_out_rsp_valid,
    output ps_rd_rsp_t               o_out_rsp,
    output logic                     o_out_rsp_err,
    // Packet store
    output logic                     o_ps_valid,
    input  logic                     i_ps_ready,
    output ps_rd_req_t               o_ps,
    input  logic                     i_ps_rsp_valid,
    input  ps_rd_rsp_t               i_ps_rsp,
    // Eviction commands
    output logic                     o_evict_valid,
    input  logic                     i_evict_ready,
    output icmd_t                    o_evict,
    // Segment port
    output logic                     o_aw_valid,
    input  logic                     i_aw_ready,
    output axi_a_t                   o_aw,
    output logic                     o_w_valid,
    input  logic                     i_w_ready,
    output axi_w_t                   o_w,
    input  logic                     i_b_valid,
    output logic                     o_b_ready,
    input  axi_b_t                   i_b,
    output logic                     o_ar_valid,
    input  logic                     i_ar_ready,
    output axi_a_t                   o_ar,
    input  logic                     i_r_valid,
    output logic                     o_r_ready,
    input  axi_r_t                   i_r,
    // Memory-error events
    output logic                     o_evt_valid,
    input  logic                     i_evt_ready,
    output event_t                   o_evt,
    // Status and counters
    output logic       [BLOCK_W-1:0] o_free_blocks,
    output cnt_inc_t                 o_cnt_inc
);

  localparam int unsigned REGION_W = AXI_ADDR_W - $clog2(BLOCK_BYTES);
  localparam int unsigned OWNER_DEPTH = 16;
  localparam int unsigned FREE_DEPTH = 16;
  localparam int unsigned EVT_WAIT_W = 4;
  localparam logic [1:0] SEG_PORT = 2'd2;

  // Requests of mly_reasm by kind
  logic to_quota;
  logic to_read;
  logic to_write;
  logic to_compare;
  logic quota_ready;
  logic read_ready;
  logic write_ready;
  logic compare_ready;

  assign to_quota = i_rq.op == SB_ALLOC || i_rq.op == SB_FREE;
  assign to_read = i_rq.op == SB_READ;
  assign to_write = i_rq.op == SB_WRITE || i_rq.op == SB_WRITE_PS;
  assign to_compare = i_rq.op == SB_COMPARE;
  assign o_rq_ready = i_rst_n && ((to_quota && quota_ready) || (to_read && read_ready) ||
      (to_write && write_ready) || (to_compare && compare_ready));

  // Quotas and pool
  logic avail;
  logic [BLOCK_W-1:0] block;
  logic take;
  logic alloc_rsp_valid;
  logic alloc_rsp_ready;
  sb_rsp_t alloc_rsp;
  logic owner_valid;
  sb_owner_t owner;
  logic [$clog2(OWNER_DEPTH+1)-1:0] owner_count;
  logic free_valid;
  logic [BLOCK_W-1:0] free_block;
  logic [$clog2(FREE_DEPTH+1)-1:0] free_count;
  cnt_inc_t quota_cnt;

  mly_sbuf_quota #(
      .OWNER_DEPTH(OWNER_DEPTH),
      .FREE_DEPTH (FREE_DEPTH)
  ) u_quota (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_rq_valid && to_quota),
      .o_ready      (quota_ready),
      .i_req        (i_rq),
      .i_avail      (avail),
      .i_block      (block),
      .o_take       (take),
      .o_rsp_valid  (alloc_rsp_valid),
      .i_rsp_ready  (alloc_rsp_ready),
      .o_rsp        (alloc_rsp),
      .o_owner_valid(owner_valid),
      .i_owner_count(owner_count),
      .o_owner      (owner),
      .o_free_valid (free_valid),
      .i_free_count (free_count),
      .o_free_block (free_block),
      .o_cnt_inc    (quota_cnt)
  );

  logic [1:0] pool_free_valid;
  logic [1:0] pool_free_ready;
  logic [1:0][BLOCK_W-1:0] pool_free_block;
  logic spill_valid;
  logic spill_ready;
  logic [AXI_ADDR_W-1:0] spill_addr;
  logic [LINES_PER_BLOCK-1:0][DATA_W-1:0] spill_data;
  logic spill_done;
  logic spill_err;
  logic refill_valid;
  logic refill_ready;
  logic [AXI_ADDR_W-1:0] refill_addr;
  logic refill_beat;
  logic [LINE_W-1:0] refill_line;
  logic [DATA_W-1:0] refill_data;
  logic refill_last;
  logic refill_err;

  mly_sbuf_pool #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .CACHE_DEPTH(CACHE_DEPTH)
  ) u_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_avail       (avail),
      .o_block       (block),
      .i_take        (take),
      .i_free_valid  (pool_free_valid),
      .o_free_ready  (pool_free_ready),
      .i_free_block  (pool_free_block),
      .o_spill_valid (spill_valid),
      .i_spill_ready (spill_ready),
      .o_spill_addr  (spill_addr),
      .o_spill_data  (spill_data),
      .i_spill_done  (spill_done),
      .i_spill_err   (spill_err),
      .o_refill_valid(refill_valid),
      .i_refill_ready(refill_ready),
      .o_refill_addr (refill_addr),
      .i_refill_beat (refill_beat),
      .i_refill_line (refill_line),
      .i_refill_data (refill_data),
      .i_refill_last (refill_last),
      .i_refill_err  (refill_err),
      .o_free_blocks (o_free_blocks)
  );

  // Eviction list
  logic ring_wr_valid;
  logic ring_wr_ready;
  logic [AXI_ADDR_W-1:0] ring_wr_addr;
  logic [DATA_W-1:0] ring_wr_data;
  logic ring_rd_valid;
  logic ring_rd_ready;
  logic [AXI_ADDR_W-1:0] ring_rd_addr;
  logic ring_rsp_valid;
  logic [DATA_W-1:0] ring_rsp_data;
  logic ring_rsp_err;

  mly_sbuf_evict #(
      .RING_ENTRIES(RING_ENTRIES),
      .OWNER_DEPTH (OWNER_DEPTH),
      .EVICT_GAP   (EVICT_GAP)
  ) u_evict (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_now_ts      (i_now_ts),
      .i_free_blocks (o_free_blocks),
      .i_owner_valid (owner_valid),
      .i_owner       (owner),
      .o_owner_count (owner_count),
      .o_wr_valid    (ring_wr_valid),
      .i_wr_ready    (ring_wr_ready),
      .o_wr_addr     (ring_wr_addr),
      .o_wr_data     (ring_wr_data),
      .o_rd_valid    (ring_rd_valid),
      .i_rd_ready    (ring_rd_ready),
      .o_rd_addr     (ring_rd_addr),
      .i_rd_rsp_valid(ring_rsp_valid),
      .i_rd_rsp_data (ring_rsp_data),
      .i_rd_rsp_err  (ring_rsp_err),
      .o_evict_valid (o_evict_valid),
      .i_evict_ready (i_evict_ready),
      .o_evict       (o_evict)
  );

  // Packet-store bytes for copies and compares
  logic copy_job_valid;
  logic compare_job_valid;
  logic job_ready;
  logic [1:0] line_valid;
  logic [1:0] line_pop;
  logic [1:0][DATA_W-1:0] line_data;
  logic [1:0][KEEP_W-1:0] line_strb;

  mly_sbuf_ps u_ps (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (copy_job_valid || compare_job_valid),
      .o_job_ready      (job_ready),
      .i_job_offset     (i_rq.offset),
      .i_job_len        (i_rq.len),
      .i_job_cell       (i_rq.store_cell),
      .i_job_byte_offset(i_rq.byte_offset),
      .i_job_compare    (to_compare),
      .o_ps_valid       (o_ps_valid),
      .i_ps_ready       (i_ps_ready),
      .o_ps             (o_ps),
      .i_ps_rsp_valid   (i_ps_rsp_valid),
      .i_ps_rsp         (i_ps_rsp),
      .o_line_valid     (line_valid),
      .i_line_pop       (line_pop),
      .o_line_data      (line_data),
      .o_line_strb      (line_strb)
  );

  // Writes
  logic write_rsp_valid;
  logic write_rsp_ready;
  sb_rsp_t write_rsp;
  logic [WR_ENTRIES-1:0] tab_valid;
  logic [WR_ENTRIES-1:0][REGION_W-1:0] tab_region;
  logic [WR_ENTRIES-1:0][LINE_W-1:0] tab_first;
  logic [WR_ENTRIES-1:0][LINE_W-1:0] tab_last;
  logic wr_err;
  logic fail_valid;
  logic [BLOCK_W-1:0] fail_block;
  logic [LINE_W-1:0] fail_first;
  logic [LINE_W-1:0] fail_last;

  mly_sbuf_wr #(
      .ENTRIES   (WR_ENTRIES),
      .FREE_DEPTH(FREE_DEPTH)
  ) u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rq_valid   (i_rq_valid && to_write),
      .o_rq_ready   (write_ready),
      .i_rq         (i_rq),
      .o_rsp_valid  (write_rsp_valid),
      .i_rsp_ready  (write_rsp_ready),
      .o_rsp        (write_rsp),
      .i_spill_valid(spill_valid),
      .o_spill_ready(spill_ready),
      .i_spill_addr (spill_addr),
      .i_spill_data (spill_data),
      .o_spill_done (spill_done),
      .o_spill_err  (spill_err),
      .i_ring_valid (ring_wr_valid),
      .o_ring_ready (ring_wr_ready),
      .i_ring_addr  (ring_wr_addr),
      .i_ring_data  (ring_wr_data),
      .i_free_valid (free_valid),
      .i_free_block (free_block),
      .o_free_count (free_count),
      .o_rel_valid  (pool_free_valid[1]),
      .i_rel_ready  (pool_free_ready[1]),
      .o_rel_block  (pool_free_block[1]),
      .o_tab_valid  (tab_valid),
      .o_tab_region (tab_region),
      .o_tab_first  (tab_first),
      .o_tab_last   (tab_last),
      .o_job_valid  (copy_job_valid),
      .i_job_ready  (job_ready),
      .i_line_valid (line_valid[0]),
      .o_line_pop   (line_pop[0]),
      .i_line_data  (line_data[0]),
      .i_line_strb  (line_strb[0]),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w),
      .i_b_valid    (i_b_valid),
      .o_b_ready    (o_b_ready),
      .i_b          (i_b),
      .o_wr_err     (wr_err),
      .o_fail_valid (fail_valid),
      .o_fail_block (fail_block),
      .o_fail_first (fail_first),
      .o_fail_last  (fail_last)
  );

  // Lines of failed writes
  logic [BAD_ENTRIES-1:0] bad_valid;
  logic [BAD_ENTRIES-1:0][BLOCK_W-1:0] bad_block;
  logic [BAD_ENTRIES-1:0][LINES_PER_BLOCK-1:0] bad_lines;
  logic bad_all;

  mly_sbuf_bad #(
      .ENTRIES   (BAD_ENTRIES),
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_bad (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fail_valid (fail_valid),
      .i_fail_block (fail_block),
      .i_fail_first (fail_first),
      .i_fail_last  (fail_last),
      .i_rel_valid  (pool_free_valid & pool_free_ready),
      .i_rel_block  (pool_free_block),
      .i_free_blocks(o_free_blocks),
      .o_valid      (bad_valid),
      .o_block      (bad_block),
      .o_lines      (bad_lines),
      .o_all        (bad_all)
  );

  // Compares
  logic compare_rsp_valid;
  logic compare_rsp_ready;
  sb_rsp_t compare_rsp;
  logic cmp_rd_valid;
  logic cmp_rd_ready;
  logic [BLOCK_W-1:0] cmp_rd_block;
  logic [LINE_W-1:0] cmp_rd_first;
  logic [LINE_W-1:0] cmp_rd_last;
  logic cmp_seg_valid;
  logic cmp_seg_pop;
  logic [DATA_W-1:0] cmp_seg_data;
  logic cmp_seg_err;

  mly_sbuf_cmp u_cmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_rq_valid && to_compare),
      .o_ready     (compare_ready),
      .i_rq        (i_rq),
      .o_job_valid (compare_job_valid),
      .i_job_ready (job_ready),
      .i_line_valid(line_valid[1]),
      .o_line_pop  (line_pop[1]),
      .i_line_data (line_data[1]),
      .i_line_strb (line_strb[1]),
      .o_rd_valid  (cmp_rd_valid),
      .i_rd_ready  (cmp_rd_ready),
      .o_rd_block  (cmp_rd_block),
      .o_rd_first  (cmp_rd_first),
      .o_rd_last   (cmp_rd_last),
      .i_seg_valid (cmp_seg_valid),
      .o_seg_pop   (cmp_seg_pop),
      .i_seg_data  (cmp_seg_data),
      .i_seg_err   (cmp_seg_err),
      .o_rsp_valid (compare_rsp_valid),
      .i_rsp_ready (compare_rsp_ready),
      .o_rsp       (compare_rsp)
  );

  // Reads
  logic out_ready;
  logic read_rsp_valid;
  logic read_rsp_ready;
  sb_rsp_t read_rsp;
  logic rd_err;

  mly_sbuf_rd #(
      .ENTRIES    (WR_ENTRIES),
      .BAD_ENTRIES(BAD_ENTRIES)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_out_valid     (i_out_valid),
      .o_out_ready     (out_ready),
      .i_out           (i_out),
      .i_out_block     (i_out_block),
      .i_out_free      (i_out_free),
      .o_out_rsp_valid (o_out_rsp_valid),
      .o_out_rsp       (o_out_rsp),
      .o_out_rsp_err   (o_out_rsp_err),
      .o_free_valid    (pool_free_valid[0]),
      .i_free_ready    (pool_free_ready[0]),
      .o_free_block    (pool_free_block[0]),
      .i_rq_valid      (i_rq_valid && to_read),
      .o_rq_ready      (read_ready),
      .i_rq            (i_rq),
      .o_rsp_valid     (read_rsp_valid),
      .i_rsp_ready     (read_rsp_ready),
      .o_rsp           (read_rsp),
      .i_cmp_valid     (cmp_rd_valid),
      .o_cmp_ready     (cmp_rd_ready),
      .i_cmp_block     (cmp_rd_block),
      .i_cmp_first     (cmp_rd_first),
      .i_cmp_last      (cmp_rd_last),
      .o_cmp_valid     (cmp_seg_valid),
      .i_cmp_pop       (cmp_seg_pop),
      .o_cmp_data      (cmp_seg_data),
      .o_cmp_err       (cmp_seg_err),
      .i_refill_valid  (refill_valid),
      .o_refill_ready  (refill_ready),
      .i_refill_addr   (refill_addr),
      .o_refill_beat   (refill_beat),
      .o_refill_line   (refill_line),
      .o_refill_data   (refill_data),
      .o_refill_last   (refill_last),
      .o_refill_err    (refill_err),
      .i_ring_valid    (ring_rd_valid),
      .o_ring_ready    (ring_rd_ready),
      .i_ring_addr     (ring_rd_addr),
      .o_ring_rsp_valid(ring_rsp_valid),
      .o_ring_rsp_data (ring_rsp_data),
      .o_ring_rsp_err  (ring_rsp_err),
      .i_tab_valid     (tab_valid),
      .i_tab_region    (tab_region),
      .i_tab_first     (tab_first),
      .i_tab_last      (tab_last),
      .i_bad_valid     (bad_valid),
      .i_bad_block     (bad_block),
      .i_bad_lines     (bad_lines),
      .i_bad_all       (bad_all),
      .o_ar_valid      (o_ar_valid),
      .i_ar_ready      (i_ar_ready),
      .o_ar            (o_ar),
      .i_r_valid       (i_r_valid),
      .o_r_ready       (o_r_ready),
      .i_r             (i_r),
      .o_rd_err        (rd_err)
  );

  assign o_out_ready = i_rst_n && out_ready;

  // Answers to mly_reasm: allocations first, then writes, compares and read data. A choice offered
  // and not taken is kept, so the answer stays stable while it waits.
  typedef enum logic [1:0] {
    RS_ALLOC,
    RS_WRITE,
    RS_COMPARE,
    RS_READ
  } rs_src_e;

  rs_src_e pick;
  rs_src_e pick_r;
  logic hold_r;
  rs_src_e sel;

  always_comb begin
    if (alloc_rsp_valid) pick = RS_ALLOC;
    else if (write_rsp_valid) pick = RS_WRITE;
    else if (compare_rsp_valid) pick = RS_COMPARE;
    else pick = RS_READ;
  end

  assign sel = hold_r ? pick_r : pick;
  assign o_rs_valid = alloc_rsp_valid || write_rsp_valid || compare_rsp_valid || read_rsp_valid;

  always_comb begin
    case (sel)
      RS_ALLOC: o_rs = alloc_rsp;
      RS_WRITE: o_rs = write_rsp;
      RS_COMPARE: o_rs = compare_rsp;
      default: o_rs = read_rsp;
    endcase
  end

  assign alloc_rsp_ready = i_rs_ready && sel == RS_ALLOC;
  assign write_rsp_ready = i_rs_ready && sel == RS_WRITE;
  assign compare_rsp_ready = i_rs_ready && sel == RS_COMPARE;
  assign read_rsp_ready = i_rs_ready && sel == RS_READ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      pick_r <= RS_ALLOC;
    end else begin
      hold_r <= o_rs_valid && !i_rs_ready;
      pick_r <= sel;
    end
  end

  // Memory-error events
  // Failed bursts are only counted per kind while they wait, so a burst of errors costs no queue.
  // A count at its limit drops the event and counts it like a full event queue would.
  logic [EVT_WAIT_W-1:0] rd_wait_r;
  logic [EVT_WAIT_W-1:0] wr_wait_r;
  logic                  evt_valid_r;
  logic                  evt_write_r;
  logic                  prefer_write_r;
  logic                  evt_load;
  logic                  load_write;
  logic                  rd_full;
  logic                  wr_full;
  logic                  evt_drop;

  assign evt_load = !evt_valid_r || i_evt_ready;
  assign load_write = wr_wait_r != '0 && (rd_wait_r == '0 || prefer_write_r);
  assign rd_full = rd_wait_r == '1;
  assign wr_full = wr_wait_r == '1;
  assign evt_drop = (rd_err && rd_full) || (wr_err && wr_full);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= '0;
      wr_wait_r <= '0;
      evt_valid_r <= 1'b0;
      evt_write_r <= 1'b0;
      prefer_write_r <= 1'b0;
    end else begin
      rd_wait_r <= rd_wait_r + EVT_WAIT_W'(rd_err && !rd_full)
          - EVT_WAIT_W'(evt_load && rd_wait_r != '0 && !load_write);
      wr_wait_r <= wr_wait_r + EVT_WAIT_W'(wr_err && !wr_full)
          - EVT_WAIT_W'(evt_load && load_write);
      if (evt_load) begin
        evt_valid_r <= rd_wait_r != '0 || wr_wait_r != '0;
        evt_write_r <= load_write;
        if (rd_wait_r != '0 || wr_wait_r != '0) prefer_write_r <= !load_write;
      end
    end
  end

  always_comb begin
    o_evt = '0;
    o_evt.body.etype = EVT_MEM_ERROR;
    o_evt.body.status[1:0] = SEG_PORT;
    o_evt.body.status[2] = evt_write_r;
  end

  assign o_evt_valid = evt_valid_r;

  always_comb begin
    o_cnt_inc = quota_cnt;
    o_cnt_inc[CNT_SEG_RD_ERR] = rd_err;
    o_cnt_inc[CNT_SEG_WR_ERR] = wr_err;
    o_cnt_inc[CNT_EVT_DROP] = evt_drop;
  end

`ifndef SYNTHESIS
  a_rs_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rs_valid && !i_rs_ready |=> o_rs_valid && $stable(
      o_rs
  ));
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(
      o_evt
  ));
  a_rq_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rq_valid |-> to_quota || to_read || to_write || to_compare);
`endif

endmodule
