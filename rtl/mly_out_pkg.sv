// Types private to the output unit
package mly_out_pkg;
  import mly_pkg::*;

  localparam int unsigned NUM_PRODUCERS = NUM_ENGINES;
  localparam int unsigned PRODUCER_W = $clog2(NUM_PRODUCERS);

  // Record geometry
  localparam int unsigned SHIFT_W = $clog2(BEAT_BYTES);
  localparam int unsigned FIRST_BEAT_W = 5;
  localparam int unsigned BEAT_CNT_W = 6;
  localparam int unsigned KEEP_CNT_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned REC_CELLS_W = 7;
  localparam int unsigned PL_W = 12;
  localparam int unsigned MAX_READ_BEATS = MAX_FRAME / BEAT_BYTES + 1;

  // Counters
  localparam int unsigned CREDIT_W = 20;
  localparam int unsigned QCELLS_W = 12;

  // One queued record, with its read geometry worked out at acceptance
  typedef struct packed {
    out_hdr_t hdr;
    out_src_e src;
    logic [PS_CELL_W-1:0] store_cell;
    logic [BLOCK_W-1:0] block;
    logic free_frame;
    logic [FIRST_BEAT_W-1:0] first_beat;
    logic [SHIFT_W-1:0] shift;
    logic [BEAT_CNT_W-1:0] read_beats;
    logic [BEAT_CNT_W-1:0] out_beats;
    logic [KEEP_CNT_W-1:0] last_bytes;
    logic [REC_CELLS_W-1:0] cells;
  } oq_entry_t;

  // A record on its way from the queues to the stream
  typedef struct packed {
    oq_entry_t entry;
    logic [QUEUE_W-1:0] dest;
  } orec_t;

  // A frame waiting to be freed, with what it held
  typedef struct packed {
    logic [PS_CELL_W-1:0] store_cell;
    logic [QUEUE_W-1:0] dest;
    logic [REC_CELLS_W-1:0] cells;
  } ofree_t;

  // Read geometry of a record. A gap or a record without a source carries no payload, whatever
  // its length says. A segment record's free_frame returns its block, not packet-store cells. A
  // free-only entry reads one line of its block with the free and sends nothing, so it needs no
  // credit.
  /* verilator lint_off UNUSEDSIGNAL */
  // The hash bits select the queue elsewhere
  function automatic oq_entry_t make_entry(odesc_t desc);
    /* verilator lint_on UNUSEDSIGNAL */
    oq_entry_t entry;
    logic [PL_W-1:0] payload;
    logic [PL_W:0] span;
    logic [PL_W:0] read_end;

    payload = (desc.hdr.rtype == REC_GAP || desc.src == OSRC_NONE) ? '0 : desc.hdr.len[PL_W-1:0];
    span = (desc.src == OSRC_STORE) ? (PL_W + 1)'(desc.byte_offset) + (PL_W + 1)'(payload) : '0;
    read_end = (PL_W + 1)'(desc.byte_offset[SHIFT_W-1:0]) + (PL_W + 1)'(payload) + (PL_W + 1)'(63);

    entry.hdr = desc.hdr;
    entry.src = desc.src;
    entry.store_cell = desc.store_cell;
    entry.block = desc.block;
    entry.free_frame = desc.free_frame;
    entry.first_beat = desc.byte_offset[SHIFT_W+:FIRST_BEAT_W];
    entry.shift = desc.byte_offset[SHIFT_W-1:0];
    entry.read_beats = (payload == '0) ? '0 : BEAT_CNT_W'(read_end >> SHIFT_W);
    entry.out_beats = (payload == '0) ? BEAT_CNT_W'(1) :
        BEAT_CNT_W'(((PL_W + 1)'(payload) + (PL_W + 1)'(63)) >> SHIFT_W);
    entry.last_bytes = (payload == '0) ? '0 :
        (payload[SHIFT_W-1:0] == '0) ? KEEP_CNT_W'(BEAT_BYTES) : KEEP_CNT_W'(payload[SHIFT_W-1:0]);
    if (desc.src == OSRC_FREE) begin
      entry.first_beat = '0;
      entry.shift = '0;
      entry.read_beats = BEAT_CNT_W'(1);
      entry.out_beats = '0;
      entry.last_bytes = '0;
    end
    if (!desc.free_frame || desc.src == OSRC_SEGMENT || desc.src == OSRC_FREE) begin
      entry.cells = '0;
    end else if (span == '0) begin
      entry.cells = REC_CELLS_W'(1);
    end else begin
      entry.cells = REC_CELLS_W'((span + (PL_W + 1)'(63)) >> SHIFT_W);
    end
    return entry;
  endfunction

endpackage
