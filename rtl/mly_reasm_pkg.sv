// Types internal to the out-of-order path
package mly_reasm_pkg;
  import mly_pkg::*;

  // The helpers below take whole descriptors and read a few fields of them
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned SLOT_W = IFT_W;
  localparam int unsigned STATE_ADDR_W = SLOT_W + 1;
  localparam int unsigned STATES = 2 * IFT_ENTRIES;
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned OFFSET_W = 48;
  localparam int unsigned RANGE_W = $clog2(MAX_RANGES + 1);

  // Buffered bytes stay within this many bytes of rcv_nxt, and rebased positions fit REL_W bits
  localparam int unsigned WINDOW = 16384;
  localparam int unsigned REL_W = 16;

  // Segment-memory index of a buffered direction: one block per 256-byte slice of the stream
  localparam int unsigned SLICES = 64;
  localparam int unsigned SLOT_BITS = $clog2(SLICES);
  localparam int unsigned SLICE_BYTES = 256;
  localparam int unsigned HELD_BLOCKS_W = 16;
  localparam int unsigned COUNT_W = $clog2(SLICES + 1);
  localparam int unsigned SLOT_ADDR_W = STATE_ADDR_W - 1;

  // Segment-memory lines that an overlap compare reads, counted per range and summed modulo 256
  localparam int unsigned CMP_LINES_W = 8;

  // Slices one segment can touch, and the blocks of those slices that a copy or compare job carries
  localparam int unsigned JOB_SLICES = MAX_FRAME / SLICE_BYTES + 1;
  localparam int unsigned JOB_SLICE_W = $clog2(JOB_SLICES);

  // Index block entries: a data block holds the slice, its copy failed, and ten bits of the
  // direction's range attributes (the timestamp of each range, then its conflict mark)
  localparam int unsigned IDX_VALID_BIT = 31;
  localparam int unsigned IDX_BAD_BIT = 30;
  localparam int unsigned IDX_ATTR_LSB = 20;
  localparam int unsigned IDX_ATTR_W = 10;
  localparam int unsigned ATTR_W = SLICES * IDX_ATTR_W;
  localparam int unsigned ATTR_CONFLICT = MAX_RANGES * TS_W;

  // Record bits past the fields of the package layout: the sender charged for the record, the
  // sender of each direction (set when it is the flow key's hi endpoint), then for each direction
  // whether its count of processed items is untracked
  localparam int unsigned REC_SRC_BIT = 1624;
  localparam int unsigned REC_UNTRACKED_BIT = REC_SRC_BIT + 3;

  // Answer kinds in the top bits of a segment-buffer tag
  localparam logic [1:0] TAG_ALLOC = 2'd0;
  localparam logic [1:0] TAG_COPY = 2'd1;
  localparam logic [1:0] TAG_META = 2'd2;
  localparam logic [1:0] TAG_OVERLAP = 2'd3;

  // Item kinds inside the unit
  typedef enum logic [2:0] {
    KIND_DATA = 3'd0,
    KIND_ACK = 3'd1,
    KIND_ABANDON = 3'd2,
    KIND_RETIRE_ONLY = 3'd3,
    KIND_AGE = 3'd4,
    KIND_COPIED = 3'd5
  } item_kind_e;

  // Fields of an rseg_t that the pipeline carries
  typedef struct packed {
    item_kind_e kind;
    logic internal;
    // Part of an engine's end item, and whether an RST ended the flow
    logic end_item;
    logic end_rst;
    logic [ENGINE_W-1:0] engine;
    logic [ECELL_W-1:0] ecell;
    flow_id_t flow_id;
    logic rdir;
    logic cdir;
    logic counted;
    logic retire;
    logic fresh;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [15:0] len;
    logic fin;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] pl_offset;
    logic [TS_W-1:0] ts;
    logic [15:0] h2_low;
    logic udp;
    logic evict;
    logic src_ipv6;
    logic [127:0] src_addr;
    flow_key_t key;
    // Second pass of a segment after its block allocations, and whether they all succeeded
    logic pass2;
    logic granted;
    // Overlap policy of the segment, as the engine sampled it
    logic last_wins;
    // The acknowledgment part taken ahead of this segment passed a hole of the other direction
    logic ack_path;
    rpos_t pos;
    // The flow record's pointer to the reassembly record, and the pass after its load
    logic rrec_valid;
    logic [BLOCK_W-1:0] rrec_block;
    logic loaded;
    // The sender is the flow key's hi endpoint
    logic src_hi;
    // Slices whose copy or overlap write failed, marked when the item passes the last stage
    logic [SLICES-1:0] bad;
    // The item waits for a record load, a compare or an allocation, and the packet-store cells of
    // its frame
    logic waiting;
    logic [5:0] cells;
  } ritem_t;

  // What the pipeline keeps of one direction of one slot
  typedef struct packed {
    flow_id_t flow_id;
    logic [31:0] rcv_nxt;
    logic [OFFSET_W-1:0] offset;
    logic [5:0] processed;
    // The count restarted without a fresh segment, so it no longer matches the engine's
    logic untracked;
  } rstate_t;

  // One buffered range: bytes [start, stop) in the data blocks of its slices
  typedef struct packed {
    logic [31:0] start;
    logic [31:0] stop;
    logic fin;
    logic conflict;
    logic [TS_W-1:0] ts;
  } hrange_t;

  // Slot rows of one direction. The first is read at acceptance for the decision, the second in
  // stage 3 for the index and the blocks.
  typedef struct packed {
    logic loaded;
    logic [RANGE_W-1:0] count;
    hrange_t [MAX_RANGES-1:0] ranges;
    logic [RTIME_W-1:0] hole_since;
    logic [5:0] processed;
    logic untracked;
    logic [SLICES-1:0] index_valid;
    logic [COUNT_W-1:0] blocks;
  } slot_dir_t;

  typedef struct packed {
    logic [SLICES-1:0] bad;
    logic [BLOCK_W-1:0] index_block;
    logic [31:0] window_base;
    logic src_ipv6;
    logic src_hi;
    logic [127:0] src_addr;
    logic [SLICES-1:0][BLOCK_W-1:0] index;
  } slot_index_t;

  // Flow fields of a slot: the reassembly record and the sender charged for it
  typedef struct packed {
    logic [BLOCK_W-1:0] record_block;
    logic record_ipv6;
    logic record_src_hi;
    logic [127:0] record_addr;
  } slot_flow_t;

  // A run of bytes leaving the unit, optionally after a gap that ends where it starts. A run from
  // segment memory leaves as one record per slice, and free_last says whether the block of its
  // last slice is done with.
  typedef struct packed {
    logic valid;
    logic [REL_W-1:0] gap;
    logic [OFFSET_W-1:0] offset;
    logic [REL_W-1:0] len;
    logic fin;
    logic conflict;
    logic segment;
    // Only the gap leaves, for an acknowledgment inside the lowest hole
    logic gap_only;
    logic free_last;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] byte_offset;
    logic [TS_W-1:0] ts;
  } rout_t;

  // A frame run ahead of each range and the range itself, then the run after the last range
  localparam int unsigned OUTS = 2 * MAX_RANGES + 1;

  // New bytes of one segment to copy into their blocks, positions rebased to rcv_nxt
  typedef struct packed {
    logic [15:0] base;
    logic [REL_W-1:0] start;
    logic [REL_W-1:0] stop;
    logic [MAX_RANGES-1:0] valid;
    logic [MAX_RANGES-1:0][REL_W-1:0] start_rel;
    logic [MAX_RANGES-1:0][REL_W-1:0] stop_rel;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] byte_base;
    logic [ENGINE_W-1:0] engine;
    logic [ECELL_W-1:0] ecell;
    logic cdir;
    flow_id_t flow_id;
    // Blocks of the slices from the one that holds the first byte of the segment on
    logic [SLOT_BITS-1:0] first_slice;
    logic [JOB_SLICES-1:0][BLOCK_W-1:0] blocks;
  } copy_job_t;

  // Segment-memory upkeep of one item: writes of the reassembly record and the index, and frees of
  // the blocks that held them
  typedef struct packed {
    logic [SLOT_ADDR_W-1:0] slot;
    logic dir;
    logic write_record;
    logic write_dir;
    logic dir_clear;
    logic [SLICES-1:0] entries;
    logic free_index;
    logic free_record;
    logic [BLOCK_W-1:0] record_block;
    logic [BLOCK_W-1:0] index_block;
    flow_key_t key;
    flow_id_t flow_id;
    logic [5:0] processed;
    logic [31:0] window_base;
    // What the writes and frees need of the slot, as the last stage left it
    hrange_t [MAX_RANGES-1:0] ranges;
    logic [RANGE_W-1:0] count;
    logic [RTIME_W-1:0] hole_since;
    logic src_ipv6;
    logic [127:0] src_addr;
    logic record_src_ipv6;
    logic [127:0] record_src_addr;
    logic [SLOT_BITS-1:0] first_slice;
    logic [JOB_SLICES-1:0][BLOCK_W-1:0] blocks;
  } meta_job_t;

  // Everything one item returns to its engine
  typedef struct packed {
    logic [ECELL_W-1:0] ecell;
    logic dir;
    logic rdir;
    flow_id_t flow_id;
    logic [15:0] h2_low;
    logic udp;
    logic [TS_W-1:0] ts;
    rout_t [OUTS-1:0] outs;
    // The last record of this result is the last of its flow
    logic end_last;
    logic end_rst;
    logic status_valid;
    logic handback_valid;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [5:0] processed;
    logic ooo_segment;
    logic [RANGE_W-1:0] range_count;
    logic [HOLE_END_W-1:0] hole_end;
    logic fin;
    logic [7:0] anomalies;
    // The direction's index as the item found it, for the records of its blocks
    logic [SLICES-1:0][BLOCK_W-1:0] index;
    logic [SLICES-1:0] bad;
    logic src_ipv6;
    logic [127:0] src_addr;
    logic [11:0] blocks;
    logic at_quota;
    logic rrec_valid;
    logic [BLOCK_W-1:0] rrec_block;
    logic held_retire;
    logic [PS_CELL_W-1:0] held_cell;
    logic retire;
    logic free_frame;
    logic [PS_CELL_W-1:0] store_cell;
  } rres_t;

  // Blocks of the slices a job can touch, from the slice of its first byte on
  function automatic logic [JOB_SLICES-1:0][BLOCK_W-1:0] job_blocks(
      logic [SLICES-1:0][BLOCK_W-1:0] index, logic [SLOT_BITS-1:0] first);
    logic [JOB_SLICES-1:0][BLOCK_W-1:0] blocks;
    for (int k = 0; k < JOB_SLICES; k++) begin
      blocks[k] = index[SLOT_BITS'(first+SLOT_BITS'(k))];
    end
    return blocks;
  endfunction

  function automatic logic seq_before(logic [31:0] a, logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  // Slots of the index that the stream bytes [start, start + len) fall in, len at least one
  function automatic logic [SLICES-1:0] slot_mask(logic [15:0] start, logic [15:0] len);
    logic [16:0] first;
    logic [16:0] last;
    logic [16:0] count;
    logic [2*SLICES-1:0] run;
    first = 17'(start) >> 8;
    last = (17'(start) + 17'(len) - 17'd1) >> 8;
    count = last - first + 17'd1;
    run   = (count >= 17'(SLICES)) ? (2 * SLICES)'({SLICES{1'b1}}) :
        ((2 * SLICES)'(1) << count) - (2 * SLICES)'(1);
    run = run << first[SLOT_BITS-1:0];
    return run[SLICES-1:0] | run[2*SLICES-1:SLICES];
  endfunction

  // Packet-store cells of the frame an engine item holds
  function automatic logic [5:0] frame_cells(rseg_t seg);
    return (seg.desc.kind == KIND_PKT) ? 6'((32'(seg.desc.pkt.frame_len) + 63) >> 6) : '0;
  endfunction

  // An engine item that touches two directions is taken twice: a data segment first as the
  // acknowledgment of the other direction when that one holds or may hold ranges, and a command
  // once per direction
  function automatic logic two_parts(rseg_t seg, logic other_busy);
    logic data;
    data = seg.desc.pkt.pl_len != '0 || seg.desc.pkt.flags.fin;
    return seg.op != ROP_SEGMENT || (data && seg.desc.pkt.flags.ack && other_busy);
  endfunction

  // Pipeline item of an engine item, or of its first part
  function automatic ritem_t take_item(rseg_t seg, logic [ENGINE_W-1:0] engine, logic first);
    ritem_t item;
    logic   data;
    data = seg.desc.pkt.pl_len != '0 || seg.desc.pkt.flags.fin;
    item.internal = 1'b0;
    item.bad = '0;
    item.waiting = 1'b0;
    item.cells = frame_cells(seg);
    item.end_item = seg.op == ROP_END;
    item.end_rst = seg.op == ROP_END && seg.desc.kind == KIND_PKT && seg.desc.pkt.flags.rst;
    item.engine = engine;
    item.ecell = seg.ecell;
    item.flow_id = seg.flow_id;
    item.rdir = seg.rdir;
    item.seq = seg.desc.pkt.seq;
    item.ack = seg.desc.pkt.ack;
    item.len = seg.desc.pkt.pl_len;
    item.fin = seg.desc.pkt.flags.fin;
    item.store_cell = seg.desc.pkt.store_cell;
    item.pl_offset = seg.desc.pkt.pl_offset;
    item.ts = seg.desc.pkt.ts;
    item.h2_low = seg.desc.h2[15:0];
    item.udp = seg.desc.key.proto == PROTO_UDP;
    item.evict = seg.op == ROP_EVICT;
    item.src_ipv6 = seg.desc.key.ipv6;
    item.src_addr = seg.desc.dir ? seg.desc.key.addr_hi : seg.desc.key.addr_lo;
    item.key = seg.desc.key;
    item.pass2 = 1'b0;
    item.granted = 1'b0;
    item.rrec_valid = seg.rrec_valid;
    item.rrec_block = seg.rrec_block;
    item.loaded = 1'b0;
    item.src_hi = seg.desc.dir;
    item.last_wins = seg.desc.pkt.mode.overlap_last_wins;
    item.ack_path = 1'b0;
    item.retire = !first && !(seg.op == ROP_END && seg.no_retire);
    item.fresh = seg.op == ROP_SEGMENT && seg.fresh && data && !first;
    item.counted = seg.op == ROP_SEGMENT && !first;
    item.pos = seg.reverse;
    if (seg.op != ROP_SEGMENT) begin
      item.kind = (seg.op == ROP_AGE) ? KIND_AGE : KIND_ABANDON;
      item.cdir = !first;
      if (item.cdir == seg.rdir) begin
        item.pos = '{rcv_nxt: seg.rcv_nxt, wrap: seg.wrap, isn: seg.isn};
      end
    end else if (data && !first) begin
      item.kind = KIND_DATA;
      item.cdir = seg.rdir;
      item.pos  = '{rcv_nxt: seg.rcv_nxt, wrap: seg.wrap, isn: seg.isn};
    end else if (seg.desc.pkt.flags.ack) begin
      item.kind = KIND_ACK;
      item.cdir = !seg.rdir;
    end else begin
      item.kind = KIND_RETIRE_ONLY;
      item.cdir = !seg.rdir;
    end
    return item;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
