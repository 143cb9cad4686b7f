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

  // Fields of an rseg_t that the pipeline carries
  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [ECELL_W-1:0] ecell;
    rop_e op;
    flow_id_t flow_id;
    logic rdir;
    logic cdir;
    logic data;
    logic fresh;
    logic [31:0] seq;
    logic [15:0] len;
    logic fin;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] pl_offset;
    logic [TS_W-1:0] ts;
    logic [15:0] h2_low;
    logic udp;
    rpos_t pos;
  } ritem_t;

  // What the pipeline knows of one direction of one slot
  typedef struct packed {
    flow_id_t flow_id;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [5:0] processed;
  } rstate_t;

  // Everything one item returns to its engine, sent there as up to five return items
  typedef struct packed {
    logic [ECELL_W-1:0] ecell;
    logic dir;
    logic gap_valid;
    odesc_t gap;
    logic data_valid;
    odesc_t data;
    logic status_valid;
    logic handback_valid;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [5:0] processed;
    logic fin;
    logic [7:0] anomalies;
    logic free_frame;
    logic [PS_CELL_W-1:0] store_cell;
  } rres_t;

  function automatic logic seq_before(logic [31:0] a, logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  function automatic ritem_t take_item(rseg_t seg, logic [ENGINE_W-1:0] engine);
    ritem_t item;
    item.engine = engine;
    item.ecell = seg.ecell;
    item.op = seg.op;
    item.flow_id = seg.flow_id;
    item.rdir = seg.rdir;
    item.data = seg.desc.pkt.pl_len != '0 || seg.desc.pkt.flags.fin;
    item.cdir = item.data ? seg.rdir : !seg.rdir;
    item.fresh = seg.fresh && item.data;
    item.seq = seg.desc.pkt.seq;
    item.len = seg.desc.pkt.pl_len;
    item.fin = seg.desc.pkt.flags.fin;
    item.store_cell = seg.desc.pkt.store_cell;
    item.pl_offset = seg.desc.pkt.pl_offset;
    item.ts = seg.desc.pkt.ts;
    item.h2_low = seg.desc.h2[15:0];
    item.udp = seg.desc.key.proto == PROTO_UDP;
    if (item.data) begin
      item.pos = '{rcv_nxt: seg.rcv_nxt, wrap: seg.wrap, isn: seg.isn};
    end else begin
      item.pos = seg.reverse;
    end
    return item;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
