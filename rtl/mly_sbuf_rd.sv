// Read side of the segment port. Five readers (mly_out, mly_reasm, free-stack refill, eviction
// list and the compare) each have their own AXI ID, so answers come back in order per reader. A read is issued only
// when no write to its lines is in the write table and its answer has a reserved place, which
// lets the read data channel run without back-pressure.
module mly_sbuf_rd
  import mly_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned OUT_READS = 8,
    parameter int unsigned RQ_BEATS = 16,
    parameter int unsigned CMP_BEATS = 8,
    parameter int unsigned BAD_ENTRIES = 16,
    localparam int unsigned REGION_W = AXI_ADDR_W - $clog2(BLOCK_BYTES)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // mly_out
    input  logic                                              i_out_valid,
    output logic                                              o_out_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Requests stay inside one block, and addresses are whole lines
    input  ps_rd_req_t                                        i_out,
    input  logic       [    BLOCK_W-1:0]                      i_out_block,
    input  logic                                              i_out_free,
    output logic                                              o_out_rsp_valid,
    output ps_rd_rsp_t                                        o_out_rsp,
    output logic                                              o_out_rsp_err,
    output logic                                              o_free_valid,
    input  logic                                              i_free_ready,
    output logic       [    BLOCK_W-1:0]                      o_free_block,
    // SB_READ of mly_reasm
    input  logic                                              i_rq_valid,
    output logic                                              o_rq_ready,
    input  sb_req_t                                           i_rq,
    output logic                                              o_rsp_valid,
    input  logic                                              i_rsp_ready,
    output sb_rsp_t                                           o_rsp,
    // Compare reads
    input  logic                                              i_cmp_valid,
    output logic                                              o_cmp_ready,
    input  logic       [    BLOCK_W-1:0]                      i_cmp_block,
    input  logic       [     LINE_W-1:0]                      i_cmp_first,
    input  logic       [     LINE_W-1:0]                      i_cmp_last,
    output logic                                              o_cmp_valid,
    input  logic                                              i_cmp_pop,
    output logic       [     DATA_W-1:0]                      o_cmp_data,
    output logic                                              o_cmp_err,
    // Free-stack refill
    input  logic                                              i_refill_valid,
    output logic                                              o_refill_ready,
    input  logic       [ AXI_ADDR_W-1:0]                      i_refill_addr,
    output logic                                              o_refill_beat,
    output logic       [     LINE_W-1:0]                      o_refill_line,
    output logic       [     DATA_W-1:0]                      o_refill_data,
    output logic                                              o_refill_last,
    output logic                                              o_refill_err,
    // Eviction list
    input  logic                                              i_ring_valid,
    output logic                                              o_ring_ready,
    input  logic       [ AXI_ADDR_W-1:0]                      i_ring_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              o_ring_rsp_valid,
    output logic       [     DATA_W-1:0]                      o_ring_rsp_data,
    output logic                                              o_ring_rsp_err,
    // Write table
    input  logic       [    ENTRIES-1:0]                      i_tab_valid,
    input  logic       [    ENTRIES-1:0][       REGION_W-1:0] i_tab_region,
    input  logic       [    ENTRIES-1:0][         LINE_W-1:0] i_tab_first,
    input  logic       [    ENTRIES-1:0][         LINE_W-1:0] i_tab_last,
    // Lines whose write failed
    input  logic       [BAD_ENTRIES-1:0]                      i_bad_valid,
    input  logic       [BAD_ENTRIES-1:0][        BLOCK_W-1:0] i_bad_block,
    input  logic       [BAD_ENTRIES-1:0][LINES_PER_BLOCK-1:0] i_bad_lines,
    input  logic                                              i_bad_all,
    // Segment port
    output logic                                              o_ar_valid,
    input  logic                                              i_ar_ready,
    output axi_a_t                                            o_ar,
    input  logic                                              i_r_valid,
    output logic                                              o_r_ready,
    input  axi_r_t                                            i_r,
    output logic                                              o_rd_err
);

  localparam int unsigned READERS = 5;
  localparam int unsigned RD_OUT = 0;
  localparam int unsigned RD_RQ = 1;
  localparam int unsigned RD_STACK = 2;
  localparam int unsigned RD_RING = 3;
  localparam int unsigned RD_CMP = 4;
  localparam int unsigned ID_LOW = $clog2(READERS);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_READS + 1);
  localparam int unsigned RQ_CNT_W = $clog2(RQ_BEATS + 1);
  localparam int unsigned CMP_CNT_W = $clog2(CMP_BEATS + 1);

  typedef struct packed {
    logic [REGION_W-1:0] region;
    logic [LINE_W-1:0]   first;
    logic [LINE_W-1:0]   last;
  } span_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [LINE_W-1:0] first;
    logic [LINE_W-1:0] last;
    logic [7:0] tag;
    logic free;
  } out_req_t;

  typedef struct packed {
    logic [BLOCK_W-1:0]  block;
    logic [LINE_W-1:0]   first;
    logic [LINE_W-1:0]   last;
    logic [SB_TAG_W-1:0] tag;
  } rq_req_t;

  // Request queues
  out_req_t out_in;
  out_req_t out_head;
  logic out_valid;
  rq_req_t rq_in;
  rq_req_t rq_head;
  logic rq_valid;
  logic [READERS-1:0] grant;
  logic load;

  assign out_in = '{
          block: i_out_block,
          first: i_out.first_beat[LINE_W-1:0],
          last: LINE_W'(i_out.first_beat[LINE_W-1:0] + LINE_W'(i_out.beats - 1'b1)),
          tag: i_out.tag,
          free: i_out_free
      };
  assign rq_in = '{
          block: i_rq.block,
          first: i_rq.line,
          last: i_rq.line + i_rq.count,
          tag: i_rq.tag
      };

  mly_fifo #(
      .WIDTH($bits(out_req_t)),
      .DEPTH(2)
  ) u_out_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_out_valid),
      .o_ready(o_out_ready),
      .i_data (out_in),
      .o_valid(out_valid),
      .i_ready(load && grant[RD_OUT]),
      .o_data (out_head),
      .o_count()
  );

  mly_fifo #(
      .WIDTH($bits(rq_req_t)),
      .DEPTH(4)
  ) u_rq_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rq_valid),
      .o_ready(o_rq_ready),
      .i_data (rq_in),
      .o_valid(rq_valid),
      .i_ready(load && grant[RD_RQ]),
      .o_data (rq_head),
      .o_count()
  );

  rq_req_t cmp_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // Compares are answered in order, so they carry no tag
  rq_req_t cmp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmp_valid;

  assign cmp_in = '{block: i_cmp_block, first: i_cmp_first, last: i_cmp_last, tag: '0};

  mly_fifo #(
      .WIDTH($bits(rq_req_t)),
      .DEPTH(2)
  ) u_cmp_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmp_valid),
      .o_ready(o_cmp_ready),
      .i_data (cmp_in),
      .o_valid(cmp_valid),
      .i_ready(load && grant[RD_CMP]),
      .o_data (cmp_head),
      .o_count()
  );

  // Reader heads against the write table
  span_t [READERS-1:0] span;
  logic [READERS-1:0] meets;
  logic [READERS-1:0] want;
  logic [OUT_CNT_W-1:0] out_open;
  logic [OUT_CNT_W-1:0] out_free_count;
  logic [RQ_CNT_W-1:0] rq_reserved_r;
  logic stack_open_r;
  logic ring_open_r;
  logic [CMP_CNT_W-1:0] cmp_reserved_r;

  assign span[RD_OUT] = '{
          region: REGION_W'(out_head.block),
          first: out_head.first,
          last: out_head.last
      };
  assign span[RD_RQ] = '{
          region: REGION_W'(rq_head.block),
          first: rq_head.first,
          last: rq_head.last
      };
  assign span[RD_CMP] = '{
          region: REGION_W'(cmp_head.block),
          first: cmp_head.first,
          last: cmp_head.last
      };
  assign span[RD_STACK] = '{
          region: i_refill_addr[AXI_ADDR_W-1-:REGION_W],
          first: '0,
          last: LINE_W'(LINES_PER_BLOCK - 1)
      };
  assign span[RD_RING] = '{
          region: i_ring_addr[AXI_ADDR_W-1-:REGION_W],
          first: i_ring_addr[$clog2(BLOCK_BYTES)-1-:LINE_W],
          last: i_ring_addr[$clog2(BLOCK_BYTES)-1-:LINE_W]
      };

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      meets[reader] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (i_tab_valid[e] && i_tab_region[e] == span[reader].region &&
            i_tab_first[e] <= span[reader].last && span[reader].first <= i_tab_last[e]) begin
          meets[reader] = 1'b1;
        end
      end
    end
  end

  // Reads of lines whose write failed are answered with an error
  /* verilator lint_off UNUSEDSIGNAL */
  // The free stack and the eviction list are never marked
  logic [READERS-1:0] poison;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      logic [LINES_PER_BLOCK-1:0] span_lines;
      for (int line = 0; line < LINES_PER_BLOCK; line++) begin
        span_lines[line] = LINE_W'(line) >= span[reader].first &&
            LINE_W'(line) <= span[reader].last;
      end
      poison[reader] = i_bad_all;
      for (int e = 0; e < BAD_ENTRIES; e++) begin
        if (i_bad_valid[e] && REGION_W'(i_bad_block[e]) == span[reader].region &&
            (i_bad_lines[e] & span_lines) != '0) begin
          poison[reader] = 1'b1;
        end
      end
    end
  end

  assign want[RD_OUT] = out_valid && !meets[RD_OUT] &&
      (32'(out_open) + 32'(out_free_count) < OUT_READS);
  assign want[RD_RQ] = rq_valid && !meets[RD_RQ] &&
      (32'(rq_reserved_r) + 32'(rq_head.last - rq_head.first) + 1 <= RQ_BEATS);
  assign want[RD_STACK] = i_refill_valid && !meets[RD_STACK] && !stack_open_r;
  assign want[RD_RING] = i_ring_valid && !meets[RD_RING] && !ring_open_r;
  assign want[RD_CMP] = cmp_valid && !meets[RD_CMP] &&
      (32'(cmp_reserved_r) + 32'(cmp_head.last - cmp_head.first) + 1 <= CMP_BEATS);

  // Address register
  logic [$clog2(READERS)-1:0] grant_index;
  logic any;
  logic ar_valid_r;
  axi_a_t ar_r;
  axi_a_t ar_nxt;

  mly_rr_arb #(
      .N(READERS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (want),
      .i_advance(load),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (any)
  );

  assign load = any && (!ar_valid_r || i_ar_ready);
  assign o_refill_ready = load && grant[RD_STACK];
  assign o_ring_ready = load && grant[RD_RING];

  always_comb begin
    ar_nxt.id   = AXI_ID_W'(grant_index);
    ar_nxt.addr = {span[grant_index].region, span[grant_index].first, 6'b0};
    ar_nxt.len  = AXI_LEN_W'(span[grant_index].last - span[grant_index].first);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) ar_r <= ar_nxt;
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // Answers
  logic [READERS-1:0] beat;
  logic [READERS-1:0][LINE_W-1:0] line_r;
  logic [READERS-1:0] err_r;
  logic r_err;
  logic r_end;

  assign o_r_ready = i_rst_n;
  assign r_err = i_r.resp != AXI_OKAY;
  assign r_end = i_r_valid && i_r.last;
  assign o_rd_err = r_end && (r_err || err_r[i_r.id[ID_LOW-1:0]]);

  always_comb begin
    beat = '0;
    if (i_r_valid) beat[i_r.id[ID_LOW-1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
      stack_open_r <= 1'b0;
      ring_open_r <= 1'b0;
    end else begin
      for (int reader = 0; reader < READERS; reader++) begin
        if (beat[reader]) err_r[reader] <= !i_r.last && (err_r[reader] || r_err);
      end
      if (o_refill_ready) stack_open_r <= 1'b1;
      else if (r_end && beat[RD_STACK]) stack_open_r <= 1'b0;
      if (o_ring_ready) ring_open_r <= 1'b1;
      else if (r_end && beat[RD_RING]) ring_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      for (int reader = 0; reader < READERS; reader++) begin
        if (beat[reader]) line_r[reader] <= i_r.last ? '0 : line_r[reader] + 1'b1;
      end
    end
  end

  // Poison flags of open reads, one FIFO per reader of data blocks
  logic [READERS-1:0] poison_open;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_poison
    if (reader == RD_OUT || reader == RD_RQ || reader == RD_CMP) begin : g_data
      /* verilator lint_off PINCONNECTEMPTY */
      mly_fifo #(
          .WIDTH(1),
          .DEPTH((reader == RD_OUT) ? OUT_READS : (reader == RD_RQ) ? RQ_BEATS : CMP_BEATS)
      ) u_poison (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(load && grant[reader]),
          .o_ready(),
          .i_data (poison[reader]),
          .o_valid(),
          .i_ready(r_end && beat[reader]),
          .o_data (poison_open[reader]),
          .o_count()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_none
      assign poison_open[reader] = 1'b0;
    end
  end

  // mly_out: reads open in issue order, answered one registered beat at a time
  /* verilator lint_off UNUSEDSIGNAL */
  out_req_t out_open_head;
  rq_req_t rq_open_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_open_valid;
  logic out_rsp_valid_r;
  ps_rd_rsp_t out_rsp_r;
  logic out_err_r;

  mly_fifo #(
      .WIDTH($bits(out_req_t)),
      .DEPTH(OUT_READS)
  ) u_out_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load && grant[RD_OUT]),
      .o_ready(),
      .i_data (out_head),
      .o_valid(out_open_valid),
      .i_ready(r_end && beat[RD_OUT]),
      .o_data (out_open_head),
      .o_count(out_open)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rsp_valid_r <= 1'b0;
    end else begin
      out_rsp_valid_r <= beat[RD_OUT];
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat[RD_OUT]) begin
      out_rsp_r.data <= i_r.data;
      out_rsp_r.last <= i_r.last;
      out_rsp_r.tag <= out_open_head.tag;
      out_err_r <= r_err || poison_open[RD_OUT];
    end
  end

  assign o_out_rsp_valid = out_rsp_valid_r;
  assign o_out_rsp = out_rsp_r;
  assign o_out_rsp_err = out_err_r;

  // Blocks mly_out has read for the last time
  mly_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(OUT_READS)
  ) u_out_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_end && beat[RD_OUT] && out_open_head.free),
      .o_ready(),
      .i_data (out_open_head.block),
      .o_valid(o_free_valid),
      .i_ready(i_free_ready),
      .o_data (o_free_block),
      .o_count(out_free_count)
  );

  // mly_reasm: answers wait in a buffer whose room was reserved at issue
  logic rq_open_valid;
  sb_rsp_t rq_beat;
  logic rsp_pop;

  mly_fifo #(
      .WIDTH($bits(rq_req_t)),
      .DEPTH(RQ_BEATS)
  ) u_rq_open (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load && grant[RD_RQ]),
      .o_ready(),
      .i_data (rq_head),
      .o_valid(rq_open_valid),
      .i_ready(r_end && beat[RD_RQ]),
      .o_data (rq_open_head),
      .o_count()
  );

  always_comb begin
    rq_beat = '0;
    rq_beat.op = SB_READ;
    rq_beat.tag = rq_open_head.tag;
    rq_beat.status = (r_err || poison_open[RD_RQ]) ? SBS_ERR : SBS_OK;
    rq_beat.block = rq_open_head.block;
    rq_beat.line = rq_open_head.first + line_r[RD_RQ];
    rq_beat.last = i_r.last;
    rq_beat.data = i_r.data;
  end

  mly_fifo_ram #(
      .WIDTH($bits(sb_rsp_t)),
      .DEPTH(RQ_BEATS)
  ) u_rq_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat[RD_RQ]),
      .o_ready(),
      .i_data (rq_beat),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_ready),
      .o_data (o_rsp),
      .o_count()
  );

  assign rsp_pop = o_rsp_valid && i_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_reserved_r <= '0;
    end else begin
      rq_reserved_r <= rq_reserved_r - RQ_CNT_W'(rsp_pop) +
          ((load && grant[RD_RQ]) ? RQ_CNT_W'(rq_head.last - rq_head.first) + 1'b1 : '0);
    end
  end

  // Compare data, room reserved at issue
  logic cmp_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  mly_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(CMP_BEATS)
  ) u_cmp_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat[RD_CMP]),
      .o_ready(),
      .i_data ({i_r.data, r_err || poison_open[RD_CMP]}),
      .o_valid(o_cmp_valid),
      .i_ready(i_cmp_pop),
      .o_data ({o_cmp_data, o_cmp_err}),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cmp_pop = o_cmp_valid && i_cmp_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_reserved_r <= '0;
    end else begin
      cmp_reserved_r <= cmp_reserved_r - CMP_CNT_W'(cmp_pop) +
          ((load && grant[RD_CMP]) ? CMP_CNT_W'(cmp_head.last - cmp_head.first) + 1'b1 : '0);
    end
  end

  // Free stack and eviction list
  assign o_refill_beat = beat[RD_STACK];
  assign o_refill_line = line_r[RD_STACK];
  assign o_refill_data = i_r.data;
  assign o_refill_last = i_r.last;
  assign o_refill_err = r_err;
  assign o_ring_rsp_valid = beat[RD_RING];
  assign o_ring_rsp_data = i_r.data;
  assign o_ring_rsp_err = r_err;

`ifndef SYNTHESIS
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> 32'(i_r.id) < READERS);
  a_r_out_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[RD_OUT] |-> out_open_valid);
  a_r_rq_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[RD_RQ] |-> rq_open_valid);
  a_r_stack_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[RD_STACK] |-> stack_open_r);
  a_r_ring_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat[RD_RING] |-> ring_open_r);
  a_cmp_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cmp_reserved_r) <= CMP_BEATS);
  a_rq_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rq_reserved_r) <= RQ_BEATS);
  a_out_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_out_valid |-> i_out.beats != '0 && 32'(i_out.first_beat) + 32'(i_out.beats) <= LINES_PER_BLOCK);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));
  // No read is issued while a write of its lines waits for its answer
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> (meets & grant) == '0);
`endif

endmodule
