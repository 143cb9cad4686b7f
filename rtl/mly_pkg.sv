// Shared types, record formats and unit boundaries of Malayaite-SFE
package mly_pkg;

  // Datapath widths
  localparam int unsigned DATA_W = 512;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = KEEP_W;
  localparam int unsigned TS_W = 64;
  localparam int unsigned RX_USER_W = TS_W + 2;
  localparam int unsigned HOST_W = 128;

  // Memory ports
  localparam int unsigned AXI_ADDR_W = 34;
  localparam int unsigned AXI_ID_W = 9;
  localparam int unsigned AXI_LEN_W = 8;

  // AXI4 channels of the memory ports (64-byte beats, INCR bursts)
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_a_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // Sizes
  localparam int unsigned NUM_ENGINES = 4;
  localparam int unsigned ENGINE_W = $clog2(NUM_ENGINES);
  localparam int unsigned CELLS_PER_ENGINE = 64;
  localparam int unsigned ECELL_W = $clog2(CELLS_PER_ENGINE);
  localparam int unsigned IFT_ENTRIES = NUM_ENGINES * CELLS_PER_ENGINE;
  localparam int unsigned IFT_W = $clog2(IFT_ENTRIES);
  localparam int unsigned TM_SLOTS = 256;
  localparam int unsigned TM_W = $clog2(TM_SLOTS);
  localparam int unsigned PS_CELLS = 1024;
  localparam int unsigned PS_CELL_W = $clog2(PS_CELLS);
  localparam int unsigned PS_BANK_CELLS = PS_CELLS / 2;
  localparam int unsigned CACHE_ENTRIES = 4096;
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned CACHE_SETS = CACHE_ENTRIES / CACHE_WAYS;
  localparam int unsigned CACHE_SET_W = $clog2(CACHE_SETS);
  localparam int unsigned NUM_QUEUES = 16;
  localparam int unsigned QUEUE_W = $clog2(NUM_QUEUES);
  localparam int unsigned HO_ENTRIES = 65536;
  localparam int unsigned HO_WAYS = 4;

  // Flow table geometry
  localparam int unsigned TAB_WAYS = 4;
  localparam int unsigned WAY_W = $clog2(TAB_WAYS);
  localparam int unsigned BUCKET_W = 22;
  localparam int unsigned TAB_LOG2_MIN = 4;
  localparam int unsigned TAB_LOG2_MAX = BUCKET_W;
  localparam int unsigned REC_BYTES = 128;
  localparam int unsigned REC_W = REC_BYTES * 8;
  localparam int unsigned GEN_W = 8;

  // Segment memory
  localparam int unsigned BLOCK_BYTES = 256;
  localparam int unsigned BLOCK_W = 20;
  localparam int unsigned RREC_W = BLOCK_BYTES * 8;
  localparam int unsigned MAX_RANGES = 8;

  // Frames
  localparam int unsigned MAX_FRAME = 2048;
  localparam int unsigned FLEN_W = $clog2(MAX_FRAME + 1);
  localparam int unsigned MIN_FRAME = 14;

  // Record time is the frame timestamp shifted right by the TIME_CFG shift
  localparam int unsigned RTIME_W = 32;

  // Flow identity
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [WAY_W-1:0] way_t;

  typedef struct packed {
    bucket_t bucket;
    way_t way;
    logic [GEN_W-1:0] gen;
  } flow_id_t;

  localparam int unsigned FLOW_ID_W = $bits(flow_id_t);

  typedef struct packed {
    logic ipv6;
    logic [127:0] addr_lo;
    logic [127:0] addr_hi;
    logic [15:0] port_lo;
    logic [15:0] port_hi;
    logic [7:0] proto;
    logic [11:0] vid;
  } flow_key_t;

  localparam int unsigned KEY_W = $bits(flow_key_t);

  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  // Parser error classes, in priority order (lowest value wins)
  typedef enum logic [4:0] {
    PERR_NONE = 5'd0,
    PERR_FCS = 5'd1,
    PERR_TRUNC = 5'd2,
    PERR_OVERSIZE = 5'd3,
    PERR_RUNT = 5'd4,
    PERR_ETHERTYPE = 5'd5,
    PERR_IP_VERSION = 5'd6,
    PERR_IHL = 5'd7,
    PERR_IP_LEN = 5'd8,
    PERR_IP_CSUM = 5'd9,
    PERR_FRAGMENT = 5'd10,
    PERR_CHAIN = 5'd11,
    PERR_TCP_DOFF = 5'd12,
    PERR_TCP_OPT = 5'd13,
    PERR_UDP_LEN = 5'd14,
    PERR_L4_CSUM = 5'd15,
    PERR_PROTO = 5'd16
  } perr_e;

  // TCP flags as carried in the descriptor
  typedef struct packed {
    logic cwr;
    logic ece;
    logic urg;
    logic ack;
    logic psh;
    logic rst;
    logic syn;
    logic fin;
  } tcp_flags_t;

  typedef struct packed {
    logic mss_valid;
    logic [15:0] mss;
    logic ws_valid;
    logic [3:0] ws;
    logic sack_ok;
    logic ts_valid;
    logic [31:0] tsval;
    logic [31:0] tsecr;
  } tcp_opts_t;

  typedef enum logic [1:0] {
    ACT_REASSEMBLE = 2'd0,
    ACT_HEADERS = 2'd1,
    ACT_BYPASS = 2'd2,
    ACT_DROP = 2'd3
  } action_e;

  // Modes that the frame entered under, taken with its first beat. A MODE or DEFAULT_BYTE_LIMIT
  // write then leaves the frames already inside the block alone.
  typedef struct packed {
    action_e default_action;
    logic [23:0] default_byte_limit;
    logic overlap_last_wins;
    logic pickup_en;
    logic exc_malformed_en;
    logic exc_other_en;
  } frame_mode_t;

  // Parser descriptor, one per frame at its last beat
  localparam int unsigned ARRIVAL_W = 16;

  typedef struct packed {
    logic port;
    frame_mode_t mode;
    logic [ARRIVAL_W-1:0] arrival;
    logic [TS_W-1:0] ts;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] frame_len;
    perr_e err;
    logic [1:0] vlan_count;
    logic [11:0] vid;
    logic ipv6;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [7:0] proto;
    logic [15:0] sport;
    logic [15:0] dport;
    logic [31:0] seq;
    logic [31:0] ack;
    tcp_flags_t flags;
    logic [15:0] window;
    tcp_opts_t opts;
    logic [FLEN_W-1:0] l4_offset;
    logic [FLEN_W-1:0] pl_offset;
    logic [15:0] pl_len;
  } pdesc_t;

  // Internal commands
  typedef enum logic [3:0] {
    CMD_NONE = 4'd0,
    CMD_INSERT = 4'd1,
    CMD_DELETE = 4'd2,
    CMD_QUERY = 4'd3,
    CMD_SET_ACTION = 4'd4,
    CMD_FLUSH = 4'd5,
    CMD_AGE = 4'd6,
    CMD_EVICT = 4'd7,
    CMD_VICTIM = 4'd8,
    CMD_WERR_END = 4'd9
  } cmd_op_e;

  typedef enum logic [1:0] {
    CSRC_HOST = 2'd0,
    CSRC_AGE  = 2'd1,
    CSRC_SBUF = 2'd2,
    CSRC_CTXM = 2'd3
  } cmd_src_e;

  typedef struct packed {
    cmd_op_e op;
    cmd_src_e src;
    logic [7:0] tag;
    action_e action;
    logic [23:0] byte_limit;
    flow_key_t key;
    logic loc_valid;
    bucket_t bucket;
    way_t way;
    logic [TS_W-1:0] ts;
  } icmd_t;

  // Half-open annotation from mly_embr
  typedef enum logic [1:0] {
    HO_NONE = 2'd0,
    HO_SYN = 2'd1,
    HO_SYNACK = 2'd2,
    HO_DONE = 2'd3
  } ho_state_e;

  typedef struct packed {
    ho_state_e state;
    logic init_dir;
    logic [31:0] isn_init;
    logic [31:0] isn_resp;
    logic [3:0] ws_init;
    logic [3:0] ws_resp;
    logic ws_ok;
    logic sack_ok;
    logic ts_ok;
    logic [15:0] mss;
  } ho_note_t;

  // Keyed descriptor after the direction merge
  typedef enum logic [1:0] {
    KIND_PKT = 2'd0,
    KIND_CMD = 2'd1,
    KIND_EXC = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e kind;
    pdesc_t pkt;
    icmd_t cmd;
    flow_key_t key;
    logic dir;
    logic [31:0] h1;
    logic [31:0] h2;
    ho_note_t ho;
    logic no_lookup;
    logic may_insert;
  } kdesc_t;

  // Packet store write, one beat per cycle per direction
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic sop;
    logic eop;
  } ps_wr_t;

  // Packet store read: a run of beats of one frame, streamed back in order
  typedef struct packed {
    logic [PS_CELL_W-1:0] store_cell;
    logic [4:0] first_beat;
    logic [5:0] beats;
    logic [7:0] tag;
  } ps_rd_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic last;
    logic [7:0] tag;
  } ps_rd_rsp_t;

  // Packet store free: the whole frame from its head cell
  typedef logic [PS_CELL_W-1:0] ps_free_t;

  // Flow record (128 bytes, one table way)
  localparam int unsigned REC_PKTS_W = 32;
  localparam int unsigned REC_BYTES_W = 34;
  // The lowest hole ends less than 64 slices above rcv_nxt, so its low bits name it
  localparam int unsigned HOLE_END_W = 16;

  typedef enum logic [2:0] {
    FST_OPEN = 3'd0,
    FST_HALF_CLOSED = 3'd1,
    FST_CLOSED = 3'd2,
    FST_RESET = 3'd3,
    FST_ENDING = 3'd4
  } flow_state_e;

  typedef struct packed {
    logic ooo_active;
    logic [5:0] sent_count;
    logic [3:0] range_count;
    logic [HOLE_END_W-1:0] hole_end;
    logic [11:0] blocks;
    logic at_quota;
    logic gap_pending;
    logic [31:0] gap_start;
  } rsum_t;

  typedef struct packed {
    logic [31:0] isn;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [31:0] hi_ack;
    logic [15:0] window;
    logic [3:0] wscale;
    logic started;
    logic fin;
    logic [REC_PKTS_W-1:0] pkts;
    logic [REC_BYTES_W-1:0] bytes;
    rsum_t rsum;
  } dir_state_t;

  typedef struct packed {
    logic valid;
    logic [GEN_W-1:0] gen;
    flow_state_e state;
    logic [2:0] end_reason;
    flow_key_t key;
    logic init_dir;
    logic pickup;
    action_e action;
    logic [23:0] byte_limit;
    logic [RTIME_W-1:0] first_seen;
    logic [RTIME_W-1:0] last_seen;
    logic [7:0] anomalies;
    logic rrec_valid;
    logic [BLOCK_W-1:0] rrec_block;
    dir_state_t [1:0] dirs;
    logic [1:0] pad;
  } flow_rec_body_t;

  // Validity, displaced mark and generation of one way, as the bucket directory keeps them
  typedef struct packed {
    logic valid;
    logic disp;
    logic [GEN_W-1:0] gen;
  } way_tag_t;

  // Directory entry k describes way (w ^ (k + 1)) of the bucket, where w holds the record
  localparam int unsigned DIR_ENTRIES = TAB_WAYS - 1;

  typedef struct packed {
    way_tag_t [DIR_ENTRIES-1:0] dir;
    logic disp;
    flow_rec_body_t body;
  } flow_rec_t;

  // Anomaly flag bits in the flow record
  localparam int unsigned ANOM_OOW_RST = 0;
  localparam int unsigned ANOM_OOW_FIN = 1;
  localparam int unsigned ANOM_OOW_DATA = 2;
  localparam int unsigned ANOM_CONFLICT = 3;
  localparam int unsigned ANOM_QUOTA = 4;
  localparam int unsigned ANOM_GAP = 5;
  localparam int unsigned ANOM_WRITE_ERR = 6;
  localparam int unsigned ANOM_REUSED = 7;

  // Reassembly record (one 256-byte segment block)
  typedef struct packed {
    logic [31:0] start;
    logic [31:0] stop;
  } range_t;

  typedef struct packed {
    range_t [MAX_RANGES-1:0] ranges;
    logic [3:0] range_count;
    logic [5:0] processed;
    logic [31:0] window_base;
    logic index_valid;
    logic [BLOCK_W-1:0] index_block;
    logic fin_valid;
    logic [31:0] fin_seq;
    logic [RTIME_W-1:0] hole_since;
  } rdir_t;

  typedef struct packed {
    flow_key_t key;
    flow_id_t flow_id;
    rdir_t [1:0] dirs;
  } rrec_body_t;

  typedef struct packed {
    logic [RREC_W-$bits(rrec_body_t)-1:0] pad;
    rrec_body_t body;
  } rrec_t;

  // Context manager to flow table
  typedef enum logic [2:0] {
    FOP_LOOKUP = 3'd0,
    FOP_LOOKUP_INSERT = 3'd1,
    FOP_WRITE = 3'd2,
    FOP_DELETE = 3'd3,
    FOP_REPLACE = 3'd4,
    FOP_WALK = 3'd5
  } ftab_op_e;

  typedef struct packed {
    ftab_op_e op;
    logic [TM_W-1:0] tag;
    bucket_t bucket;
    way_t home_way;
    way_t way;
    flow_key_t key;
    flow_rec_t rec;
  } ftab_req_t;

  typedef enum logic [2:0] {
    FST_HIT = 3'd0,
    FST_MISS = 3'd1,
    FST_INSERTED = 3'd2,
    FST_FULL = 3'd3,
    FST_DONE = 3'd4,
    FST_RD_ERR = 3'd5,
    FST_WR_ERR = 3'd6
  } ftab_status_e;

  typedef struct packed {
    ftab_status_e status;
    ftab_op_e op;
    logic [TM_W-1:0] tag;
    bucket_t bucket;
    way_t way;
    flow_rec_t rec;
    logic [TAB_WAYS-1:0][WAY_W-1:0] victim_order;
    logic [TAB_WAYS-1:0] way_valid;
  } ftab_rsp_t;

  // Context manager to engine
  typedef enum logic [1:0] {
    LOAD_JOIN = 2'd0,
    LOAD_RECORD = 2'd1,
    LOAD_NEW = 2'd2,
    LOAD_UNTRACKED = 2'd3
  } load_e;

  typedef struct packed {
    kdesc_t desc;
    logic [ECELL_W-1:0] ecell;
    load_e load;
    flow_id_t flow_id;
    flow_rec_t rec;
  } dispatch_t;

  // Engine to context manager, after the descriptor's output was accepted
  typedef struct packed {
    logic [ECELL_W-1:0] ecell;
    logic untracked;
    logic end_flow;
    logic free_frame;
    logic [PS_CELL_W-1:0] store_cell;
    flow_rec_t rec;
  } retire_t;

  // Engine to the out-of-order path
  typedef enum logic [1:0] {
    ROP_SEGMENT = 2'd0,
    ROP_AGE = 2'd1,
    ROP_EVICT = 2'd2,
    ROP_END = 2'd3
  } rop_e;

  typedef struct packed {
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [31:0] isn;
  } rpos_t;

  typedef struct packed {
    logic [ECELL_W-1:0] ecell;
    flow_id_t flow_id;
    logic dir;
    logic rdir;
    kdesc_t desc;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [31:0] isn;
    rop_e op;
    logic fresh;
    rpos_t reverse;
    logic rrec_valid;
    logic [BLOCK_W-1:0] rrec_block;
    // ROP_END of a reused port whose dispatch the item behind it retires
    logic no_retire;
  } rseg_t;

  // Out-of-order path back to its engine, one ordered channel
  typedef enum logic [1:0] {
    RRET_OUTPUT   = 2'd0,
    RRET_SUMMARY  = 2'd1,
    RRET_HANDBACK = 2'd2,
    RRET_RETIRE   = 2'd3
  } rret_kind_e;

  // Output records
  typedef enum logic [2:0] {
    REC_DATA = 3'd0,
    REC_GAP = 3'd1,
    REC_HEADER = 3'd2,
    REC_EXCEPTION = 3'd3
  } rec_type_e;

  typedef struct packed {
    logic fin;
    logic rst;
    logic udp;
    logic pickup;
    logic flow_start;
    logic flow_end;
    logic conflict;
    logic untracked;
  } rec_flags_t;

  typedef struct packed {
    rec_type_e rtype;
    flow_id_t flow_id;
    logic dir;
    logic [63:0] offset;
    logic [31:0] len;
    logic [TS_W-1:0] ts;
    rec_flags_t flags;
    perr_e err;
  } out_hdr_t;

  localparam int unsigned OUT_USER_W = $bits(out_hdr_t);

  typedef enum logic [1:0] {
    OSRC_NONE = 2'd0,
    OSRC_STORE = 2'd1,
    OSRC_SEGMENT = 2'd2,
    // No record, only the return of segment block `block` in its queue's order
    OSRC_FREE = 2'd3
  } out_src_e;

  typedef struct packed {
    out_hdr_t hdr;
    logic [15:0] h2_low;
    out_src_e src;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] byte_offset;
    logic [BLOCK_W-1:0] block;
    logic free_frame;
  } odesc_t;

  // Payload bytes of a record skipped for a full queue, as reported to mly_out
  localparam int unsigned SKIP_BYTES_W = 16;

  typedef struct packed {
    rret_kind_e kind;
    logic [ECELL_W-1:0] ecell;
    logic dir;
    odesc_t odesc;
    rsum_t rsum;
    logic [31:0] rcv_nxt;
    logic [15:0] wrap;
    logic [5:0] processed;
    // RRET_SUMMARY of a segment that counts in CNT_OOO_SEGMENTS
    logic ooo_segment;
    logic fin;
    logic [7:0] anomalies;
    logic rrec_valid;
    logic [BLOCK_W-1:0] rrec_block;
    // First RRET_OUTPUT of an item's records; the engine judges the item's release on it
    logic release_start;
  } rret_t;

  // Segment buffer, requests of mly_reasm
  localparam int unsigned LINES_PER_BLOCK = BLOCK_BYTES / BEAT_BYTES;
  localparam int unsigned LINE_W = $clog2(LINES_PER_BLOCK);
  localparam int unsigned BOFF_W = $clog2(BLOCK_BYTES);
  localparam int unsigned PREFIX_ENTRIES = 1024;
  localparam int unsigned PREFIX_W = $clog2(PREFIX_ENTRIES);
  localparam int unsigned SB_TAG_W = 12;

  typedef enum logic [2:0] {
    SB_ALLOC = 3'd0,
    SB_FREE = 3'd1,
    SB_READ = 3'd2,
    SB_WRITE = 3'd3,
    SB_WRITE_PS = 3'd4,
    SB_COMPARE = 3'd5
  } sb_op_e;

  typedef enum logic [2:0] {
    SBS_OK = 3'd0,
    SBS_NO_BLOCK = 3'd1,
    SBS_FLOW_QUOTA = 3'd2,
    SBS_PREFIX_QUOTA = 3'd3,
    SBS_ERR = 3'd4
  } sb_status_e;

  // Flow behind a reassembly record, kept for eviction
  typedef struct packed {
    flow_key_t key;
    flow_id_t  flow_id;
  } sb_owner_t;

  typedef struct packed {
    sb_op_e op;
    logic [SB_TAG_W-1:0] tag;
    logic [BLOCK_W-1:0] block;
    // SB_ALLOC
    logic record;
    logic [15:0] held;
    logic src_ipv6;
    logic [127:0] src_addr;
    sb_owner_t owner;
    // Follows the allocation before it in one set, whose first refusal alone is counted
    logic chained;
    // SB_FREE. A free with keep_charge leaves the prefix counters as they are, for a block whose
    // charged sender is not known.
    logic handoff;
    logic keep_charge;
    // SB_READ and SB_WRITE
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] count;
    logic last;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    // SB_WRITE_PS and SB_COMPARE
    logic [BOFF_W-1:0] offset;
    logic [BOFF_W:0] len;
    logic [PS_CELL_W-1:0] store_cell;
    logic [FLEN_W-1:0] byte_offset;
  } sb_req_t;

  typedef struct packed {
    sb_op_e op;
    logic [SB_TAG_W-1:0] tag;
    sb_status_e status;
    logic [BLOCK_W-1:0] block;
    logic [PREFIX_W-1:0] prefix;
    logic [LINE_W-1:0] line;
    logic last;
    logic [DATA_W-1:0] data;
    logic differ;
    logic [BOFF_W-1:0] diff_first;
    logic [BOFF_W-1:0] diff_last;
  } sb_rsp_t;

  // Events toward the host, three 128-bit beats each
  typedef enum logic [3:0] {
    EVT_FLOW_END = 4'd1,
    EVT_CONFLICT = 4'd2,
    EVT_ANOMALY = 4'd3,
    EVT_QUERY = 4'd4,
    EVT_CMD_DONE = 4'd5,
    EVT_QUEUE_OVERFLOW = 4'd6,
    EVT_MEM_ERROR = 4'd7
  } evt_type_e;

  typedef enum logic [2:0] {
    END_NONE = 3'd0,
    END_FIN = 3'd1,
    END_RST = 3'd2,
    END_IDLE = 3'd3,
    END_HOST = 3'd4,
    END_REPLACED = 3'd5,
    END_WRITE_ERR = 3'd6,
    END_REUSED = 3'd7
  } end_reason_e;

  typedef struct packed {
    evt_type_e etype;
    logic [7:0] tag;
    logic [3:0] status;
    end_reason_e reason;
    logic dir;
    flow_id_t flow_id;
    logic [7:0] anomalies;
    logic [63:0] offset;
    logic [31:0] len;
    logic [31:0] pkts0;
    logic [31:0] pkts1;
    logic [35:0] bytes0;
    logic [35:0] bytes1;
  } event_body_t;

  localparam int unsigned EVENT_BEATS = 3;
  localparam int unsigned EVENT_W = EVENT_BEATS * HOST_W;

  typedef struct packed {
    logic [EVENT_W-$bits(event_body_t)-1:0] pad;
    event_body_t body;
  } event_t;

  // Counters, one 64-bit register each
  typedef enum logic [5:0] {
    CNT_RX0_FRAMES,
    CNT_RX1_FRAMES,
    CNT_RX_FCS,
    CNT_RX_TRUNC,
    CNT_RX_OVERSIZE,
    CNT_RX_RUNT,
    CNT_RX_ETHERTYPE,
    CNT_RX_IP_VERSION,
    CNT_RX_IHL,
    CNT_RX_IP_LEN,
    CNT_RX_IP_CSUM,
    CNT_RX_FRAGMENT,
    CNT_RX_CHAIN,
    CNT_RX_TCP_DOFF,
    CNT_RX_TCP_OPT,
    CNT_RX_UDP_LEN,
    CNT_RX_L4_CSUM,
    CNT_RX_PROTO,
    CNT_RX_DISABLED,
    CNT_HO_EVICT_SYN,
    CNT_HO_EVICT_SYNACK,
    CNT_HO_EXPIRED,
    CNT_HO_PROMOTED,
    CNT_TAB_INSERT,
    CNT_TAB_INSERT_FAIL,
    CNT_TAB_REPLACED,
    CNT_UNTRACKED,
    CNT_MEM_RD_ERR,
    CNT_MEM_WR_ERR,
    CNT_PARKED_DROP,
    CNT_OOW_RST,
    CNT_OOW_FIN,
    CNT_OOW_DATA,
    CNT_RETRANS_TRIM,
    CNT_OOO_SEGMENTS,
    CNT_OOO_DROP,
    CNT_QUOTA_DROP,
    CNT_RANGE_DROP,
    CNT_CONFLICT,
    CNT_GAP_RECORDS,
    CNT_QUEUE_SKIP,
    CNT_ACTION_DROP,
    CNT_EVT_DROP,
    CNT_FLOW_END,
    CNT_REUSED_PORTS,
    CNT_SEG_ALLOC_FAIL,
    CNT_SEG_FLOW_QUOTA,
    CNT_SEG_PREFIX_QUOTA,
    CNT_SEG_EVICT,
    CNT_SEG_RD_ERR,
    CNT_SEG_WR_ERR,
    CNT_HOLE_EXPIRED,
    CNT_END_FIN,
    CNT_END_RST,
    CNT_END_IDLE,
    CNT_END_HOST,
    CNT_END_REPLACED,
    CNT_END_WRITE_ERR,
    CNT_BAD_PLACE_FULL,
    CNT_OOO_SHARE_DROP,
    CNT_CMP_SKIP,
    CNT_NUM
  } cnt_e;

  localparam int unsigned NUM_COUNTERS = 32'(CNT_NUM);
  localparam int unsigned CNT_SRC_PARSE0 = 0;
  localparam int unsigned CNT_SRC_PARSE1 = 1;
  localparam int unsigned CNT_SRC_KEY = 2;
  localparam int unsigned CNT_SRC_EMBR = 3;
  localparam int unsigned CNT_SRC_CTXM = 4;
  localparam int unsigned CNT_SRC_FTAB = 5;
  localparam int unsigned CNT_SRC_TCPT0 = 6;
  localparam int unsigned CNT_SRC_OUT = 10;
  localparam int unsigned CNT_SRC_REASM = 11;
  localparam int unsigned CNT_SRC_SBUF = 12;
  localparam int unsigned CNT_SRC_AGE = 13;
  localparam int unsigned CNT_SRC_HOST = 14;
  localparam int unsigned NUM_CNT_SRC = 16;

  typedef logic [NUM_COUNTERS-1:0] cnt_inc_t;

  // Run-time configuration, from mly_csr
  typedef struct packed {
    logic [15:0] threshold;
    logic [4:0]  shift;
  } ho_step_t;

  typedef struct packed {
    logic dp_enable;
    logic [4:0] table_log2;
    logic [4:0] queue_count;
    action_e default_action;
    logic [23:0] default_byte_limit;
    logic overlap_last_wins;
    logic pickup_en;
    logic csum_enforce;
    logic exc_malformed_en;
    logic exc_other_en;
    logic [5:0] time_shift;
    logic [31:0] idle_timeout;
    logic [31:0] closed_timeout;
    logic [31:0] hole_timeout;
    logic [31:0] ho_timeout;
    logic [31:0] ho_synack_floor;
    ho_step_t [3:0] ho_steps;
    logic [15:0] quota_flow;
    logic [15:0] quota_prefix;
    logic [5:0] prefix_v4;
    logic [6:0] prefix_v6;
    logic [19:0] low_water;
    logic [15:0] walk_interval;
    logic [7:0] queue_mark;
    logic [9:0] queue_cell_limit;
    logic [9:0] total_cell_limit;
    logic [8:0] ooo_share_entries;
    logic [10:0] ooo_share_cells;
    logic [127:0] h1_key;
    logic [127:0] h2_key;
  } cfg_t;

  // Sizes that other units and the documentation rely on
  localparam int unsigned FLOW_REC_BODY_W = $bits(flow_rec_body_t);
  localparam int unsigned RREC_BODY_W = $bits(rrec_body_t);

endpackage
