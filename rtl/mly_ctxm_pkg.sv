// Types shared by the context manager submodules
package mly_ctxm_pkg;
  import mly_pkg::*;

  // In-flight entry states. A draining entry that a descriptor parks on is DRAIN_PARKED.
  typedef enum logic [2:0] {
    IFT_FREE = 3'd0,
    IFT_LOADING = 3'd1,
    IFT_RELEASING = 3'd2,
    IFT_LIVE = 3'd3,
    IFT_DRAINING = 3'd4,
    IFT_DRAIN_PARKED = 3'd5
  } ift_state_e;

  // Signature halves, the top halves of H1 and H2; each half is its own CAM array
  localparam int unsigned SIG_HALF_W = 16;

  typedef struct packed {
    logic [SIG_HALF_W-1:0] hi;
    logic [SIG_HALF_W-1:0] lo;
  } sig_t;

  // Operations that travel down the lookup stages
  typedef enum logic [1:0] {
    LOP_DESC = 2'd0,
    LOP_FULL = 2'd1,
    LOP_WERR = 2'd2
  } lop_e;

  // What the releaser does with a parked list
  typedef enum logic [2:0] {
    REL_RECORD = 3'd0,
    REL_NEW = 3'd1,
    REL_UNTRACKED = 3'd2,
    REL_DROP = 3'd3,
    REL_VICTIM = 3'd4,
    REL_WERR_END = 3'd5,
    REL_INSERT_FAIL = 3'd6,
    REL_JOIN = 3'd7
  } rel_mode_e;

  // Location of a record, kept per in-flight entry and per cache line
  typedef struct packed {
    flow_id_t   flow_id;
    logic [1:0] home_way;
  } loc_t;

  // Work for the releaser
  typedef struct packed {
    rel_mode_e mode;
    logic [IFT_W-1:0] idx;
    logic fill;
    flow_rec_t rec;
    flow_id_t flow_id;
  } job_t;

  // Full-bucket answer waiting for the lookup stages
  typedef struct packed {
    logic [IFT_W-1:0] idx;
    bucket_t bucket;
    logic [TAB_WAYS-1:0][WAY_W-1:0] victim_order;
    logic [TAB_WAYS-1:0] way_valid;
  } full_op_t;

  // Write-error answer waiting for the lookup stages; its record waits beside it
  typedef struct packed {
    logic [IFT_W-1:0] idx;
    bucket_t bucket;
    way_t way;
  } werr_op_t;

  // Record of an entry whose last reference retired, kept while mly_reasm writes its state back
  typedef struct packed {
    logic end_flow;
    flow_rec_t rec;
  } drain_rec_t;

  // Answer of mly_reasm for a drained entry
  typedef struct packed {
    logic [IFT_W-1:0] idx;
    logic lost;
  } drain_t;


endpackage
