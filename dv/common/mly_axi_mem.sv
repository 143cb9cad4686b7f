// AXI4 memory model for one 512-bit manager port
module mly_axi_mem
  import mly_pkg::*;
#(
    parameter int unsigned LAT_MIN = 144,
    parameter int unsigned LAT_MAX = 144,
    parameter longint unsigned SEED = 64'h1234_5678
) (
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_aw_valid,
    output logic   o_aw_ready,
    input  axi_a_t i_aw,
    input  logic   i_w_valid,
    output logic   o_w_ready,
    input  axi_w_t i_w,
    output logic   o_b_valid,
    input  logic   i_b_ready,
    output axi_b_t o_b,
    input  logic   i_ar_valid,
    output logic   o_ar_ready,
    input  axi_a_t i_ar,
    output logic   o_r_valid,
    input  logic   i_r_ready,
    output axi_r_t o_r
);

  localparam int unsigned MAX_BEATS = 4;

  typedef longint unsigned addr_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [63:0] addr;
    logic [7:0] len;
    logic [63:0] due;
    logic [63:0] seq;
    logic err;
    logic [MAX_BEATS-1:0][KEEP_W-1:0] strb;
    logic [MAX_BEATS-1:0][DATA_W-1:0] data;
  } burst_t;

  // Storage by 64-byte line and error sets, open to the testbench
  logic [DATA_W-1:0] mem[addr_t];
  bit rd_err_at[addr_t];
  bit wr_err_at[addr_t];
  int unsigned rd_err_permille = 0;
  int unsigned wr_err_permille = 0;
  int unsigned lat_min = LAT_MIN;
  int unsigned lat_max = LAT_MAX;
  int unsigned stall_percent = 0;
  int unsigned reorder = 1;

  // Statistics
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned rd_bursts = 0;
  longint unsigned wr_bursts = 0;
  int unsigned rd_open = 0;
  int unsigned rd_open_max = 0;
  longint unsigned wr_err_count = 0;

  // Read bursts answered with an error, leaving out those that touch a line whose last write failed,
  // because the block fails such reads itself and does not count them
  longint unsigned rd_err_count = 0;
  bit wr_failed_at[addr_t];

  burst_t rd_q[$];
  burst_t wr_q[$];
  axi_a_t aw_q[$];
  axi_w_t w_q[$];
  burst_t rd_cur;
  logic rd_cur_counted;
  logic rd_active;
  int unsigned rd_beat;
  logic [63:0] cycle;
  logic [63:0] seq;
  logic [63:0] rng;

  function automatic logic [63:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned span);
    if (span <= 1) return 0;
    return int'(next_rand() % 64'(span));
  endfunction

  function automatic int unsigned latency();
    return lat_min + pick(lat_max - lat_min + 1);
  endfunction

  // Testbench access
  function automatic void set_latency(int unsigned lo, int unsigned hi);
    lat_min = lo;
    lat_max = hi;
  endfunction

  function automatic void seed(longint unsigned value);
    rng = (value == 0) ? 64'h9e37_79b9_7f4a_7c15 : value;
  endfunction

  function automatic void inject_rd_err(addr_t addr);
    rd_err_at[addr&~addr_t'(BEAT_BYTES-1)] = 1'b1;
  endfunction

  function automatic void inject_wr_err(addr_t addr);
    wr_err_at[addr&~addr_t'(BEAT_BYTES-1)] = 1'b1;
  endfunction

  function automatic void clear_errors();
    rd_err_at.delete();
    wr_err_at.delete();
    rd_err_permille = 0;
    wr_err_permille = 0;
  endfunction

  // No burst accepted and not yet answered
  function automatic bit idle();
    return rd_q.size() == 0 && !rd_active && !o_r_valid && wr_q.size() == 0 && aw_q.size() == 0 &&
        w_q.size() == 0 && !o_b_valid;
  endfunction

  // Beats are 64-byte aligned on every port
  function automatic logic [DATA_W-1:0] peek_beat(addr_t addr);
    addr_t line = addr / addr_t'(BEAT_BYTES);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void poke_beat(addr_t addr, logic [DATA_W-1:0] data);
    mem[addr/addr_t'(BEAT_BYTES)] = data;
  endfunction

  function automatic logic beat_rd_err(addr_t addr);
    if (rd_err_at.exists(addr)) return 1'b1;
    return (rd_err_permille != 0) && (pick(1000) < rd_err_permille);
  endfunction

  function automatic logic touches_failed_write(burst_t b);
    for (int i = 0; i <= int'(b.len); i++)
    if (wr_failed_at.exists(addr_t'(b.addr) + addr_t'(i * BEAT_BYTES))) return 1'b1;
    return 1'b0;
  endfunction

  // Oldest burst of each ID is eligible once due; one is chosen at random
  function automatic int choose(ref burst_t q[$]);
    int cand[$];
    bit seen[int];
    foreach (q[i]) begin
      if (!seen.exists(int'(q[i].id))) begin
        seen[int'(q[i].id)] = 1'b1;
        if (q[i].due <= cycle) begin
          cand.push_back(i);
        end
      end
    end
    if (cand.size() == 0) return -1;
    if (reorder == 0) return cand[0];
    return cand[pick(cand.size())];
  endfunction

  initial begin
    seed(SEED);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q.delete();
      wr_q.delete();
      aw_q.delete();
      w_q.delete();
      rd_active <= 1'b0;
      rd_beat = 0;
      rd_open = 0;
      o_ar_ready <= 1'b0;
      o_aw_ready <= 1'b0;
      o_w_ready  <= 1'b0;
      o_r_valid  <= 1'b0;
      o_b_valid  <= 1'b0;
      cycle = 0;
      seq   = 0;
    end else begin
      cycle = cycle + 1;

      // Read addresses
      if (i_ar_valid && o_ar_ready) begin
        burst_t b;
        b = '0;
        b.id = i_ar.id;
        b.addr = 64'(i_ar.addr);
        b.len = i_ar.len;
        b.due = cycle + 64'(latency()) - 1;
        b.seq = seq;
        seq = seq + 1;
        b.err = touches_failed_write(b);
        rd_q.push_back(b);
        rd_bursts++;
        rd_open++;
        if (rd_open > rd_open_max) rd_open_max = rd_open;
      end

      // Write addresses and data
      if (i_aw_valid && o_aw_ready) begin
        aw_q.push_back(i_aw);
      end
      if (i_w_valid && o_w_ready) begin
        w_q.push_back(i_w);
        wr_beats++;
      end
      if (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        burst_t b;
        b = '0;
        b.id = aw_q[0].id;
        b.addr = 64'(aw_q[0].addr);
        b.len = aw_q[0].len;
        b.due = cycle + 64'(latency()) - 1;
        b.seq = seq;
        seq = seq + 1;
        for (int i = 0; i <= int'(aw_q[0].len); i++) begin
          axi_w_t beat;
          beat = w_q.pop_front();
          if (i < MAX_BEATS) begin
            b.data[i] = beat.data;
            b.strb[i] = beat.strb;
          end
          if (wr_err_at.exists(addr_t'(b.addr) + addr_t'(i * BEAT_BYTES))) b.err = 1'b1;
          if (beat.last != (i == int'(aw_q[0].len))) begin
            $error("mly_axi_mem: WLAST does not match AWLEN");
          end
        end
        if (wr_err_permille != 0 && pick(1000) < wr_err_permille) b.err = 1'b1;
        void'(aw_q.pop_front());
        wr_q.push_back(b);
        wr_bursts++;
      end

      // Read data, one burst at a time
      if (o_r_valid && i_r_ready) begin
        rd_beats++;
        rd_beat++;
        if (rd_beat > int'(rd_cur.len)) begin
          rd_active <= 1'b0;
          o_r_valid <= 1'b0;
          rd_open--;
        end
      end
      if (!(o_r_valid && !i_r_ready)) begin
        logic active;
        active = rd_active && !(o_r_valid && i_r_ready && rd_beat > int'(rd_cur.len));
        if (!active) begin
          int k;
          k = choose(rd_q);
          if (k >= 0) begin
            rd_cur = rd_q[k];
            rd_cur_counted = rd_cur.err;
            rd_q.delete(k);
            rd_beat = 0;
            active  = 1'b1;
            rd_active <= 1'b1;
          end
        end
        if (active && pick(100) >= stall_percent) begin
          addr_t addr;
          addr = addr_t'(rd_cur.addr) + addr_t'(rd_beat * BEAT_BYTES);
          o_r_valid <= 1'b1;
          o_r.id <= rd_cur.id;
          o_r.data <= peek_beat(addr);
          if (beat_rd_err(addr)) begin
            o_r.resp <= AXI_SLVERR;
            if (!rd_cur_counted) rd_err_count++;
            rd_cur_counted = 1'b1;
          end else begin
            o_r.resp <= AXI_OKAY;
          end
          o_r.last <= (rd_beat == int'(rd_cur.len));
        end else begin
          o_r_valid <= 1'b0;
        end
      end

      // Write responses; the data lands when its response is chosen
      if (o_b_valid && i_b_ready) begin
        o_b_valid <= 1'b0;
      end
      if (!(o_b_valid && !i_b_ready)) begin
        int k;
        k = choose(wr_q);
        if (k >= 0 && pick(100) >= stall_percent) begin
          burst_t b;
          b = wr_q[k];
          wr_q.delete(k);
          if (!b.err) begin
            for (int i = 0; i <= int'(b.len) && i < MAX_BEATS; i++) begin
              addr_t addr;
              logic [DATA_W-1:0] data;
              addr = addr_t'(b.addr) + addr_t'(i * BEAT_BYTES);
              data = peek_beat(addr);
              for (int j = 0; j < BEAT_BYTES; j++)
              if (b.strb[i][j]) data[8*j+:8] = b.data[i][8*j+:8];
              poke_beat(addr, data);
            end
          end
          for (int i = 0; i <= int'(b.len); i++) begin
            addr_t addr;
            addr = addr_t'(b.addr) + addr_t'(i * BEAT_BYTES);
            if (b.err) wr_failed_at[addr] = 1'b1;
            else wr_failed_at.delete(addr);
          end
          if (b.err) wr_err_count++;
          o_b_valid <= 1'b1;
          o_b.id <= b.id;
          o_b.resp <= b.err ? AXI_SLVERR : AXI_OKAY;
        end
      end

      // Address and data stalls
      o_ar_ready <= (pick(100) >= stall_percent);
      o_aw_ready <= (pick(100) >= stall_percent);
      o_w_ready  <= (pick(100) >= stall_percent);
    end
  end

endmodule
