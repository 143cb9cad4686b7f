// Malayaite-SFE top level. Frames from the two MAC inputs are parsed into the packet store, keyed,
// annotated by the half-open table and matched to their flow context by the context manager, which
// reads the flow table through mly_ftab. Four engines run the TCP and UDP state and hand records to
// mly_out, which sends them to the host queues under credits. mly_csr holds the registers and counters,
// mly_host the command and event streams, and mly_age walks the table for aging and flush.
module mly_top
  import mly_pkg::*;
#(
    // Smaller context cache and block pool, for top-level runs only
    parameter  int unsigned CTX_CACHE_SETS = CACHE_SETS,
    parameter  int unsigned SEG_BLOCKS     = (1 << BLOCK_W) - 1,
    localparam int unsigned CTX_SET_W      = $clog2(CTX_CACHE_SETS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // MAC input, direction 0
    input  logic                  i_rx0_tvalid,
    output logic                  o_rx0_tready,
    input  logic [    DATA_W-1:0] i_rx0_tdata,
    input  logic [    KEEP_W-1:0] i_rx0_tkeep,
    input  logic                  i_rx0_tlast,
    input  logic [ RX_USER_W-1:0] i_rx0_tuser,
    // MAC input, direction 1
    input  logic                  i_rx1_tvalid,
    output logic                  o_rx1_tready,
    input  logic [    DATA_W-1:0] i_rx1_tdata,
    input  logic [    KEEP_W-1:0] i_rx1_tkeep,
    input  logic                  i_rx1_tlast,
    input  logic [ RX_USER_W-1:0] i_rx1_tuser,
    // Flow table, port 0
    output logic                  o_tab0_awvalid,
    input  logic                  i_tab0_awready,
    output logic [  AXI_ID_W-1:0] o_tab0_awid,
    output logic [AXI_ADDR_W-1:0] o_tab0_awaddr,
    output logic [ AXI_LEN_W-1:0] o_tab0_awlen,
    output logic [           2:0] o_tab0_awsize,
    output logic [           1:0] o_tab0_awburst,
    output logic                  o_tab0_wvalid,
    input  logic                  i_tab0_wready,
    output logic [    DATA_W-1:0] o_tab0_wdata,
    output logic [    KEEP_W-1:0] o_tab0_wstrb,
    output logic                  o_tab0_wlast,
    input  logic                  i_tab0_bvalid,
    output logic                  o_tab0_bready,
    input  logic [  AXI_ID_W-1:0] i_tab0_bid,
    input  logic [           1:0] i_tab0_bresp,
    output logic                  o_tab0_arvalid,
    input  logic                  i_tab0_arready,
    output logic [  AXI_ID_W-1:0] o_tab0_arid,
    output logic [AXI_ADDR_W-1:0] o_tab0_araddr,
    output logic [ AXI_LEN_W-1:0] o_tab0_arlen,
    output logic [           2:0] o_tab0_arsize,
    output logic [           1:0] o_tab0_arburst,
    input  logic                  i_tab0_rvalid,
    output logic                  o_tab0_rready,
    input  logic [  AXI_ID_W-1:0] i_tab0_rid,
    input  logic [    DATA_W-1:0] i_tab0_rdata,
    input  logic [           1:0] i_tab0_rresp,
    input  logic                  i_tab0_rlast,
    // Flow table, port 1
    output logic                  o_tab1_awvalid,
    input  logic                  i_tab1_awready,
    output logic [  AXI_ID_W-1:0] o_tab1_awid,
    output logic [AXI_ADDR_W-1:0] o_tab1_awaddr,
    output logic [ AXI_LEN_W-1:0] o_tab1_awlen,
    output logic [           2:0] o_tab1_awsize,
    output logic [           1:0] o_tab1_awburst,
    output logic                  o_tab1_wvalid,
    input  logic                  i_tab1_wready,
    output logic [    DATA_W-1:0] o_tab1_wdata,
    output logic [    KEEP_W-1:0] o_tab1_wstrb,
    output logic                  o_tab1_wlast,
    input  logic                  i_tab1_bvalid,
    output logic                  o_tab1_bready,
    input  logic [  AXI_ID_W-1:0] i_tab1_bid,
    input  logic [           1:0] i_tab1_bresp,
    output logic                  o_tab1_arvalid,
    input  logic                  i_tab1_arready,
    output logic [  AXI_ID_W-1:0] o_tab1_arid,
    output logic [AXI_ADDR_W-1:0] o_tab1_araddr,
    output logic [ AXI_LEN_W-1:0] o_tab1_arlen,
    output logic [           2:0] o_tab1_arsize,
    output logic [           1:0] o_tab1_arburst,
    input  logic                  i_tab1_rvalid,
    output logic                  o_tab1_rready,
    input  logic [  AXI_ID_W-1:0] i_tab1_rid,
    input  logic [    DATA_W-1:0] i_tab1_rdata,
    input  logic [           1:0] i_tab1_rresp,
    input  logic                  i_tab1_rlast,
    // Segment memory; its unit, mly_sbuf, is not in this build, so the inputs are unused
    output logic                  o_seg_awvalid,
    input  logic                  i_seg_awready,
    output logic [  AXI_ID_W-1:0] o_seg_awid,
    output logic [AXI_ADDR_W-1:0] o_seg_awaddr,
    output logic [ AXI_LEN_W-1:0] o_seg_awlen,
    output logic [           2:0] o_seg_awsize,
    output logic [           1:0] o_seg_awburst,
    output logic                  o_seg_wvalid,
    input  logic                  i_seg_wready,
    output logic [    DATA_W-1:0] o_seg_wdata,
    output logic [    KEEP_W-1:0] o_seg_wstrb,
    output logic                  o_seg_wlast,
    input  logic                  i_seg_bvalid,
    output logic                  o_seg_bready,
    input  logic [  AXI_ID_W-1:0] i_seg_bid,
    input  logic [           1:0] i_seg_bresp,
    output logic                  o_seg_arvalid,
    input  logic                  i_seg_arready,
    output logic [  AXI_ID_W-1:0] o_seg_arid,
    output logic [AXI_ADDR_W-1:0] o_seg_araddr,
    output logic [ AXI_LEN_W-1:0] o_seg_arlen,
    output logic [           2:0] o_seg_arsize,
    output logic [           1:0] o_seg_arburst,
    input  logic                  i_seg_rvalid,
    output logic                  o_seg_rready,
    input  logic [  AXI_ID_W-1:0] i_seg_rid,
    input  logic [    DATA_W-1:0] i_seg_rdata,
    input  logic [           1:0] i_seg_rresp,
    input  logic                  i_seg_rlast,
    // Output records
    output logic                  o_out_tvalid,
    input  logic                  i_out_tready,
    output logic [    DATA_W-1:0] o_out_tdata,
    output logic [    KEEP_W-1:0] o_out_tkeep,
    output logic                  o_out_tlast,
    output logic [   QUEUE_W-1:0] o_out_tdest,
    output logic [OUT_USER_W-1:0] o_out_tuser,
    input  logic                  i_credit_valid,
    input  logic [   QUEUE_W-1:0] i_credit_queue,
    input  logic [          15:0] i_credit_beats,
    // Host commands and events
    input  logic                  i_cmd_tvalid,
    output logic                  o_cmd_tready,
    input  logic [    HOST_W-1:0] i_cmd_tdata,
    input  logic                  i_cmd_tlast,
    output logic                  o_evt_tvalid,
    input  logic                  i_evt_tready,
    output logic [    HOST_W-1:0] o_evt_tdata,
    output logic                  o_evt_tlast,
    // Registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [          15:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // Record sizes the memory layouts rely on
  if ($bits(flow_rec_t) != REC_W) begin : g_rec_size
    $error("flow_rec_t is %0d bits, not %0d", $bits(flow_rec_t), REC_W);
  end
  if ($bits(rrec_t) != RREC_W) begin : g_rrec_size
    $error("rrec_t is %0d bits, not %0d", $bits(rrec_t), RREC_W);
  end
  if ($bits(event_t) != EVENT_W) begin : g_event_size
    $error("event_t is %0d bits, not %0d", $bits(event_t), EVENT_W);
  end

  localparam int unsigned NUM_FREE = 2;
  localparam int unsigned FREE_OUT = 0;
  localparam int unsigned FREE_CTXM = 1;
  localparam int unsigned PS_READERS = 2;
  localparam int unsigned PS_RD_OUT = 0;
  localparam int unsigned PS_RD_SBUF = 1;
  localparam int unsigned NUM_EVT = NUM_ENGINES + 4;
  localparam int unsigned EVT_DEPTH = 32;
  localparam int unsigned EVT_ROOM_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned EVT_OUT = NUM_ENGINES;
  localparam int unsigned EVT_TAB = NUM_ENGINES + 1;
  localparam int unsigned EVT_REASM = NUM_ENGINES + 2;
  localparam int unsigned EVT_SEG = NUM_ENGINES + 3;
  localparam logic [2:0] AXI_SIZE_64 = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;

  cfg_t cfg;
  cnt_inc_t cnt_inc[NUM_CNT_SRC];
  logic [BLOCK_W-1:0] free_blocks;

  // Registers and counters
  logic init_start;
  logic flush_start;
  logic flush_busy;
  logic init_busy;
  logic tab_bad_full;
  logic init_done;
  logic [16:0] ho_occupancy;
  logic [IFT_W:0] ift_used;
  logic [8:0] ooo_held_entries;
  logic [10:0] ooo_held_cells;

  mly_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_cfg             (cfg),
      .o_init_start      (init_start),
      .o_flush_start     (flush_start),
      .i_init_busy       (init_busy),
      .i_init_done       (init_done),
      .i_flush_busy      (flush_busy),
      .i_tab_bad_full    (tab_bad_full),
      .i_ho_occupancy    (ho_occupancy),
      .i_free_blocks     (free_blocks),
      .i_ift_used        (ift_used),
      .i_ooo_held_entries(ooo_held_entries),
      .i_ooo_held_cells  (ooo_held_cells),
      .i_cnt_inc         (cnt_inc)
  );

  // Parsers into the packet store
  logic [1:0] rx_tvalid;
  logic [1:0] rx_tready;
  logic [1:0][DATA_W-1:0] rx_tdata;
  logic [1:0][KEEP_W-1:0] rx_tkeep;
  logic [1:0] rx_tlast;
  logic [1:0][RX_USER_W-1:0] rx_tuser;
  logic [1:0] ps_wr_valid;
  logic [1:0] ps_wr_ready;
  ps_wr_t [1:0] ps_wr;
  logic [1:0][PS_CELL_W-1:0] ps_wr_cell;
  logic [1:0] pdesc_valid;
  logic [1:0] pdesc_ready;
  pdesc_t [1:0] pdesc;

  assign rx_tvalid = {i_rx1_tvalid, i_rx0_tvalid};
  assign rx_tdata = {i_rx1_tdata, i_rx0_tdata};
  assign rx_tkeep = {i_rx1_tkeep, i_rx0_tkeep};
  assign rx_tlast = {i_rx1_tlast, i_rx0_tlast};
  assign rx_tuser = {i_rx1_tuser, i_rx0_tuser};
  assign o_rx0_tready = rx_tready[0];
  assign o_rx1_tready = rx_tready[1];

  for (genvar port = 0; port < 2; port++) begin : g_parse
    mly_parse #(
        .PORT(port)
    ) u_parse (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (cfg),
        .i_rx_tvalid (rx_tvalid[port]),
        .o_rx_tready (rx_tready[port]),
        .i_rx_tdata  (rx_tdata[port]),
        .i_rx_tkeep  (rx_tkeep[port]),
        .i_rx_tlast  (rx_tlast[port]),
        .i_rx_tuser  (rx_tuser[port]),
        .o_ps_valid  (ps_wr_valid[port]),
        .i_ps_ready  (ps_wr_ready[port]),
        .o_ps_wr     (ps_wr[port]),
        .i_ps_cell   (ps_wr_cell[port]),
        .o_desc_valid(pdesc_valid[port]),
        .i_desc_ready(pdesc_ready[port]),
        .o_desc      (pdesc[port]),
        .o_cnt_inc   (cnt_inc[CNT_SRC_PARSE0+port])
    );
  end

  // Packet store, read by mly_out and mly_sbuf
  logic [PS_READERS-1:0] ps_rd_valid;
  logic [PS_READERS-1:0] ps_rd_ready;
  ps_rd_req_t [PS_READERS-1:0] ps_rd;
  logic [PS_READERS-1:0] ps_rsp_valid;
  ps_rd_rsp_t ps_rsp;
  logic [NUM_FREE-1:0] ps_free_valid;
  logic [NUM_FREE-1:0] ps_free_ready;
  ps_free_t [NUM_FREE-1:0] ps_free;

  mly_pstore #(
      .NUM_FREE(NUM_FREE),
      .NUM_RD  (PS_READERS)
  ) u_pstore (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (ps_wr_valid),
      .o_wr_ready  (ps_wr_ready),
      .i_wr        (ps_wr),
      .o_wr_cell   (ps_wr_cell),
      .i_rd_valid  (ps_rd_valid),
      .o_rd_ready  (ps_rd_ready),
      .i_rd        (ps_rd),
      .o_rsp_valid (ps_rsp_valid),
      .o_rsp       (ps_rsp),
      .i_free_valid(ps_free_valid),
      .o_free_ready(ps_free_ready),
      .i_free      (ps_free),
      .o_free_cells()
  );

  // Host commands and events
  logic evt_tvalid;
  logic icmd_valid;
  logic icmd_ready;
  icmd_t icmd;
  logic [NUM_EVT-1:0] evt_valid;
  logic [NUM_EVT-1:0] evt_ready;
  event_t [NUM_EVT-1:0] evt;
  logic age_cmd_valid;
  logic age_cmd_ready;
  icmd_t age_cmd;
  logic evict_cmd_valid;
  logic evict_cmd_ready;
  icmd_t evict_cmd;
  logic host_flush_valid;
  logic host_flush_ready;
  logic [7:0] host_flush_tag;
  logic host_done_valid;
  logic host_done_ready;
  logic [7:0] host_done_tag;
  logic [TS_W-1:0] now_ts;
  logic [EVT_ROOM_W-1:0] evt_room;

  mly_host #(
      .NUM_SRC    (NUM_EVT),
      .EVT_DEPTH  (EVT_DEPTH),
      .NUM_INT_CMD(2)
  ) u_host (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmd_tvalid      (i_cmd_tvalid),
      .o_cmd_tready      (o_cmd_tready),
      .i_cmd_tdata       (i_cmd_tdata),
      .i_cmd_tlast       (i_cmd_tlast),
      .i_int_cmd_valid   ({evict_cmd_valid, age_cmd_valid}),
      .o_int_cmd_ready   ({evict_cmd_ready, age_cmd_ready}),
      .i_int_cmd         ({evict_cmd, age_cmd}),
      .o_icmd_valid      (icmd_valid),
      .i_icmd_ready      (icmd_ready),
      .o_icmd            (icmd),
      .o_flush_valid     (host_flush_valid),
      .i_flush_ready     (host_flush_ready),
      .o_flush_tag       (host_flush_tag),
      .i_flush_done_valid(host_done_valid),
      .o_flush_done_ready(host_done_ready),
      .i_flush_done_tag  (host_done_tag),
      .i_now_ts          (now_ts),
      .i_evt_valid       (evt_valid),
      .o_evt_ready       (evt_ready),
      .i_evt             (evt),
      .o_evt_tvalid      (evt_tvalid),
      .i_evt_tready      (i_evt_tready),
      .o_evt_tdata       (o_evt_tdata),
      .o_evt_tlast       (o_evt_tlast),
      .o_evt_room        (evt_room),
      .o_cnt_inc         (cnt_inc[CNT_SRC_HOST])
  );

  // Key, hashes and direction merge
  logic   key_valid;
  logic   key_ready;
  kdesc_t key_desc;

  mly_key u_key (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_desc_valid (pdesc_valid),
      .o_desc_ready (pdesc_ready),
      .i_desc       (pdesc),
      .i_cmd_valid  (icmd_valid),
      .o_cmd_ready  (icmd_ready),
      .i_cmd        (icmd),
      .o_kdesc_valid(key_valid),
      .i_kdesc_ready(key_ready),
      .o_kdesc      (key_desc),
      .o_cnt_inc    (cnt_inc[CNT_SRC_KEY])
  );

  // Half-open table
  logic   embr_valid;
  logic   embr_ready;
  kdesc_t embr_desc;

  mly_embr u_embr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_kdesc_valid(key_valid),
      .o_kdesc_ready(key_ready),
      .i_kdesc      (key_desc),
      .o_kdesc_valid(embr_valid),
      .i_kdesc_ready(embr_ready),
      .o_kdesc      (embr_desc),
      .o_occupancy  (ho_occupancy),
      .o_cnt_inc    (cnt_inc[CNT_SRC_EMBR])
  );

  // Context manager and flow table
  logic ftab_req_valid;
  logic ftab_req_ready;
  ftab_req_t ftab_req;
  logic ftab_rsp_valid;
  logic ftab_rsp_ready;
  ftab_rsp_t ftab_rsp;
  logic ctxm_req_valid;
  logic ctxm_req_ready;
  ftab_req_t ctxm_req;
  logic ctxm_rsp_valid;
  logic ctxm_rsp_ready;
  ftab_rsp_t ctxm_rsp;
  logic ctxm_wb_valid;
  logic ctxm_wb_ready;
  ftab_req_t ctxm_wb;
  logic ctxm_wb_rsp_valid;
  logic ctxm_wb_rsp_ready;
  ftab_rsp_t ctxm_wb_rsp;
  logic drain_valid;
  logic drain_ready;
  logic [IFT_W-1:0] drain_slot;
  logic drain_done_valid;
  logic drain_done_ready;
  logic [IFT_W-1:0] drain_done_slot;
  logic drain_done_lost;
  logic [NUM_ENGINES-1:0] disp_valid;
  logic [NUM_ENGINES-1:0] disp_ready;
  dispatch_t [NUM_ENGINES-1:0] disp;
  logic [NUM_ENGINES-1:0] ret_valid;
  logic [NUM_ENGINES-1:0] ret_ready;
  retire_t [NUM_ENGINES-1:0] ret;
  logic ctxm_init_done;
  logic ftab_init_done;
  logic age_cache_valid;
  logic age_cache_ready;
  logic [CACHE_SET_W-1:0] age_cache_set;
  way_t age_cache_way;
  logic age_cache_rsp_valid;
  logic age_cache_rsp_live;
  flow_id_t age_cache_rsp_id;
  flow_rec_t age_cache_rsp_rec;

  mly_ctxm #(
      .SETS(CTX_CACHE_SETS)
  ) u_ctxm (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_desc_valid       (embr_valid),
      .o_desc_ready       (embr_ready),
      .i_desc             (embr_desc),
      .o_ftab_req_valid   (ctxm_req_valid),
      .i_ftab_req_ready   (ctxm_req_ready),
      .o_ftab_req         (ctxm_req),
      .i_ftab_rsp_valid   (ctxm_rsp_valid),
      .o_ftab_rsp_ready   (ctxm_rsp_ready),
      .i_ftab_rsp         (ctxm_rsp),
      .o_ftab_wb_valid    (ctxm_wb_valid),
      .i_ftab_wb_ready    (ctxm_wb_ready),
      .o_ftab_wb          (ctxm_wb),
      .i_ftab_wb_rsp_valid(ctxm_wb_rsp_valid),
      .o_ftab_wb_rsp_ready(ctxm_wb_rsp_ready),
      .i_ftab_wb_rsp      (ctxm_wb_rsp),
      .o_disp_valid       (disp_valid),
      .i_disp_ready       (disp_ready),
      .o_disp             (disp),
      .i_ret_valid        (ret_valid),
      .o_ret_ready        (ret_ready),
      .i_ret              (ret),
      .o_ps_free_valid    (ps_free_valid[FREE_CTXM]),
      .i_ps_free_ready    (ps_free_ready[FREE_CTXM]),
      .o_ps_free          (ps_free[FREE_CTXM]),
      .i_age_valid        (age_cache_valid),
      .o_age_ready        (age_cache_ready),
      .i_age_set          (age_cache_set[CTX_SET_W-1:0]),
      .i_age_way          (age_cache_way),
      .o_age_rsp_valid    (age_cache_rsp_valid),
      .o_age_rsp_live     (age_cache_rsp_live),
      .o_age_rsp_id       (age_cache_rsp_id),
      .o_age_rsp_rec      (age_cache_rsp_rec),
      .o_drain_valid      (drain_valid),
      .i_drain_ready      (drain_ready),
      .o_drain_slot       (drain_slot),
      .i_drain_done_valid (drain_done_valid),
      .o_drain_done_ready (drain_done_ready),
      .i_drain_done_slot  (drain_done_slot),
      .i_drain_done_lost  (drain_done_lost),
      .o_init_done        (ctxm_init_done),
      .o_ift_used         (ift_used),
      .o_cnt_inc          (cnt_inc[CNT_SRC_CTXM])
  );


  assign init_done = ftab_init_done && ctxm_init_done;

  // Age walk and flush
  logic walk_valid;
  logic walk_ready;
  bucket_t walk_bucket;
  logic [TM_W-1:0] walk_tag;
  logic walk_rsp_valid;
  logic walk_rsp_ready;
  ftab_rsp_t walk_rsp;
  logic [1:0] merge_time_valid;
  logic [1:0][TS_W-1:0] merge_time;

  logic ctxm_busy;
  logic ctxm_rd_err;
  logic [NUM_ENGINES-1:0] fence_disp_valid;
  logic [NUM_ENGINES-1:0] fence_disp_mark;
  logic [NUM_ENGINES-1:0][ECELL_W-1:0] fence_disp_cell;
  logic [NUM_ENGINES-1:0] fence_ret_valid;
  logic [NUM_ENGINES-1:0][ECELL_W-1:0] fence_ret_cell;

  assign merge_time_valid = pdesc_valid & pdesc_ready;
  assign merge_time = {pdesc[1].ts, pdesc[0].ts};

  // Flush commands into the engines, and tracked retires that leave their flow ended or ending
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      fence_disp_valid[e] = disp_valid[e] && disp_ready[e] && (disp[e].desc.kind == KIND_CMD) &&
          (disp[e].desc.cmd.op == CMD_FLUSH);
      fence_disp_mark[e] = disp[e].load != LOAD_UNTRACKED;
      fence_disp_cell[e] = disp[e].ecell;
      fence_ret_valid[e] = ret_valid[e] && ret_ready[e] && !ret[e].untracked &&
          (!ret[e].rec.body.valid || (ret[e].rec.body.state == FST_ENDING));
      fence_ret_cell[e] = ret[e].ecell;
    end
  end

  mly_age #(
      .EVT_ROOM_W(EVT_ROOM_W)
  ) u_age (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_time_valid      (merge_time_valid),
      .i_time            (merge_time),
      .o_now_ts          (now_ts),
      .i_flush_start     (flush_start),
      .o_flush_busy      (flush_busy),
      .i_host_flush_valid(host_flush_valid),
      .o_host_flush_ready(host_flush_ready),
      .i_host_flush_tag  (host_flush_tag),
      .o_host_done_valid (host_done_valid),
      .i_host_done_ready (host_done_ready),
      .o_host_done_tag   (host_done_tag),
      .o_walk_valid      (walk_valid),
      .i_walk_ready      (walk_ready),
      .o_walk_bucket     (walk_bucket),
      .o_walk_tag        (walk_tag),
      .i_walk_rsp_valid  (walk_rsp_valid),
      .o_walk_rsp_ready  (walk_rsp_ready),
      .i_walk_rsp        (walk_rsp),
      .i_table_busy      (ctxm_busy),
      .o_cache_valid     (age_cache_valid),
      .i_cache_ready     (age_cache_ready),
      .o_cache_set       (age_cache_set),
      .o_cache_way       (age_cache_way),
      .i_cache_rsp_valid (age_cache_rsp_valid),
      .i_cache_rsp_live  (age_cache_rsp_live),
      .i_cache_rsp_id    (age_cache_rsp_id),
      .i_cache_rsp_rec   (age_cache_rsp_rec),
      .i_fence_disp_valid(fence_disp_valid),
      .i_fence_disp_mark (fence_disp_mark),
      .i_fence_disp_cell (fence_disp_cell),
      .i_fence_ret_valid (fence_ret_valid),
      .i_fence_ret_cell  (fence_ret_cell),
      .i_fence_lost      (ctxm_rd_err),
      .i_evt_room        (evt_room),
      .o_cmd_valid       (age_cmd_valid),
      .i_cmd_ready       (age_cmd_ready),
      .o_cmd             (age_cmd)
  );

  assign cnt_inc[CNT_SRC_AGE] = '0;

  mly_age_tab u_age_tab (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctxm_req_valid(ctxm_req_valid),
      .o_ctxm_req_ready(ctxm_req_ready),
      .i_ctxm_req      (ctxm_req),
      .o_ctxm_rsp_valid(ctxm_rsp_valid),
      .i_ctxm_rsp_ready(ctxm_rsp_ready),
      .o_ctxm_rsp      (ctxm_rsp),
      .i_walk_valid    (walk_valid),
      .o_walk_ready    (walk_ready),
      .i_walk_bucket   (walk_bucket),
      .i_walk_tag      (walk_tag),
      .o_walk_rsp_valid(walk_rsp_valid),
      .i_walk_rsp_ready(walk_rsp_ready),
      .o_walk_rsp      (walk_rsp),
      .o_ctxm_busy     (ctxm_busy),
      .o_ctxm_rd_err   (ctxm_rd_err),
      .o_req_valid     (ftab_req_valid),
      .i_req_ready     (ftab_req_ready),
      .o_req           (ftab_req),
      .i_rsp_valid     (ftab_rsp_valid),
      .o_rsp_ready     (ftab_rsp_ready),
      .i_rsp           (ftab_rsp)
  );

  logic   [1:0] tab_aw_valid;
  logic   [1:0] tab_aw_ready;
  axi_a_t [1:0] tab_aw;
  logic   [1:0] tab_w_valid;
  logic   [1:0] tab_w_ready;
  axi_w_t [1:0] tab_w;
  logic   [1:0] tab_b_valid;
  logic   [1:0] tab_b_ready;
  axi_b_t [1:0] tab_b;
  logic   [1:0] tab_ar_valid;
  logic   [1:0] tab_ar_ready;
  axi_a_t [1:0] tab_ar;
  logic   [1:0] tab_r_valid;
  logic   [1:0] tab_r_ready;
  axi_r_t [1:0] tab_r;


  mly_ftab u_ftab (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_req_valid   (ftab_req_valid),
      .o_req_ready   (ftab_req_ready),
      .i_req         (ftab_req),
      .o_rsp_valid   (ftab_rsp_valid),
      .i_rsp_ready   (ftab_rsp_ready),
      .o_rsp         (ftab_rsp),
      .i_wb_valid    (ctxm_wb_valid),
      .o_wb_ready    (ctxm_wb_ready),
      .i_wb          (ctxm_wb),
      .o_wb_rsp_valid(ctxm_wb_rsp_valid),
      .i_wb_rsp_ready(ctxm_wb_rsp_ready),
      .o_wb_rsp      (ctxm_wb_rsp),
      .o_aw_valid    (tab_aw_valid),
      .i_aw_ready    (tab_aw_ready),
      .o_aw          (tab_aw),
      .o_w_valid     (tab_w_valid),
      .i_w_ready     (tab_w_ready),
      .o_w           (tab_w),
      .i_b_valid     (tab_b_valid),
      .o_b_ready     (tab_b_ready),
      .i_b           (tab_b),
      .o_ar_valid    (tab_ar_valid),
      .i_ar_ready    (tab_ar_ready),
      .o_ar          (tab_ar),
      .i_r_valid     (tab_r_valid),
      .o_r_ready     (tab_r_ready),
      .i_r           (tab_r),
      .i_init_start  (init_start),
      .o_init_busy   (init_busy),
      .o_init_done   (ftab_init_done),
      .o_evt_valid   (evt_valid[EVT_TAB]),
      .i_evt_ready   (evt_ready[EVT_TAB]),
      .o_evt         (evt[EVT_TAB]),
      .o_bad_full    (tab_bad_full),
      .o_cnt_inc     (cnt_inc[CNT_SRC_FTAB])
  );

  // Table ports. Every valid and ready at the block's ports is held low during reset, including
  // the first reset cycle, in which the units' registers still hold their old values
  assign o_tab0_awvalid = tab_aw_valid[0] && i_rst_n;
  assign o_tab0_awid = tab_aw[0].id;
  assign o_tab0_awaddr = tab_aw[0].addr;
  assign o_tab0_awlen = tab_aw[0].len;
  assign o_tab0_awsize = AXI_SIZE_64;
  assign o_tab0_awburst = AXI_BURST_INCR;
  assign o_tab0_wvalid = tab_w_valid[0] && i_rst_n;
  assign o_tab0_wdata = tab_w[0].data;
  assign o_tab0_wstrb = tab_w[0].strb;
  assign o_tab0_wlast = tab_w[0].last;
  assign o_tab0_bready = tab_b_ready[0] && i_rst_n;
  assign o_tab0_arvalid = tab_ar_valid[0] && i_rst_n;
  assign o_tab0_arid = tab_ar[0].id;
  assign o_tab0_araddr = tab_ar[0].addr;
  assign o_tab0_arlen = tab_ar[0].len;
  assign o_tab0_arsize = AXI_SIZE_64;
  assign o_tab0_arburst = AXI_BURST_INCR;
  assign o_tab0_rready = tab_r_ready[0] && i_rst_n;

  assign o_tab1_awvalid = tab_aw_valid[1] && i_rst_n;
  assign o_tab1_awid = tab_aw[1].id;
  assign o_tab1_awaddr = tab_aw[1].addr;
  assign o_tab1_awlen = tab_aw[1].len;
  assign o_tab1_awsize = AXI_SIZE_64;
  assign o_tab1_awburst = AXI_BURST_INCR;
  assign o_tab1_wvalid = tab_w_valid[1] && i_rst_n;
  assign o_tab1_wdata = tab_w[1].data;
  assign o_tab1_wstrb = tab_w[1].strb;
  assign o_tab1_wlast = tab_w[1].last;
  assign o_tab1_bready = tab_b_ready[1] && i_rst_n;
  assign o_tab1_arvalid = tab_ar_valid[1] && i_rst_n;
  assign o_tab1_arid = tab_ar[1].id;
  assign o_tab1_araddr = tab_ar[1].addr;
  assign o_tab1_arlen = tab_ar[1].len;
  assign o_tab1_arsize = AXI_SIZE_64;
  assign o_tab1_arburst = AXI_BURST_INCR;
  assign o_tab1_rready = tab_r_ready[1] && i_rst_n;

  assign tab_aw_ready = {i_tab1_awready, i_tab0_awready};
  assign tab_w_ready = {i_tab1_wready, i_tab0_wready};
  assign tab_b_valid = {i_tab1_bvalid, i_tab0_bvalid};
  assign tab_b[0] = '{id: i_tab0_bid, resp: i_tab0_bresp};
  assign tab_b[1] = '{id: i_tab1_bid, resp: i_tab1_bresp};
  assign tab_ar_ready = {i_tab1_arready, i_tab0_arready};
  assign tab_r_valid = {i_tab1_rvalid, i_tab0_rvalid};
  assign tab_r[0] = '{
          id: i_tab0_rid,
          data: i_tab0_rdata,
          resp: i_tab0_rresp,
          last: i_tab0_rlast
      };
  assign tab_r[1] = '{
          id: i_tab1_rid,
          data: i_tab1_rdata,
          resp: i_tab1_rresp,
          last: i_tab1_rlast
      };

  // Engines
  logic [NUM_ENGINES-1:0] od_valid;
  logic [NUM_ENGINES-1:0] od_ready;
  odesc_t [NUM_ENGINES-1:0] od;
  logic [NUM_QUEUES-1:0] queue_full;
  logic [NUM_QUEUES-1:0] queue_pace;

  logic [NUM_ENGINES-1:0] rseg_valid;
  logic [NUM_ENGINES-1:0] rseg_ready;
  rseg_t [NUM_ENGINES-1:0] rseg;
  logic [NUM_ENGINES-1:0] rret_valid;
  logic [NUM_ENGINES-1:0] rret_ready;
  rret_t [NUM_ENGINES-1:0] rret;

  logic [NUM_ENGINES-1:0] skip_valid;
  logic [NUM_ENGINES-1:0][QUEUE_W-1:0] skip_queue;
  logic [NUM_ENGINES-1:0][SKIP_BYTES_W-1:0] skip_bytes;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    mly_tcpt #(
        .ENGINE(engine)
    ) u_tcpt (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cfg       (cfg),
        .i_disp_valid(disp_valid[engine]),
        .o_disp_ready(disp_ready[engine]),
        .i_disp      (disp[engine]),
        .o_ret_valid (ret_valid[engine]),
        .i_ret_ready (ret_ready[engine]),
        .o_ret       (ret[engine]),
        .o_od_valid  (od_valid[engine]),
        .i_od_ready  (od_ready[engine]),
        .o_od        (od[engine]),
        .i_queue_full(queue_full),
        .i_queue_pace(queue_pace),
        .o_rseg_valid(rseg_valid[engine]),
        .i_rseg_ready(rseg_ready[engine]),
        .o_rseg      (rseg[engine]),
        .i_rret_valid(rret_valid[engine]),
        .o_rret_ready(rret_ready[engine]),
        .i_rret      (rret[engine]),
        .o_evt_valid (evt_valid[engine]),
        .i_evt_ready (evt_ready[engine]),
        .o_evt       (evt[engine]),
        .o_cnt_inc   (cnt_inc[CNT_SRC_TCPT0+engine]),
        .o_skip_valid(skip_valid[engine]),
        .o_skip_queue(skip_queue[engine]),
        .o_skip_bytes(skip_bytes[engine])
    );
  end

  // Out-of-order path
  // Requests of the out-of-order path to the segment buffer
  logic sb_rq_valid;
  logic sb_rq_ready;
  sb_req_t sb_rq;
  logic sb_rs_valid;
  sb_rsp_t sb_rs;

  // Share of the block that the out-of-order path holds. The engines read the full flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic ooo_share_full;
  /* verilator lint_on UNUSEDSIGNAL */

  mly_reasm u_reasm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_rseg_valid      (rseg_valid),
      .o_rseg_ready      (rseg_ready),
      .i_rseg            (rseg),
      .o_rret_valid      (rret_valid),
      .i_rret_ready      (rret_ready),
      .o_rret            (rret),
      .i_drain_valid     (drain_valid),
      .o_drain_ready     (drain_ready),
      .i_drain_slot      (drain_slot),
      .o_drain_done_valid(drain_done_valid),
      .i_drain_done_ready(drain_done_ready),
      .o_drain_done_slot (drain_done_slot),
      .o_drain_done_lost (drain_done_lost),
      .o_rq_valid        (sb_rq_valid),
      .i_rq_ready        (sb_rq_ready),
      .o_rq              (sb_rq),
      .i_rs_valid        (sb_rs_valid),
      .i_rs              (sb_rs),
      .o_evt_valid       (evt_valid[EVT_REASM]),
      .i_evt_ready       (evt_ready[EVT_REASM]),
      .o_evt             (evt[EVT_REASM]),
      .o_cnt_inc         (cnt_inc[CNT_SRC_REASM]),
      .o_share_full      (ooo_share_full),
      .o_held_entries    (ooo_held_entries),
      .o_held_cells      (ooo_held_cells)
  );

  // Output, with its segment-memory reads through mly_sbuf
  logic out_tvalid;
  logic sb_out_valid;
  logic sb_out_ready;
  ps_rd_req_t sb_out;
  logic [BLOCK_W-1:0] sb_out_block;
  logic sb_out_free;
  logic sb_out_rsp_valid;
  ps_rd_rsp_t sb_out_rsp;
  logic sb_out_rsp_err;

  mly_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_od_valid     (od_valid),
      .o_od_ready     (od_ready),
      .i_od           (od),
      .o_queue_full   (queue_full),
      .o_queue_pace   (queue_pace),
      .o_ps_req_valid (ps_rd_valid[PS_RD_OUT]),
      .i_ps_req_ready (ps_rd_ready[PS_RD_OUT]),
      .o_ps_req       (ps_rd[PS_RD_OUT]),
      .i_ps_rsp_valid (ps_rsp_valid[PS_RD_OUT]),
      .i_ps_rsp       (ps_rsp),
      .o_ps_free_valid(ps_free_valid[FREE_OUT]),
      .i_ps_free_ready(ps_free_ready[FREE_OUT]),
      .o_ps_free      (ps_free[FREE_OUT]),
      .o_sb_req_valid (sb_out_valid),
      .i_sb_req_ready (sb_out_ready),
      .o_sb_req       (sb_out),
      .o_sb_req_block (sb_out_block),
      .o_sb_req_free  (sb_out_free),
      .i_sb_rsp_valid (sb_out_rsp_valid),
      .i_sb_rsp       (sb_out_rsp),
      .i_sb_rsp_err   (sb_out_rsp_err),
      .o_tvalid       (out_tvalid),
      .i_tready       (i_out_tready),
      .o_tdata        (o_out_tdata),
      .o_tkeep        (o_out_tkeep),
      .o_tlast        (o_out_tlast),
      .o_tuser        (o_out_tuser),
      .o_tdest        (o_out_tdest),
      .i_credit_valid (i_credit_valid),
      .i_credit_queue (i_credit_queue),
      .i_credit_beats (i_credit_beats),
      .i_skip_valid   (skip_valid),
      .i_skip_queue   (skip_queue),
      .i_skip_bytes   (skip_bytes),
      .o_evt_valid    (evt_valid[EVT_OUT]),
      .i_evt_ready    (evt_ready[EVT_OUT]),
      .o_evt          (evt[EVT_OUT]),
      .o_cnt_inc      (cnt_inc[CNT_SRC_OUT])
  );

  assign o_out_tvalid = out_tvalid && i_rst_n;
  assign o_evt_tvalid = evt_tvalid && i_rst_n;

  // Segment buffer
  logic   seg_aw_valid;
  axi_a_t seg_aw;
  logic   seg_w_valid;
  axi_w_t seg_w;
  logic   seg_b_ready;
  logic   seg_ar_valid;
  axi_a_t seg_ar;
  logic   seg_r_ready;

  mly_sbuf #(
      .NUM_BLOCKS  (SEG_BLOCKS),
      .RING_ENTRIES(2 ** $clog2(SEG_BLOCKS + 1))
  ) u_sbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_now_ts       (now_ts),
      .i_rq_valid     (sb_rq_valid),
      .o_rq_ready     (sb_rq_ready),
      .i_rq           (sb_rq),
      .o_rs_valid     (sb_rs_valid),
      .i_rs_ready     (1'b1),
      .o_rs           (sb_rs),
      .i_out_valid    (sb_out_valid),
      .o_out_ready    (sb_out_ready),
      .i_out          (sb_out),
      .i_out_block    (sb_out_block),
      .i_out_free     (sb_out_free),
      .o_out_rsp_valid(sb_out_rsp_valid),
      .o_out_rsp      (sb_out_rsp),
      .o_out_rsp_err  (sb_out_rsp_err),
      .o_ps_valid     (ps_rd_valid[PS_RD_SBUF]),
      .i_ps_ready     (ps_rd_ready[PS_RD_SBUF]),
      .o_ps           (ps_rd[PS_RD_SBUF]),
      .i_ps_rsp_valid (ps_rsp_valid[PS_RD_SBUF]),
      .i_ps_rsp       (ps_rsp),
      .o_evict_valid  (evict_cmd_valid),
      .i_evict_ready  (evict_cmd_ready),
      .o_evict        (evict_cmd),
      .o_aw_valid     (seg_aw_valid),
      .i_aw_ready     (i_seg_awready),
      .o_aw           (seg_aw),
      .o_w_valid      (seg_w_valid),
      .i_w_ready      (i_seg_wready),
      .o_w            (seg_w),
      .i_b_valid      (i_seg_bvalid),
      .o_b_ready      (seg_b_ready),
      .i_b            ('{id: i_seg_bid, resp: i_seg_bresp}),
      .o_ar_valid     (seg_ar_valid),
      .i_ar_ready     (i_seg_arready),
      .o_ar           (seg_ar),
      .i_r_valid      (i_seg_rvalid),
      .o_r_ready      (seg_r_ready),
      .i_r            ('{id: i_seg_rid, data: i_seg_rdata, resp: i_seg_rresp, last: i_seg_rlast}),
      .o_evt_valid    (evt_valid[EVT_SEG]),
      .i_evt_ready    (evt_ready[EVT_SEG]),
      .o_evt          (evt[EVT_SEG]),
      .o_free_blocks  (free_blocks),
      .o_cnt_inc      (cnt_inc[CNT_SRC_SBUF])
  );

  assign o_seg_awvalid = seg_aw_valid && i_rst_n;
  assign o_seg_awid = seg_aw.id;
  assign o_seg_awaddr = seg_aw.addr;
  assign o_seg_awlen = seg_aw.len;
  assign o_seg_awsize = AXI_SIZE_64;
  assign o_seg_awburst = AXI_BURST_INCR;
  assign o_seg_wvalid = seg_w_valid && i_rst_n;
  assign o_seg_wdata = seg_w.data;
  assign o_seg_wstrb = seg_w.strb;
  assign o_seg_wlast = seg_w.last;
  assign o_seg_bready = seg_b_ready && i_rst_n;
  assign o_seg_arvalid = seg_ar_valid && i_rst_n;
  assign o_seg_arid = seg_ar.id;
  assign o_seg_araddr = seg_ar.addr;
  assign o_seg_arlen = seg_ar.len;
  assign o_seg_arsize = AXI_SIZE_64;
  assign o_seg_arburst = AXI_BURST_INCR;
  assign o_seg_rready = seg_r_ready && i_rst_n;

  assign cnt_inc[NUM_CNT_SRC-1] = '0;

endmodule
