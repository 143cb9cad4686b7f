// Flow table hint array: two bits per bucket in single-port RAM words of sixteen buckets. The array
// is cut into banks of at most 16 macro tiles, and each bank takes its port inputs from registers of
// its own, so a lookup's bits come back three cycles after its read. An update reads its word and
// writes it three cycles later. The bits a lookup gets are patched with the updates that may not
// have reached the RAM when it read.
module mly_ftab_hint
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    parameter int unsigned LOG2_MAX = TAB_LOG2_MAX
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Lookup read, bits valid HINT_LATENCY cycles later for one cycle
    input  logic            i_rd_en,
    input  bucket_t         i_rd_bucket,
    output logic            o_rd_ready,
    output logic      [1:0] o_rd_bits,
    output bucket_t         o_rd_bucket,
    // Update of the masked bits of one bucket
    input  logic            i_upd_valid,
    output logic            o_upd_ready,
    input  hint_upd_t       i_upd
);

  localparam int unsigned DEPTH = (2 ** LOG2_MAX) / HINT_GROUP;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned TILE_WORDS = 2048;
  localparam int unsigned BANK_TILES = 16;
  localparam int unsigned BANK_DEPTH = (DEPTH < TILE_WORDS * BANK_TILES) ? DEPTH :
      TILE_WORDS * BANK_TILES;
  localparam int unsigned BANKS = DEPTH / BANK_DEPTH;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [HINT_WORD_W-1:0] word_t;

  function automatic addr_t word_of(bucket_t bucket);
    return addr_t'(bucket >> HINT_GROUP_W);
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(addr_t addr);
    return (BANKS > 1) ? BANK_W'(addr >> BANK_ADDR_W) : '0;
  endfunction

  // Bits of a bucket after an update, when the update is of that bucket
  // Updates: one waits, one is in its read-modify-write or was written last, and the one before
  logic upd_pend_r;
  hint_upd_t upd_pend_data_r;
  logic [1:0] upd_seen_r;
  hint_upd_t upd_r;
  hint_upd_t upd_old_r;
  logic [HINT_LATENCY-1:0] upd_stage_r;
  logic upd_start;
  logic upd_write;

  // Port of this cycle
  logic port_en;
  logic port_we;
  addr_t port_addr;
  word_t port_wdata;
  word_t rd_word_r;

  // Lookups on their way through the RAM
  logic [HINT_LATENCY-1:0] rd_stage_r;
  bucket_t [HINT_LATENCY-1:0] rd_bucket_r;

  assign upd_write   = upd_stage_r[HINT_LATENCY-1];
  assign upd_start   = upd_pend_r && (upd_stage_r == '0);
  assign o_upd_ready = !upd_pend_r;
  assign o_rd_ready  = !upd_write && !upd_start;

  // The write goes first, then a waiting update's read, then the lookup
  always_comb begin
    logic [HINT_GROUP_W-1:0] slot;
    port_en = upd_write || upd_start || i_rd_en;
    port_we = upd_write;
    if (upd_write) begin
      port_addr = word_of(upd_r.bucket);
    end else if (upd_start) begin
      port_addr = word_of(upd_pend_data_r.bucket);
    end else begin
      port_addr = word_of(i_rd_bucket);
    end
    port_wdata = rd_word_r;
    slot = upd_r.bucket[HINT_GROUP_W-1:0];
    for (int b = 0; b < 2; b++) begin
      if (upd_r.mask[b]) begin
        port_wdata[2*slot+b] = upd_r.value[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_pend_r  <= 1'b0;
      upd_seen_r  <= '0;
      upd_stage_r <= '0;
      rd_stage_r  <= '0;
    end else begin
      if (i_upd_valid && o_upd_ready) begin
        upd_pend_r <= 1'b1;
      end else if (upd_start) begin
        upd_pend_r <= 1'b0;
      end
      if (upd_start) begin
        upd_seen_r <= {upd_seen_r[0], 1'b1};
      end
      upd_stage_r <= {upd_stage_r[HINT_LATENCY-2:0], upd_start};
      rd_stage_r  <= {rd_stage_r[HINT_LATENCY-2:0], i_rd_en && o_rd_ready};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid && o_upd_ready) begin
      upd_pend_data_r <= i_upd;
    end
    if (upd_start) begin
      upd_r <= upd_pend_data_r;
      upd_old_r <= upd_r;
    end
    rd_bucket_r <= {rd_bucket_r[HINT_LATENCY-2:0], i_rd_bucket};
  end

  // Banks, each behind registered copies of the port
  logic [BANKS-1:0] bank_en_r;
  logic [BANKS-1:0] bank_we_r;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_r;
  word_t [BANKS-1:0] bank_wdata_r;
  word_t [BANKS-1:0] bank_rdata;
  logic [1:0][BANK_W-1:0] rd_bank_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    (* keep *)
    always_ff @(posedge i_clk) begin
      bank_en_r[bank] <= port_en && (bank_of(port_addr) == BANK_W'(bank));
      bank_we_r[bank] <= port_we;
      bank_addr_r[bank] <= BANK_ADDR_W'(port_addr);
      bank_wdata_r[bank] <= port_wdata;
    end

    mly_ram_sp #(
        .WIDTH(HINT_WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[bank]),
        .i_we   (bank_we_r[bank]),
        .i_addr (bank_addr_r[bank]),
        .i_wdata(bank_wdata_r[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r <= {rd_bank_r[0], bank_of(port_addr)};
    rd_word_r <= bank_rdata[rd_bank_r[1]];
  end

  // Bits of the lookup, with the last two updates started and the waiting one applied, oldest
  // first. Starts are four cycles apart, so every update that wrote after the lookup's read is among
  // them. An update of another bucket changes nothing, and an operation that updates the lookup's
  // bucket has finished before the lookup, which is then the only operation of the bucket in flight.
  always_comb begin
    bucket_t bucket;
    logic [1:0] bits;
    bucket = rd_bucket_r[HINT_LATENCY-1];
    bits = rd_word_r[2*bucket[HINT_GROUP_W-1:0]+:2];
    bits = hint_patched(bits, bucket, upd_seen_r[1], upd_old_r);
    bits = hint_patched(bits, bucket, upd_seen_r[0], upd_r);
    o_rd_bits = hint_patched(bits, bucket, upd_pend_r, upd_pend_data_r);
  end

  assign o_rd_bucket = rd_bucket_r[HINT_LATENCY-1];

`ifndef SYNTHESIS
  a_rd_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> o_rd_ready);
  a_upd_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> o_upd_ready);
  // One update at a time in the read-modify-write
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(upd_stage_r) <= 1);
  // The word read back in an update's write cycle is the update's own
  a_update_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_write |-> !rd_stage_r[HINT_LATENCY-1]);
`endif

endmodule
