// Register block with the run-time configuration, control, status and event counters
//
// It is an APB slave with zero wait states. The setup phase decodes the address and registers the
// read data and error response, and the access phase returns them. Writes take effect at the end of
// the access phase. Because o_pready is low while i_rst_n is low, a transfer that meets a reset waits
// for it and completes against the reset state, with one wait state if its setup phase was lost.
module mly_csr
  import mly_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // APB
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic     [       15:0] i_paddr,
    input  logic     [       31:0] i_pwdata,
    output logic     [       31:0] o_prdata,
    output logic                   o_pready,
    output logic                   o_pslverr,
    // Configuration and control
    output cfg_t                   o_cfg,
    output logic                   o_init_start,
    output logic                   o_flush_start,
    // Status
    input  logic                   i_init_busy,
    input  logic                   i_init_done,
    input  logic                   i_flush_busy,
    input  logic                   i_tab_bad_full,
    input  logic     [       16:0] i_ho_occupancy,
    input  logic     [BLOCK_W-1:0] i_free_blocks,
    input  logic     [    IFT_W:0] i_ift_used,
    input  logic     [        8:0] i_ooo_held_entries,
    input  logic     [       10:0] i_ooo_held_cells,
    // Counter increments
    input  cnt_inc_t               i_cnt_inc         [NUM_CNT_SRC]
);

  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);

  // Register addresses
  localparam logic [7:0] ADDR_ID = 8'h00;
  localparam logic [7:0] ADDR_VERSION = 8'h04;
  localparam logic [7:0] ADDR_CTRL = 8'h08;
  localparam logic [7:0] ADDR_STATUS = 8'h0C;
  localparam logic [7:0] ADDR_TABLE_LOG2 = 8'h10;
  localparam logic [7:0] ADDR_QUEUE_COUNT = 8'h14;
  localparam logic [7:0] ADDR_MODE = 8'h18;
  localparam logic [7:0] ADDR_BYTE_LIMIT = 8'h1C;
  localparam logic [7:0] ADDR_TIME_SHIFT = 8'h20;
  localparam logic [7:0] ADDR_IDLE_TIMEOUT = 8'h24;
  localparam logic [7:0] ADDR_CLOSED_TIMEOUT = 8'h28;
  localparam logic [7:0] ADDR_HOLE_TIMEOUT = 8'h2C;
  localparam logic [7:0] ADDR_HO_TIMEOUT = 8'h30;
  localparam logic [7:0] ADDR_HO_SYNACK_FLOOR = 8'h34;
  localparam logic [7:0] ADDR_HO_STEP0 = 8'h38;
  localparam logic [7:0] ADDR_HO_STEP1 = 8'h3C;
  localparam logic [7:0] ADDR_HO_STEP2 = 8'h40;
  localparam logic [7:0] ADDR_HO_STEP3 = 8'h44;
  localparam logic [7:0] ADDR_QUOTA_FLOW = 8'h48;
  localparam logic [7:0] ADDR_QUOTA_PREFIX = 8'h4C;
  localparam logic [7:0] ADDR_PREFIX_LEN = 8'h50;
  localparam logic [7:0] ADDR_LOW_WATER = 8'h54;
  localparam logic [7:0] ADDR_WALK_INTERVAL = 8'h58;
  localparam logic [7:0] ADDR_QUEUE_MARK = 8'h5C;
  localparam logic [7:0] ADDR_QUEUE_CELL_LIMIT = 8'h60;
  localparam logic [7:0] ADDR_TOTAL_CELL_LIMIT = 8'h64;
  localparam logic [7:0] ADDR_OOO_SHARE = 8'h68;
  localparam logic [7:0] ADDR_H1_KEY0 = 8'h80;
  localparam logic [7:0] ADDR_H1_KEY1 = 8'h84;
  localparam logic [7:0] ADDR_H1_KEY2 = 8'h88;
  localparam logic [7:0] ADDR_H1_KEY3 = 8'h8C;
  localparam logic [7:0] ADDR_H2_KEY0 = 8'h90;
  localparam logic [7:0] ADDR_H2_KEY1 = 8'h94;
  localparam logic [7:0] ADDR_H2_KEY2 = 8'h98;
  localparam logic [7:0] ADDR_H2_KEY3 = 8'h9C;
  localparam logic [7:0] ADDR_HO_OCCUPANCY = 8'hC0;
  localparam logic [7:0] ADDR_FREE_BLOCKS = 8'hC4;
  localparam logic [7:0] ADDR_IFT_USED = 8'hC8;
  localparam logic [7:0] ADDR_OOO_HELD = 8'hCC;

  // Counter window at 0x400, 8 bytes per counter
  localparam logic [6:0] COUNTER_PAGE = 7'h02;

  localparam logic [31:0] ID_VALUE = 32'h4D4C_5953;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL bits
  localparam int unsigned CTRL_DP_ENABLE = 0;
  localparam int unsigned CTRL_INIT_START = 1;
  localparam int unsigned CTRL_FLUSH_START = 2;
  localparam int unsigned CTRL_CNT_CLEAR = 3;

  // Reset configuration
  // The hash keys start from fixed nonzero words (hexadecimal digits of pi) so that H1 and H2
  // differ before software loads its own secret keys.
  function automatic cfg_t reset_cfg();
    cfg_t cfg;
    cfg = '0;
    cfg.table_log2 = 5'(TAB_LOG2_MIN);
    cfg.queue_count = 5'(NUM_QUEUES);
    cfg.default_action = ACT_REASSEMBLE;
    cfg.pickup_en = 1'b1;
    cfg.csum_enforce = 1'b1;
    cfg.time_shift = 6'd10;
    cfg.idle_timeout = 32'h1000_0000;
    cfg.closed_timeout = 32'h0080_0000;
    cfg.hole_timeout = 32'h0010_0000;
    cfg.ho_timeout = 32'h0080_0000;
    cfg.ho_synack_floor = 32'h0010_0000;
    cfg.ho_steps[0] = '{threshold: 16'h8000, shift: 5'd1};
    cfg.ho_steps[1] = '{threshold: 16'hC000, shift: 5'd2};
    cfg.ho_steps[2] = '{threshold: 16'hE000, shift: 5'd3};
    cfg.ho_steps[3] = '{threshold: 16'hF000, shift: 5'd4};
    cfg.quota_flow = 16'd64;
    cfg.quota_prefix = 16'd4096;
    cfg.prefix_v4 = 6'd24;
    cfg.prefix_v6 = 7'd48;
    cfg.low_water = 20'd1024;
    cfg.walk_interval = 16'd64;
    cfg.queue_mark = 8'd16;
    cfg.queue_cell_limit = 10'd128;
    cfg.total_cell_limit = 10'd512;
    cfg.ooo_share_entries = 9'd64;
    cfg.ooo_share_cells = 11'd256;
    cfg.h1_key = 128'h0370_7344_1319_8A2E_85A3_08D3_243F_6A88;
    cfg.h2_key = 128'hEC4E_6C89_082E_FA98_299F_31D0_A409_3822;
    return cfg;
  endfunction

  // Transfer state
  logic captured_r;
  logic capture;
  logic complete;
  logic [31:0] rdata_r;
  logic error_r;
  logic write_ok_r;
  logic [7:0] wr_addr_r;
  logic [31:0] wdata_r;

  // Address decode
  logic in_page0;
  logic in_counters;
  logic [INDEX_W-1:0] counter_index;
  logic counter_ok;
  logic counter_high;

  // Read and write checks
  logic [31:0] read_value;
  logic read_mapped;
  logic write_error;
  logic write_commit;

  // Registers
  cfg_t cfg_r;
  logic init_start_r;
  logic flush_start_r;
  logic ctrl_setup;
  logic counter_clear;
  logic [31:0] counter_low;
  logic [31:0] counter_high_word;

  assign in_page0 = (i_paddr[15:8] == 8'h00);
  assign in_counters = (i_paddr[15:9] == COUNTER_PAGE) && (i_paddr[1:0] == 2'b00);
  assign counter_index = i_paddr[3+:INDEX_W];
  assign counter_ok = in_counters && (32'(counter_index) < NUM_COUNTERS);
  assign counter_high = i_paddr[2];

  // Handshake
  assign capture = i_psel && !captured_r;
  assign complete = i_rst_n && i_psel && i_penable && captured_r;
  assign o_pready = complete;
  assign o_prdata = rdata_r;
  assign o_pslverr = complete && error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= 1'b0;
      rdata_r    <= '0;
      error_r    <= 1'b0;
      write_ok_r <= 1'b0;
      wr_addr_r  <= '0;
      wdata_r    <= '0;
    end else begin
      captured_r <= i_psel && !(i_penable && captured_r);
      if (capture) begin
        rdata_r    <= i_pwrite ? '0 : read_value;
        error_r    <= i_pwrite ? write_error : !read_mapped;
        write_ok_r <= i_pwrite && !write_error;
        wr_addr_r  <= i_paddr[7:0];
        wdata_r    <= i_pwdata;
      end
    end
  end

  // Read mux
  always_comb begin
    read_value  = '0;
    read_mapped = 1'b1;
    if (counter_ok) begin
      read_value = counter_high ? counter_high_word : counter_low;
    end else if (in_page0) begin
      case (i_paddr[7:0])
        ADDR_ID: read_value = ID_VALUE;
        ADDR_VERSION: read_value = VERSION_VALUE;
        ADDR_CTRL: read_value = 32'(cfg_r.dp_enable);
        ADDR_STATUS:
        read_value = 32'({i_tab_bad_full, cfg_r.dp_enable, i_flush_busy, i_init_busy, i_init_done});
        ADDR_TABLE_LOG2: read_value = 32'(cfg_r.table_log2);
        ADDR_QUEUE_COUNT: read_value = 32'(cfg_r.queue_count);
        ADDR_MODE:
        read_value = 32'({
          cfg_r.exc_other_en,
          cfg_r.exc_malformed_en,
          cfg_r.csum_enforce,
          cfg_r.pickup_en,
          cfg_r.overlap_last_wins,
          cfg_r.default_action
        });
        ADDR_BYTE_LIMIT: read_value = 32'(cfg_r.default_byte_limit);
        ADDR_TIME_SHIFT: read_value = 32'(cfg_r.time_shift);
        ADDR_IDLE_TIMEOUT: read_value = cfg_r.idle_timeout;
        ADDR_CLOSED_TIMEOUT: read_value = cfg_r.closed_timeout;
        ADDR_HOLE_TIMEOUT: read_value = cfg_r.hole_timeout;
        ADDR_HO_TIMEOUT: read_value = cfg_r.ho_timeout;
        ADDR_HO_SYNACK_FLOOR: read_value = cfg_r.ho_synack_floor;
        ADDR_HO_STEP0: read_value = 32'({cfg_r.ho_steps[0].shift, cfg_r.ho_steps[0].threshold});
        ADDR_HO_STEP1: read_value = 32'({cfg_r.ho_steps[1].shift, cfg_r.ho_steps[1].threshold});
        ADDR_HO_STEP2: read_value = 32'({cfg_r.ho_steps[2].shift, cfg_r.ho_steps[2].threshold});
        ADDR_HO_STEP3: read_value = 32'({cfg_r.ho_steps[3].shift, cfg_r.ho_steps[3].threshold});
        ADDR_QUOTA_FLOW: read_value = 32'(cfg_r.quota_flow);
        ADDR_QUOTA_PREFIX: read_value = 32'(cfg_r.quota_prefix);
        ADDR_PREFIX_LEN: read_value = 32'({cfg_r.prefix_v6, 2'b00, cfg_r.prefix_v4});
        ADDR_LOW_WATER: read_value = 32'(cfg_r.low_water);
        ADDR_WALK_INTERVAL: read_value = 32'(cfg_r.walk_interval);
        ADDR_QUEUE_MARK: read_value = 32'(cfg_r.queue_mark);
        ADDR_QUEUE_CELL_LIMIT: read_value = 32'(cfg_r.queue_cell_limit);
        ADDR_TOTAL_CELL_LIMIT: read_value = 32'(cfg_r.total_cell_limit);
        ADDR_OOO_SHARE:
        read_value = 32'({5'd0, cfg_r.ooo_share_cells, 7'd0, cfg_r.ooo_share_entries});
        ADDR_H1_KEY0: read_value = cfg_r.h1_key[31:0];
        ADDR_H1_KEY1: read_value = cfg_r.h1_key[63:32];
        ADDR_H1_KEY2: read_value = cfg_r.h1_key[95:64];
        ADDR_H1_KEY3: read_value = cfg_r.h1_key[127:96];
        ADDR_H2_KEY0: read_value = cfg_r.h2_key[31:0];
        ADDR_H2_KEY1: read_value = cfg_r.h2_key[63:32];
        ADDR_H2_KEY2: read_value = cfg_r.h2_key[95:64];
        ADDR_H2_KEY3: read_value = cfg_r.h2_key[127:96];
        ADDR_HO_OCCUPANCY: read_value = 32'(i_ho_occupancy);
        ADDR_FREE_BLOCKS: read_value = 32'(i_free_blocks);
        ADDR_IFT_USED: read_value = 32'(i_ift_used);
        ADDR_OOO_HELD: read_value = 32'({5'd0, i_ooo_held_cells, 7'd0, i_ooo_held_entries});
        default: read_mapped = 1'b0;
      endcase
    end else begin
      read_mapped = 1'b0;
    end
  end

  // Write checks
  // Table size and queue count are refused while the datapath is enabled, because the units size
  // their tables and queue selection from them.
  always_comb begin
    write_error = 1'b0;
    if (!in_page0) begin
      write_error = 1'b1;
    end else begin
      case (i_paddr[7:0])
        ADDR_CTRL, ADDR_MODE, ADDR_BYTE_LIMIT, ADDR_TIME_SHIFT, ADDR_IDLE_TIMEOUT,
            ADDR_CLOSED_TIMEOUT, ADDR_HOLE_TIMEOUT, ADDR_HO_TIMEOUT, ADDR_HO_SYNACK_FLOOR,
            ADDR_HO_STEP0, ADDR_HO_STEP1, ADDR_HO_STEP2, ADDR_HO_STEP3, ADDR_QUOTA_FLOW,
            ADDR_QUOTA_PREFIX, ADDR_PREFIX_LEN, ADDR_LOW_WATER, ADDR_WALK_INTERVAL,
            ADDR_QUEUE_MARK, ADDR_QUEUE_CELL_LIMIT, ADDR_TOTAL_CELL_LIMIT, ADDR_OOO_SHARE, ADDR_H1_KEY0,
            ADDR_H1_KEY1, ADDR_H1_KEY2, ADDR_H1_KEY3, ADDR_H2_KEY0, ADDR_H2_KEY1, ADDR_H2_KEY2,
            ADDR_H2_KEY3:
        write_error = 1'b0;
        ADDR_TABLE_LOG2:
        write_error = cfg_r.dp_enable || (i_pwdata < TAB_LOG2_MIN) || (i_pwdata > TAB_LOG2_MAX);
        ADDR_QUEUE_COUNT:
        write_error = cfg_r.dp_enable || (i_pwdata == '0) || (i_pwdata > NUM_QUEUES);
        default: write_error = 1'b1;
      endcase
    end
  end

  assign write_commit = complete && write_ok_r;

  // Configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= reset_cfg();
    end else if (write_commit) begin
      case (wr_addr_r)
        ADDR_CTRL: cfg_r.dp_enable <= wdata_r[CTRL_DP_ENABLE];
        ADDR_TABLE_LOG2: cfg_r.table_log2 <= wdata_r[4:0];
        ADDR_QUEUE_COUNT: cfg_r.queue_count <= wdata_r[4:0];
        ADDR_MODE: begin
          cfg_r.default_action <= action_e'(wdata_r[1:0]);
          cfg_r.overlap_last_wins <= wdata_r[2];
          cfg_r.pickup_en <= wdata_r[3];
          cfg_r.csum_enforce <= wdata_r[4];
          cfg_r.exc_malformed_en <= wdata_r[5];
          cfg_r.exc_other_en <= wdata_r[6];
        end
        ADDR_BYTE_LIMIT: cfg_r.default_byte_limit <= wdata_r[23:0];
        ADDR_TIME_SHIFT: cfg_r.time_shift <= wdata_r[5:0];
        ADDR_IDLE_TIMEOUT: cfg_r.idle_timeout <= wdata_r;
        ADDR_CLOSED_TIMEOUT: cfg_r.closed_timeout <= wdata_r;
        ADDR_HOLE_TIMEOUT: cfg_r.hole_timeout <= wdata_r;
        ADDR_HO_TIMEOUT: cfg_r.ho_timeout <= wdata_r;
        ADDR_HO_SYNACK_FLOOR: cfg_r.ho_synack_floor <= wdata_r;
        ADDR_HO_STEP0: begin
          cfg_r.ho_steps[0].threshold <= wdata_r[15:0];
          cfg_r.ho_steps[0].shift <= wdata_r[20:16];
        end
        ADDR_HO_STEP1: begin
          cfg_r.ho_steps[1].threshold <= wdata_r[15:0];
          cfg_r.ho_steps[1].shift <= wdata_r[20:16];
        end
        ADDR_HO_STEP2: begin
          cfg_r.ho_steps[2].threshold <= wdata_r[15:0];
          cfg_r.ho_steps[2].shift <= wdata_r[20:16];
        end
        ADDR_HO_STEP3: begin
          cfg_r.ho_steps[3].threshold <= wdata_r[15:0];
          cfg_r.ho_steps[3].shift <= wdata_r[20:16];
        end
        ADDR_QUOTA_FLOW: cfg_r.quota_flow <= wdata_r[15:0];
        ADDR_QUOTA_PREFIX: cfg_r.quota_prefix <= wdata_r[15:0];
        ADDR_PREFIX_LEN: begin
          cfg_r.prefix_v4 <= wdata_r[5:0];
          cfg_r.prefix_v6 <= wdata_r[14:8];
        end
        ADDR_LOW_WATER: cfg_r.low_water <= wdata_r[19:0];
        ADDR_WALK_INTERVAL: cfg_r.walk_interval <= wdata_r[15:0];
        ADDR_QUEUE_MARK: cfg_r.queue_mark <= wdata_r[7:0];
        ADDR_QUEUE_CELL_LIMIT: cfg_r.queue_cell_limit <= wdata_r[9:0];
        ADDR_TOTAL_CELL_LIMIT: cfg_r.total_cell_limit <= wdata_r[9:0];
        ADDR_OOO_SHARE: begin
          cfg_r.ooo_share_entries <= wdata_r[8:0];
          cfg_r.ooo_share_cells   <= wdata_r[26:16];
        end
        ADDR_H1_KEY0: cfg_r.h1_key[31:0] <= wdata_r;
        ADDR_H1_KEY1: cfg_r.h1_key[63:32] <= wdata_r;
        ADDR_H1_KEY2: cfg_r.h1_key[95:64] <= wdata_r;
        ADDR_H1_KEY3: cfg_r.h1_key[127:96] <= wdata_r;
        ADDR_H2_KEY0: cfg_r.h2_key[31:0] <= wdata_r;
        ADDR_H2_KEY1: cfg_r.h2_key[63:32] <= wdata_r;
        ADDR_H2_KEY2: cfg_r.h2_key[95:64] <= wdata_r;
        ADDR_H2_KEY3: cfg_r.h2_key[127:96] <= wdata_r;
        default: ;
      endcase
    end
  end

  assign o_cfg = cfg_r;

  // Control pulses. They are registered from the setup phase, so they fall in the access phase and
  // the units' busy flags are already set for a STATUS read whose setup phase comes next.
  assign ctrl_setup = capture && i_pwrite && in_page0 && (i_paddr[7:0] == ADDR_CTRL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_start_r  <= 1'b0;
      flush_start_r <= 1'b0;
    end else begin
      init_start_r  <= ctrl_setup && i_pwdata[CTRL_INIT_START];
      flush_start_r <= ctrl_setup && i_pwdata[CTRL_FLUSH_START];
    end
  end

  assign o_init_start  = init_start_r;
  assign o_flush_start = flush_start_r;
  assign counter_clear = write_commit && (wr_addr_r == ADDR_CTRL) && wdata_r[CTRL_CNT_CLEAR];

  // Counters
  mly_csr_counters u_counters (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cnt_inc (i_cnt_inc),
      .i_clear   (counter_clear),
      .i_rd_index(counter_index),
      .i_rd_latch(capture && !i_pwrite && counter_ok && !counter_high),
      .o_rd_low  (counter_low),
      .o_rd_high (counter_high_word)
  );

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_init_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_start |=> !o_init_start);
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_start |=> !o_flush_start);
  a_pulse_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_start || o_flush_start |-> write_commit && (wr_addr_r == ADDR_CTRL));
  a_table_log2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(cfg_r.table_log2) >= TAB_LOG2_MIN && 32'(cfg_r.table_log2) <= TAB_LOG2_MAX);
  a_queue_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cfg_r.queue_count != '0 && 32'(cfg_r.queue_count) <= NUM_QUEUES);
  a_sizes_held_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.dp_enable |=> $stable(
      cfg_r.table_log2
  ) && $stable(
      cfg_r.queue_count
  ));
`endif

endmodule
