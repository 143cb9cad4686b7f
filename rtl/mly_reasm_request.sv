// Requests of the out-of-order units to mly_sbuf, by fixed priority: frames and blocks freed by the
// return queues first, then write-backs, record and index upkeep, record loads, allocations, copies
// and compares. A source keeps the port until its request is taken.
module mly_reasm_request
  import mly_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic    [NUM_ENGINES-1:0] i_free_valid,
    output logic    [NUM_ENGINES-1:0] o_free_ready,
    input  sb_req_t [NUM_ENGINES-1:0] i_free,
    input  logic                      i_wb_valid,
    output logic                      o_wb_ready,
    input  sb_req_t                   i_wb,
    input  logic                      i_meta_valid,
    output logic                      o_meta_ready,
    input  sb_req_t                   i_meta,
    input  logic                      i_load_valid,
    output logic                      o_load_ready,
    input  sb_req_t                   i_load,
    input  logic                      i_alloc_valid,
    output logic                      o_alloc_ready,
    input  sb_req_t                   i_alloc,
    input  logic                      i_copy_valid,
    output logic                      o_copy_ready,
    input  sb_req_t                   i_copy,
    input  logic                      i_cmp_valid,
    output logic                      o_cmp_ready,
    input  sb_req_t                   i_cmp,
    output logic                      o_rq_valid,
    input  logic                      i_rq_ready,
    output sb_req_t                   o_rq
);

  localparam int unsigned SOURCES = NUM_ENGINES + 6;
  localparam int unsigned SRC_W = $clog2(SOURCES);

  logic [SOURCES-1:0] want;
  logic [SOURCES-1:0] grant;
  logic [SRC_W-1:0] source;
  logic hold_r;
  logic [SRC_W-1:0] hold_source_r;

  always_comb begin
    want = {
      i_cmp_valid, i_copy_valid, i_alloc_valid, i_load_valid, i_meta_valid, i_wb_valid, i_free_valid
    };
    source = '0;
    if (hold_r) begin
      source = hold_source_r;
    end else begin
      for (int s = SOURCES - 1; s >= 0; s--) begin
        if (want[s]) begin
          source = SRC_W'(s);
        end
      end
    end
    o_rq_valid = i_rst_n && want[source];
    if (32'(source) < NUM_ENGINES) begin
      o_rq = i_free[source];
    end else if (32'(source) == NUM_ENGINES) begin
      o_rq = i_wb;
    end else if (32'(source) == NUM_ENGINES + 1) begin
      o_rq = i_meta;
    end else if (32'(source) == NUM_ENGINES + 2) begin
      o_rq = i_load;
    end else if (32'(source) == NUM_ENGINES + 3) begin
      o_rq = i_alloc;
    end else if (32'(source) == NUM_ENGINES + 4) begin
      o_rq = i_copy;
    end else begin
      o_rq = i_cmp;
    end
  end

  // Kept apart from the request mux, whose valid the segment buffer's ready depends on
  always_comb begin
    grant = '0;
    grant[source] = o_rq_valid && i_rq_ready;
  end

  assign o_free_ready  = grant[NUM_ENGINES-1:0];
  assign o_wb_ready    = grant[NUM_ENGINES];
  assign o_meta_ready  = grant[NUM_ENGINES+1];
  assign o_load_ready  = grant[NUM_ENGINES+2];
  assign o_alloc_ready = grant[NUM_ENGINES+3];
  assign o_copy_ready  = grant[NUM_ENGINES+4];
  assign o_cmp_ready   = grant[NUM_ENGINES+5];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_source_r <= '0;
    end else begin
      hold_r <= o_rq_valid && !i_rq_ready;
      hold_source_r <= source;
    end
  end

`ifndef SYNTHESIS
  a_rq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_valid && !i_rq_ready |=> o_rq_valid && $stable(
      o_rq
  ))
  else $error("mly_reasm: segment-buffer request changed while waiting");
`endif

endmodule
