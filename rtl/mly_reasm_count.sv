// Counter increments of the out-of-order path, registered once. Gap records are counted by mly_out
// as they leave.
module mly_reasm_count
  import mly_pkg::*;
  import mly_reasm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ritem_t                     i_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [SLOT_ADDR_W-1:0] i_slot,
    input  logic                       i_load,
    input  logic                       i_known,
    input  logic                       i_buffered,
    input  logic     [    RANGE_W-1:0] i_old_count,
    input  logic                       i_range_drop,
    input  logic                       i_quota_drop,
    input  logic                       i_quota_settle,
    input  logic     [ MAX_RANGES-1:0] i_released,
    input  logic                       i_trimmed,
    input  logic                       i_compare_skip,
    input  logic                       i_conflict,
    output cnt_inc_t                   o_cnt_inc
);

  logic [IFT_ENTRIES-1:0] evict_found_r;
  logic evict_count;
  cnt_inc_t cnt_nxt;

  // An eviction is counted once per flow, on the part that carries the retire, when either
  // direction held ranges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_found_r <= '0;
    end else if (i_valid && i_item.evict && !i_load) begin
      evict_found_r[i_slot] <= !i_item.retire && i_buffered && i_old_count != '0;
    end
  end

  assign evict_count = i_valid && i_item.evict && i_item.retire && !i_load &&
      ((i_buffered && i_old_count != '0) || evict_found_r[i_slot]);

  always_comb begin
    cnt_nxt = '0;
    cnt_nxt[CNT_RANGE_DROP] = i_valid && i_range_drop;
    cnt_nxt[CNT_QUOTA_DROP] = i_valid && i_quota_drop;
    cnt_nxt[CNT_OOO_DROP] = i_valid && (i_range_drop || i_quota_drop) && !i_quota_settle;
    cnt_nxt[CNT_HOLE_EXPIRED] = i_valid && i_item.kind == KIND_AGE && i_released != '0;
    cnt_nxt[CNT_SEG_EVICT] = evict_count;
    cnt_nxt[CNT_CONFLICT] = i_conflict;
    cnt_nxt[CNT_RETRANS_TRIM] = i_valid && i_known && i_trimmed;
    cnt_nxt[CNT_CMP_SKIP] = i_valid && i_compare_skip;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= cnt_nxt;
    end
  end

endmodule
