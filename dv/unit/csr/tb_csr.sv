// Register block test through APB against a model of the register map
module tb_csr;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  // A low-word read returns the increments sampled up to three edges before its setup edge
  localparam int unsigned LOW_LAG = 3;
  localparam int unsigned HIGH_LAG = 4;
  localparam int unsigned SNAP_DEPTH = 32;
  localparam int unsigned MAX_WAIT = 4;
  localparam int unsigned MAX_ERRORS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned seed = 1;
  int unsigned random_cycles = 20000;
  int unsigned watchdog_cycles = 2000000;
  string test_name = "all";

  always #1 clk = ~clk;

  // APB and status signals, driven at the falling edge
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  logic init_start;
  logic flush_start;
  logic init_busy = 1'b0;
  logic init_done = 1'b0;
  logic flush_busy = 1'b0;
  logic tab_bad_full = 1'b0;
  logic [16:0] ho_occupancy = '0;
  logic [BLOCK_W-1:0] free_blocks = '0;
  logic [IFT_W:0] ift_used = '0;
  logic [8:0] ooo_held_entries = '0;
  logic [10:0] ooo_held_cells = '0;
  cnt_inc_t inc[NUM_CNT_SRC];

  mly_csr dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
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
      .i_cnt_inc         (inc)
  );

  import "DPI-C" function int mly_header_register(input string name);
  import "DPI-C" function int mly_header_counter(input string name);
  import "DPI-C" function int mly_header_counter_count();
  import "DPI-C" function int mly_header_helper_ok();

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
      if (errors >= MAX_ERRORS) begin
        $fatal(1, "too many errors");
      end
    end
  endfunction

  // Register map model
  typedef enum {
    RK_CONST,
    RK_STATUS,
    RK_OCCUPANCY,
    RK_FREE,
    RK_IFT_USED,
    RK_OOO_HELD,
    RK_CTRL,
    RK_SIZE,
    RK_RW
  } reg_kind_e;

  typedef struct {
    string name;
    logic [15:0] addr;
    reg_kind_e kind;
    logic [31:0] reset;
    logic [31:0] mask;
    int unsigned min;
    int unsigned max;
  } reg_desc_t;

  localparam logic [15:0] A_CTRL = 16'h008;
  localparam logic [15:0] A_STATUS = 16'h00C;
  localparam logic [15:0] A_TABLE_LOG2 = 16'h010;
  localparam logic [15:0] A_QUEUE_COUNT = 16'h014;
  localparam logic [15:0] A_COUNTERS = 16'h400;

  reg_desc_t regs[$];
  logic [31:0] model[logic [15:0]];

  function automatic void add_reg(string name, logic [15:0] addr, reg_kind_e kind,
                                  logic [31:0] reset, logic [31:0] mask, int unsigned min = 0,
                                  int unsigned max = 0);
    reg_desc_t entry;
    entry.name  = name;
    entry.addr  = addr;
    entry.kind  = kind;
    entry.reset = reset;
    entry.mask  = mask;
    entry.min   = min;
    entry.max   = max;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    add_reg("ID", 16'h000, RK_CONST, 32'h4D4C_5953, '0);
    add_reg("VERSION", 16'h004, RK_CONST, 32'h0001_0000, '0);
    add_reg("CTRL", 16'h008, RK_CTRL, 32'h0, 32'h1);
    add_reg("STATUS", 16'h00C, RK_STATUS, 32'h0, '0);
    add_reg("TABLE_LOG2", 16'h010, RK_SIZE, 32'd4, 32'h1F, 4, 22);
    add_reg("QUEUE_COUNT", 16'h014, RK_SIZE, 32'd16, 32'h1F, 1, 16);
    add_reg("MODE", 16'h018, RK_RW, 32'h18, 32'h7F);
    add_reg("DEFAULT_BYTE_LIMIT", 16'h01C, RK_RW, 32'h0, 32'hFF_FFFF);
    add_reg("TIME_SHIFT", 16'h020, RK_RW, 32'd10, 32'h3F);
    add_reg("IDLE_TIMEOUT", 16'h024, RK_RW, 32'h1000_0000, '1);
    add_reg("CLOSED_TIMEOUT", 16'h028, RK_RW, 32'h0080_0000, '1);
    add_reg("HOLE_TIMEOUT", 16'h02C, RK_RW, 32'h0010_0000, '1);
    add_reg("HO_TIMEOUT", 16'h030, RK_RW, 32'h0080_0000, '1);
    add_reg("HO_SYNACK_FLOOR", 16'h034, RK_RW, 32'h0010_0000, '1);
    add_reg("HO_STEP0", 16'h038, RK_RW, 32'h0001_8000, 32'h1F_FFFF);
    add_reg("HO_STEP1", 16'h03C, RK_RW, 32'h0002_C000, 32'h1F_FFFF);
    add_reg("HO_STEP2", 16'h040, RK_RW, 32'h0003_E000, 32'h1F_FFFF);
    add_reg("HO_STEP3", 16'h044, RK_RW, 32'h0004_F000, 32'h1F_FFFF);
    add_reg("QUOTA_FLOW", 16'h048, RK_RW, 32'd64, 32'hFFFF);
    add_reg("QUOTA_PREFIX", 16'h04C, RK_RW, 32'd4096, 32'hFFFF);
    add_reg("PREFIX_LEN", 16'h050, RK_RW, 32'h3018, 32'h7F3F);
    add_reg("LOW_WATER", 16'h054, RK_RW, 32'd1024, 32'hF_FFFF);
    add_reg("WALK_INTERVAL", 16'h058, RK_RW, 32'd64, 32'hFFFF);
    add_reg("QUEUE_MARK", 16'h05C, RK_RW, 32'd16, 32'hFF);
    add_reg("QUEUE_CELL_LIMIT", 16'h060, RK_RW, 32'd128, 32'h3FF);
    add_reg("TOTAL_CELL_LIMIT", 16'h064, RK_RW, 32'd512, 32'h3FF);
    add_reg("OOO_SHARE", 16'h068, RK_RW, 32'h0100_0040, 32'h07FF_01FF);
    add_reg("H1_KEY0", 16'h080, RK_RW, 32'h243F_6A88, '1);
    add_reg("H1_KEY1", 16'h084, RK_RW, 32'h85A3_08D3, '1);
    add_reg("H1_KEY2", 16'h088, RK_RW, 32'h1319_8A2E, '1);
    add_reg("H1_KEY3", 16'h08C, RK_RW, 32'h0370_7344, '1);
    add_reg("H2_KEY0", 16'h090, RK_RW, 32'hA409_3822, '1);
    add_reg("H2_KEY1", 16'h094, RK_RW, 32'h299F_31D0, '1);
    add_reg("H2_KEY2", 16'h098, RK_RW, 32'h082E_FA98, '1);
    add_reg("H2_KEY3", 16'h09C, RK_RW, 32'hEC4E_6C89, '1);
    add_reg("HO_OCCUPANCY", 16'h0C0, RK_OCCUPANCY, 32'h0, '0);
    add_reg("FREE_BLOCKS", 16'h0C4, RK_FREE, 32'h0, '0);
    add_reg("IFT_USED", 16'h0C8, RK_IFT_USED, 32'h0, '0);
    add_reg("OOO_HELD", 16'h0CC, RK_OOO_HELD, 32'h0, '0);
  endfunction

  function automatic int find_reg(logic [15:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit is_counter(logic [15:0] addr);
    return addr >= A_COUNTERS && addr < A_COUNTERS + 16'(8 * NUM_COUNTERS) && addr[1:0] == 2'b00;
  endfunction

  function automatic bit is_mapped(logic [15:0] addr);
    return find_reg(addr) >= 0 || is_counter(addr);
  endfunction

  function automatic void model_reset_registers();
    foreach (regs[i]) begin
      model[regs[i].addr] = regs[i].reset;
    end
  endfunction

  // Outcome of a write in the model: 1 when PSLVERR is expected
  function automatic bit model_write(logic [15:0] addr, logic [31:0] data);
    int index = find_reg(addr);
    if (index < 0) begin
      return 1'b1;
    end
    case (regs[index].kind)
      RK_CONST, RK_STATUS, RK_OCCUPANCY, RK_FREE, RK_IFT_USED, RK_OOO_HELD: return 1'b1;
      RK_SIZE: begin
        if (model[A_CTRL][0] || data < regs[index].min || data > regs[index].max) begin
          return 1'b1;
        end
      end
      default: ;
    endcase
    model[addr] = data & regs[index].mask;
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    int index = find_reg(addr);
    case (regs[index].kind)
      RK_STATUS: return {27'h0, tab_bad_full, model[A_CTRL][0], flush_busy, init_busy, init_done};
      RK_OCCUPANCY: return 32'(ho_occupancy);
      RK_FREE: return 32'(free_blocks);
      RK_IFT_USED: return 32'(ift_used);
      RK_OOO_HELD: return {5'd0, ooo_held_cells, 7'd0, ooo_held_entries};
      default: return model[addr];
    endcase
  endfunction

  function automatic cfg_t model_cfg();
    cfg_t expect_cfg = '0;
    expect_cfg.dp_enable = model[16'h008][0];
    expect_cfg.table_log2 = model[16'h010][4:0];
    expect_cfg.queue_count = model[16'h014][4:0];
    expect_cfg.default_action = action_e'(model[16'h018][1:0]);
    expect_cfg.overlap_last_wins = model[16'h018][2];
    expect_cfg.pickup_en = model[16'h018][3];
    expect_cfg.csum_enforce = model[16'h018][4];
    expect_cfg.exc_malformed_en = model[16'h018][5];
    expect_cfg.exc_other_en = model[16'h018][6];
    expect_cfg.default_byte_limit = model[16'h01C][23:0];
    expect_cfg.time_shift = model[16'h020][5:0];
    expect_cfg.idle_timeout = model[16'h024];
    expect_cfg.closed_timeout = model[16'h028];
    expect_cfg.hole_timeout = model[16'h02C];
    expect_cfg.ho_timeout = model[16'h030];
    expect_cfg.ho_synack_floor = model[16'h034];
    for (int step = 0; step < 4; step++) begin
      expect_cfg.ho_steps[step].threshold = model[16'h038+16'(4*step)][15:0];
      expect_cfg.ho_steps[step].shift = model[16'h038+16'(4*step)][20:16];
    end
    expect_cfg.quota_flow = model[16'h048][15:0];
    expect_cfg.quota_prefix = model[16'h04C][15:0];
    expect_cfg.prefix_v4 = model[16'h050][5:0];
    expect_cfg.prefix_v6 = model[16'h050][14:8];
    expect_cfg.low_water = model[16'h054][19:0];
    expect_cfg.walk_interval = model[16'h058][15:0];
    expect_cfg.queue_mark = model[16'h05C][7:0];
    expect_cfg.queue_cell_limit = model[16'h060][9:0];
    expect_cfg.total_cell_limit = model[16'h064][9:0];
    expect_cfg.ooo_share_entries = model[16'h068][8:0];
    expect_cfg.ooo_share_cells = model[16'h068][26:16];
    expect_cfg.h1_key = {model[16'h08C], model[16'h088], model[16'h084], model[16'h080]};
    expect_cfg.h2_key = {model[16'h09C], model[16'h098], model[16'h094], model[16'h090]};
    return expect_cfg;
  endfunction

  // Counter model, advanced at every rising edge
  longint unsigned cycle = 0;
  longint unsigned clear_edge = '1;
  logic [63:0] counts[NUM_COUNTERS];
  logic [63:0] snaps[SNAP_DEPTH][NUM_COUNTERS];
  bit hold_valid = 1'b0;
  int unsigned hold_counter = 0;
  logic [31:0] hold_value = '0;
  longint unsigned init_expect[$];
  longint unsigned flush_expect[$];

  // Status flags as the table and the age walk drive them: registered from the start pulse, so set
  // from the cycle after it, and held for a while
  localparam int unsigned UNIT_BUSY_CYCLES = 40;
  bit units_on = 1'b0;
  int unsigned flush_left = 0;
  int unsigned init_left = 0;
  int unsigned busy_reads = 0;

  always @(posedge clk) begin
    if (units_on) begin
      if (!rst_n) begin
        flush_left = 0;
        init_left  = 0;
      end else begin
        if (flush_start) flush_left = UNIT_BUSY_CYCLES;
        else if (flush_left != 0) flush_left--;
        if (init_start) init_left = UNIT_BUSY_CYCLES;
        else if (init_left != 0) init_left--;
      end
      flush_busy <= (flush_left != 0);
      init_busy  <= (init_left != 0);
      init_done  <= rst_n && (init_left == 0);
    end
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    // A reset or clear also drops increments still in the pipeline, so every older snapshot reads
    // as zero afterwards.
    if (!rst_n || clear_edge == cycle) begin
      foreach (counts[c]) counts[c] = '0;
      foreach (snaps[slot, c]) snaps[slot][c] = '0;
    end
    if (rst_n) begin
      for (int source = 0; source < NUM_CNT_SRC; source++) begin
        for (int c = 0; c < NUM_COUNTERS; c++) begin
          counts[c] = counts[c] + 64'(inc[source][c]);
        end
      end
    end
    snaps[32'(cycle%64'(SNAP_DEPTH))] = counts;
  end

  // Control pulses, one cycle each, in the access phase of the CTRL write
  always @(negedge clk) begin
    if (rst_n) begin
      if (init_start) begin
        check(init_expect.size() != 0 && init_expect[0] == cycle, "unexpected o_init_start");
        if (init_expect.size() != 0) void'(init_expect.pop_front());
      end
      if (flush_start) begin
        check(flush_expect.size() != 0 && flush_expect[0] == cycle, "unexpected o_flush_start");
        if (flush_expect.size() != 0) void'(flush_expect.pop_front());
      end
      if (init_expect.size() != 0) begin
        check(init_expect[0] >= cycle, "missing o_init_start");
      end
      if (flush_expect.size() != 0) begin
        check(flush_expect[0] >= cycle, "missing o_flush_start");
      end
    end
  end

  // Increment stimulus
  typedef enum {
    INC_QUIET,
    INC_RANDOM,
    INC_FULL
  } inc_mode_e;
  inc_mode_e inc_mode = INC_QUIET;

  function automatic cnt_inc_t random_vector();
    logic [63:0] bits = {$urandom(), $urandom()};
    int unsigned density = $urandom_range(0, 3);
    case (density)
      0: bits = bits & {$urandom(), $urandom()};
      1: bits = bits | {$urandom(), $urandom()};
      2: bits = bits & {$urandom(), $urandom()} & {$urandom(), $urandom()};
      default: ;
    endcase
    return cnt_inc_t'(bits);
  endfunction

  // Driven just after the rising edge, so the test can set the mode or a one-cycle vector at the
  // falling edge without racing this process.
  cnt_inc_t inc_once[NUM_CNT_SRC];
  bit inc_once_valid = 1'b0;

  always @(posedge clk) begin
    #0.2;
    for (int source = 0; source < NUM_CNT_SRC; source++) begin
      if (inc_once_valid) begin
        inc[source] = inc_once[source];
      end else begin
        case (inc_mode)
          INC_RANDOM: inc[source] = random_vector();
          INC_FULL: inc[source] = '1;
          default: inc[source] = '0;
        endcase
      end
    end
    inc_once_valid = 1'b0;
  end

  // Test steps
  // Every test is a list of steps run by one sequencer, so that each timed task has a single call
  // site and the simulator build stays small.
  typedef enum {
    OP_READ,
    OP_WRITE,
    OP_WAIT,
    OP_INC_MODE,
    OP_INC_COUNTER,
    OP_INC_SOURCE,
    OP_PRELOAD,
    OP_STATUS,
    OP_RESET,
    OP_RESET_ACCESS,
    OP_CHECK_CFG,
    OP_CHECK_PULSES,
    OP_UNITS
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    logic [15:0] addr;
    logic [31:0] data;
    logic [63:0] value;
    int unsigned count;
    bit flag;
    bit write;
  } op_t;

  op_t ops[$];

  function automatic void push(op_kind_e kind, logic [15:0] addr = '0, logic [31:0] data = '0,
                               logic [63:0] value = '0, int unsigned count = 0, bit flag = 1'b0,
                               bit write = 1'b0);
    op_t op;
    op.kind  = kind;
    op.addr  = addr;
    op.data  = data;
    op.value = value;
    op.count = count;
    op.flag  = flag;
    op.write = write;
    ops.push_back(op);
  endfunction

  function automatic void push_read(logic [15:0] addr);
    push(OP_READ, addr);
  endfunction

  function automatic void push_write(logic [15:0] addr, logic [31:0] data);
    push(OP_WRITE, addr, data);
  endfunction

  function automatic void push_wait(int unsigned count);
    push(OP_WAIT, '0, '0, '0, count);
  endfunction

  function automatic void push_mode(inc_mode_e mode);
    push(OP_INC_MODE, '0, 32'(mode));
  endfunction

  function automatic logic [15:0] counter_addr(int unsigned counter, bit high);
    return A_COUNTERS + 16'(8 * counter) + (high ? 16'h4 : 16'h0);
  endfunction

  function automatic void push_pair(int unsigned counter);
    push_read(counter_addr(counter, 1'b0));
    push_read(counter_addr(counter, 1'b1));
  endfunction

  // Low word, then an access of another kind, then the high word
  function automatic void push_split_pair(int unsigned counter, int unsigned between);
    push_read(counter_addr(counter, 1'b0));
    case (between)
      0: ;
      1: begin
        push_read(16'h000);
        push_write(16'h008, 32'h0);
        push_read(16'h010);
      end
      default: push_read(counter_addr((counter + 1) % NUM_COUNTERS, 1'b1));
    endcase
    push_read(counter_addr(counter, 1'b1));
  endfunction

  function automatic void push_check_all();
    foreach (regs[i]) push_read(regs[i].addr);
    push(OP_CHECK_CFG);
  endfunction

  // APB master
  realtime released_at = -1.0;

  task automatic to_negedge();
    if ($realtime != released_at) @(negedge clk);
  endtask

  // Counter words as the model predicts them for a read with the given setup edge
  function automatic logic [31:0] counter_expect(logic [15:0] addr, longint unsigned setup_edge);
    int unsigned counter = (32'(addr) - 32'(A_COUNTERS)) / 8;
    int unsigned low_slot = 32'((setup_edge - 64'(LOW_LAG)) % 64'(SNAP_DEPTH));
    int unsigned high_slot = 32'((setup_edge - 64'(HIGH_LAG)) % 64'(SNAP_DEPTH));
    if (!addr[2]) begin
      hold_valid   = 1'b1;
      hold_counter = counter;
      hold_value   = snaps[low_slot][counter][63:32];
      return snaps[low_slot][counter][31:0];
    end
    if (hold_valid && hold_counter == counter) begin
      return hold_value;
    end
    return snaps[high_slot][counter][63:32];
  endfunction

  function automatic void check_access(bit write, logic [15:0] addr, logic [31:0] data,
                                       logic [31:0] rdata, bit error, longint unsigned setup_edge,
                                       int waits);
    bit expect_error;
    logic [31:0] expect_data = '0;
    check(waits == 0, $sformatf("access to 0x%h took %0d wait states", addr, waits));
    if (write) begin
      expect_error = model_write(addr, data);
      check(cfg == model_cfg(), $sformatf("o_cfg differs from the model after write 0x%h", addr));
    end else begin
      expect_error = !is_mapped(addr);
      if (is_counter(addr)) begin
        expect_data = counter_expect(addr, setup_edge);
      end else if (!expect_error) begin
        expect_data = model_read(addr);
      end
      if (addr == A_STATUS && rdata[2:1] != '0) busy_reads++;
      check(rdata == expect_data, $sformatf(
            "read 0x%h: 0x%h, expected 0x%h", addr, rdata, expect_data));
    end
    check(error == expect_error, $sformatf(
          "%s 0x%h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, error, expect_error
          ));
  endfunction

  task automatic access (bit write, logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    longint unsigned setup_edge;
    int waits = 0;

    to_negedge();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom();
    setup_edge = cycle + 1;
    if (write && addr == A_CTRL) begin
      if (data[1]) init_expect.push_back(setup_edge);
      if (data[2]) flush_expect.push_back(setup_edge);
    end
    @(negedge clk);
    penable = 1'b1;
    #0.5;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) $fatal(1, "no PREADY for address 0x%h", addr);
      @(negedge clk);
      #0.5;
    end
    rdata = prdata;
    error = pslverr;
    if (write && addr == A_CTRL && data[3]) begin
      clear_edge = cycle + 1;
      hold_valid = 1'b0;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    released_at = $realtime;
    check_access(write, addr, data, rdata, error, setup_edge, waits);
  endtask

  function automatic void model_after_reset();
    model_reset_registers();
    hold_valid = 1'b0;
    init_expect.delete();
    flush_expect.delete();
    check(cfg == model_cfg(), "o_cfg not at reset values in reset");
  endfunction

  // Reset between transfers; the next access starts in the first cycle after it
  task automatic apply_reset(int unsigned length);
    to_negedge();
    rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      check(!pready && !init_start && !flush_start, "outputs active in reset");
    end
    model_after_reset();
    rst_n = 1'b1;
    released_at = $realtime;
  endtask

  // A transfer whose setup or access phase meets a reset of the given length
  task automatic reset_in_access(bit write, logic [15:0] addr, logic [31:0] data, bit in_access,
                                 int unsigned length);
    int unsigned start = in_access ? 1 : 0;
    int unsigned waits = 0;
    logic [31:0] expect_data;
    bit expect_error;

    to_negedge();
    for (int unsigned step = 0; step < start + length; step++) begin
      psel = 1'b1;
      penable = (step != 0);
      pwrite = write;
      paddr = addr;
      pwdata = data;
      rst_n = !(step >= start);
      if (step > start) begin
        check(!pready && !init_start && !flush_start, "outputs active in reset");
      end
      @(negedge clk);
    end
    check(!pready, "PREADY in the last reset cycle");
    model_after_reset();
    rst_n   = 1'b1;
    penable = 1'b1;
    #0.5;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) $fatal(1, "no PREADY after reset");
      @(negedge clk);
      #0.5;
    end
    check(waits == 1, $sformatf("%0d wait states after reset", waits));
    if (write) begin
      expect_error = model_write(addr, data);
      check(pslverr == expect_error, "PSLVERR of a write held over reset");
    end else begin
      expect_error = !is_mapped(addr);
      expect_data  = '0;
      if (is_counter(addr)) begin
        if (!addr[2]) begin
          hold_valid   = 1'b1;
          hold_counter = (32'(addr) - 32'(A_COUNTERS)) / 8;
          hold_value   = '0;
        end
      end else if (!expect_error) begin
        expect_data = model_read(addr);
      end
      check(pslverr == expect_error && prdata == expect_data, $sformatf(
            "read of 0x%h held over reset: 0x%h", addr, prdata));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    released_at = $realtime;
    check(cfg == model_cfg(), "o_cfg after a transfer held over reset");
  endtask

  // Sequencer
  task automatic run_ops();
    while (ops.size() != 0) begin
      op_t op = ops.pop_front();
      case (op.kind)
        OP_READ, OP_WRITE: access (op.kind == OP_WRITE, op.addr, op.data);
        OP_WAIT: begin
          to_negedge();
          repeat (op.count) @(negedge clk);
          released_at = $realtime;
        end
        OP_INC_MODE: inc_mode = inc_mode_e'(op.data);
        OP_INC_COUNTER, OP_INC_SOURCE: begin
          to_negedge();
          foreach (inc_once[source]) begin
            if (op.kind == OP_INC_COUNTER) begin
              inc_once[source] = '0;
              inc_once[source][op.count] = 1'b1;
            end else begin
              inc_once[source] = (source == op.count) ? '1 : '0;
              inc_once[source][op.count%NUM_COUNTERS] = 1'b0;
            end
          end
          inc_once_valid = 1'b1;
          released_at = $realtime;
        end
        OP_PRELOAD: begin
          // Backdoor load of one counter while no increment is in flight
          to_negedge();
          dut.u_counters.low_r[op.count] = op.value[31:0];
          dut.u_counters.high_r[op.count] = op.value[63:32];
          counts[op.count] = op.value;
          released_at = $realtime;
        end
        OP_STATUS: begin
          to_negedge();
          {tab_bad_full, init_busy, init_done, flush_busy} = op.data[3:0];
          ho_occupancy = op.value[16:0];
          free_blocks = op.value[32+:BLOCK_W];
          ift_used = op.value[52+:IFT_W+1];
          ooo_held_entries = op.data[12:4];
          ooo_held_cells = op.data[23:13];
          released_at = $realtime;
        end
        OP_RESET: apply_reset(op.count);
        OP_RESET_ACCESS: reset_in_access(op.write, op.addr, op.data, op.flag, op.count);
        OP_CHECK_CFG: check(cfg == model_cfg(), "o_cfg differs from the model");
        OP_CHECK_PULSES:
        check(init_expect.size() == 0 && flush_expect.size() == 0, "control pulses missing");
        OP_UNITS: begin
          to_negedge();
          units_on = op.data[0];
          released_at = $realtime;
        end
        default: $fatal(1, "unknown step");
      endcase
    end
  endtask

  // Header agrees with the map and with cnt_e
  function automatic void test_header();
    cnt_e counter = counter.first();
    foreach (regs[i]) begin
      check(mly_header_register(regs[i].name) == int'(regs[i].addr), $sformatf(
            "header address of %s", regs[i].name));
    end
    check(mly_header_counter_count() == NUM_COUNTERS, "header counter count");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      check(mly_header_counter(counter.name()) == int'(counter), $sformatf(
            "header index of %s", counter.name()));
      counter = counter.next();
    end
    check(mly_header_helper_ok() == 1, "header counter helper");
  endfunction

  function automatic void test_registers();
    logic [15:0] unmapped[$] = '{
        16'h001,
        16'h002,
        16'h003,
        16'h00A,
        16'h06C,
        16'h07C,
        16'h0A0,
        16'h0BC,
        16'h0D0,
        16'h0FC,
        16'h100,
        16'h3FC,
        16'h401,
        16'h406,
        A_COUNTERS + 16'(8 * NUM_COUNTERS),
        A_COUNTERS + 16'(8 * NUM_COUNTERS) + 16'h4,
        16'h5FC,
        16'h600,
        16'h800,
        16'hFFFC
    };

    // Reset values
    push_check_all();

    // Read and write
    for (int round = 0; round < 8; round++) begin
      foreach (regs[i]) begin
        if (regs[i].kind == RK_RW) begin
          push_write(regs[i].addr, (round == 0) ? '1 : (round == 1) ? '0 : $urandom());
          push_read(regs[i].addr);
        end
      end
      push_check_all();
    end

    // Status inputs
    for (int round = 0; round < 16; round++) begin
      push(OP_STATUS, '0, $urandom(), {$urandom(), $urandom()});
      push_read(16'h00C);
      push_read(16'h0C0);
      push_read(16'h0C4);
      push_read(16'h0C8);
      push_read(16'h0CC);
    end

    // Read-only registers and counters
    foreach (regs[i]) begin
      if (regs[i].kind inside {RK_CONST, RK_STATUS, RK_OCCUPANCY, RK_FREE, RK_IFT_USED, RK_OOO_HELD}) begin
        push_write(regs[i].addr, $urandom());
        push_read(regs[i].addr);
      end
    end
    for (int c = 0; c < NUM_COUNTERS; c += 7) begin
      push_write(counter_addr(c, 1'b0), $urandom());
      push_write(counter_addr(c, 1'b1), $urandom());
    end

    // Unmapped addresses
    for (int round = 0; round < 200; round++) begin
      logic [15:0] addr = 16'($urandom());
      if (!is_mapped(addr)) unmapped.push_back(addr);
    end
    foreach (unmapped[i]) begin
      check(!is_mapped(unmapped[i]), $sformatf("0x%h listed as unmapped", unmapped[i]));
      push_read(unmapped[i]);
      push_write(unmapped[i], $urandom());
    end
    push_check_all();

    // Sizes while disabled
    for (int value = 0; value < 40; value++) begin
      push_write(A_TABLE_LOG2, value);
      push_read(A_TABLE_LOG2);
      push_write(A_QUEUE_COUNT, value);
      push_read(A_QUEUE_COUNT);
    end
    push_write(A_TABLE_LOG2, 32'h0000_0110);
    push_write(A_QUEUE_COUNT, 32'h8000_0004);
    push_write(A_TABLE_LOG2, 32'd12);
    push_write(A_QUEUE_COUNT, 32'd8);

    // Sizes while enabled
    push_write(A_CTRL, 32'h1);
    push_read(16'h00C);
    for (int value = 0; value < 24; value++) begin
      push_write(A_TABLE_LOG2, value);
      push_write(A_QUEUE_COUNT, value);
    end
    foreach (regs[i]) begin
      if (regs[i].kind == RK_RW) push_write(regs[i].addr, $urandom());
    end
    push_check_all();
    push_write(A_CTRL, 32'h0);
    push_write(A_TABLE_LOG2, 32'd22);
    push_write(A_QUEUE_COUNT, 32'd1);
    push_check_all();

    // Control pulses
    for (int round = 0; round < 32; round++) begin
      push_write(A_CTRL, $urandom() & 32'h7);
      push_read(A_CTRL);
      if ($urandom_range(0, 1) == 1) push_wait($urandom_range(1, 3));
    end
    push_write(A_CTRL, 32'h0);
    push_wait(4);
    push(OP_CHECK_PULSES);
  endfunction

  function automatic void test_counters();
    int unsigned preloaded[$];
    longint unsigned budget = 0;

    // Clear and quiet reads
    push_mode(INC_QUIET);
    push_write(A_CTRL, 32'h8);
    push_wait(6);
    for (int c = 0; c < NUM_COUNTERS; c++) push_pair(c);

    // Every source alone
    for (int source = 0; source < NUM_CNT_SRC; source++) begin
      push(OP_INC_SOURCE, '0, '0, '0, source);
      push_pair(source % NUM_COUNTERS);
      push_pair((source + 3) % NUM_COUNTERS);
      push_wait(6);
    end
    for (int c = 0; c < NUM_COUNTERS; c++) push_pair(c);

    // Random increments on every source, with reads at random times
    push_mode(INC_RANDOM);
    while (budget < 64'(random_cycles)) begin
      int unsigned counter = $urandom_range(0, NUM_COUNTERS - 1);
      int unsigned delay = $urandom_range(1, 8);
      int unsigned choice = $urandom_range(0, 19);
      case (choice)
        0: begin
          push_read(counter_addr(counter, 1'b1));
          budget += 2;
        end
        1: begin
          push_wait(delay);
          budget += 64'(delay);
        end
        2: begin
          push_read(counter_addr($urandom_range(0, NUM_COUNTERS - 1), 1'b1));
          budget += 2;
        end
        3: begin
          push_read(counter_addr(counter, 1'b0));
          push_read(16'h000);
          push_read(counter_addr(counter, 1'b1));
          budget += 6;
        end
        4: begin
          if ($urandom_range(0, 49) == 0) push_write(A_CTRL, 32'h8);
          budget += 2;
        end
        5: push_mode(($urandom_range(0, 3) == 0) ? INC_FULL : INC_RANDOM);
        default: begin
          push_pair(counter);
          budget += 4;
        end
      endcase
    end

    // Carry into the high word, read at every distance from the carry, with and without other
    // accesses between the two words
    for (int trial = 0; trial < 24; trial++) begin
      int unsigned delay = trial % 8;
      int unsigned counter = (7 * trial + 2) % NUM_COUNTERS;
      push_mode(INC_QUIET);
      push_wait(6);
      push(OP_PRELOAD, '0, '0, (delay == 7) ? '1 - 64'd7 : {32'(trial * 1000 + 5), 32'hFFFF_FFF8},
           counter);
      push_wait(5);
      push(OP_INC_COUNTER, '0, '0, '0, counter);
      push_wait(delay);
      push_split_pair(counter, trial / 8);
      push_wait(6);
      push_pair(counter);
    end

    // Latched high word dropped by a clear and by a reset
    for (int trial = 0; trial < 2; trial++) begin
      push_mode(INC_QUIET);
      push_wait(6);
      push(OP_PRELOAD, '0, '0, {32'h0000_1234, 32'h10}, 5);
      push_wait(5);
      push_read(counter_addr(5, 1'b0));
      if (trial == 0) push_write(A_CTRL, 32'h8);
      else push(OP_RESET, '0, '0, '0, 2);
      push_wait(6);
      push_read(counter_addr(5, 1'b1));
      push(OP_PRELOAD, '0, '0, {32'h0000_ABCD, 32'h20}, 0);
      push(OP_PRELOAD, '0, '0, {32'h0000_5678, 32'h30}, 5);
      push_wait(5);
      push_read(counter_addr(0, 1'b1));
      push_read(counter_addr(5, 1'b1));
      push_pair(0);
      push_pair(5);
    end

    // Carries under random traffic
    push_mode(INC_QUIET);
    push_wait(6);
    for (int i = 0; i < 12; i++) begin
      int unsigned counter = (11 * i + 1) % NUM_COUNTERS;
      push(OP_PRELOAD, '0, '0, {$urandom(), 32'hFFFF_FFFF - 32'($urandom_range(0, 600))}, counter);
      preloaded.push_back(counter);
    end
    push_wait(5);
    push_mode(INC_FULL);
    for (int round = 0; round < 400; round++) begin
      if (round == 150) push_mode(INC_RANDOM);
      push_split_pair(preloaded[$urandom_range(0, preloaded.size()-1)], $urandom_range(0, 2));
    end

    // Final values
    push_mode(INC_QUIET);
    push_wait(6);
    for (int c = 0; c < NUM_COUNTERS; c++) push_pair(c);
  endfunction

  // STATUS read in the cycle after each start, with the flags driven from the start pulses
  function automatic void test_starts();
    push(OP_UNITS, '0, 32'h1);
    push_wait(4);
    push_write(A_CTRL, 32'h2);
    push_read(A_STATUS);
    push_wait(UNIT_BUSY_CYCLES + 4);
    push_read(A_STATUS);
    push_write(A_CTRL, 32'h0);
    push_write(A_CTRL, 32'h2);
    push_read(A_STATUS);
    push_wait(UNIT_BUSY_CYCLES + 4);
    push_write(A_CTRL, 32'h5);
    push_read(A_STATUS);
    push_wait(UNIT_BUSY_CYCLES + 4);
    push_read(A_STATUS);
    push_write(A_CTRL, 32'h0);
    for (int round = 0; round < 40; round++) begin
      push_write(A_CTRL, ($urandom() & 32'h7) | 32'h2);
      if (round % 3 == 0) push_write(A_CTRL, $urandom() & 32'h7);
      push_read(A_STATUS);
      if ($urandom_range(0, 3) == 0) push_read(A_STATUS);
      push_wait(UNIT_BUSY_CYCLES + $urandom_range(0, 4));
      push_read(A_STATUS);
    end
    push_write(A_CTRL, 32'h0);
    push(OP_UNITS, '0, 32'h0);
  endfunction

  function automatic void test_reset();
    // Reset alone and in mid-traffic
    push_mode(INC_RANDOM);
    push_write(16'h018, 32'h55);
    push_write(A_TABLE_LOG2, 32'd9);
    push_write(A_CTRL, 32'h1);
    push_wait(20);
    push(OP_RESET, '0, '0, '0, 3);
    push_check_all();
    for (int c = 0; c < NUM_COUNTERS; c += 5) push_pair(c);

    // Access in the first cycle after reset
    for (int round = 0; round < 6; round++) begin
      push_write(16'h01C, $urandom());
      push_write(A_CTRL, 32'h1);
      push(OP_RESET, '0, '0, '0, round + 1);
      case (round % 3)
        0: push_write(A_QUEUE_COUNT, 32'd5);
        1: push_pair(round);
        default: push_read(16'h000);
      endcase
      push_check_all();
    end

    // Reset during setup and access phases
    for (int round = 0; round < 24; round++) begin
      logic [15:0] addr;
      case (round % 6)
        0, 1: addr = 16'h01C;
        2, 3: addr = A_TABLE_LOG2;
        4: addr = counter_addr(round, 1'b0);
        default: addr = 16'h0D0;
      endcase
      push_write(16'h01C, $urandom());
      push_write(A_CTRL, 32'h1);
      push(OP_RESET_ACCESS, addr, (addr == A_TABLE_LOG2) ? 32'd7 : $urandom(), '0,
           1 + (round / 4) % 3, round[1], round[0]);
      push_check_all();
      push_pair(round % NUM_COUNTERS);
    end

    // Counters resume after reset
    push_mode(INC_QUIET);
    push_wait(6);
    for (int c = 0; c < NUM_COUNTERS; c++) push_pair(c);
  endfunction

  // Cycle watchdog
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", random_cycles));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    foreach (inc[source]) inc[source] = '0;
    build_map();
    model_reset_registers();

    case (test_name)
      "all": begin
        test_header();
        test_registers();
        test_counters();
        test_reset();
      end
      "registers": begin
        test_header();
        test_registers();
      end
      "counters": test_counters();
      "reset": test_reset();
      "starts": test_starts();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    push_wait(4);
    push(OP_CHECK_PULSES);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    released_at = $realtime;
    run_ops();

    if (test_name == "starts") begin
      $display("STATUS reads with a busy flag: %0d", busy_reads);
      check(busy_reads >= 40, "too few STATUS reads found a start busy");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED (%s, seed %0d, %0d cycles)", test_name, seed, cycle);
    $finish;
  end

endmodule
