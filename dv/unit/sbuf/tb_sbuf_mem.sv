// Segment memory for the segment-buffer testbench. A write takes effect only when its answer is
// sent, and a read takes its data when its address is accepted, so a read that overtakes an
// unanswered write returns the old bytes. Answers of different IDs come back in random order and
// their beats interleave, while the writes of one ID are answered and applied in issue order.
module tb_sbuf_mem
  import mly_pkg::*;
(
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

  localparam int unsigned IDS = 8;

  typedef struct {
    int unsigned id;
    longint unsigned line;
    int unsigned beats;
    longint unsigned due;
    bit err;
    logic [DATA_W-1:0] data[4];
    logic [KEEP_W-1:0] strb[4];
    int unsigned got;
  } burst_t;

  logic [DATA_W-1:0] mem[longint unsigned];

  // Knobs
  int unsigned wr_lat_min = 20;
  int unsigned wr_lat_max = 120;
  int unsigned rd_lat_min = 2;
  int unsigned rd_lat_max = 30;
  int unsigned rd_err_permille = 0;
  int unsigned wr_err_permille = 0;
  // The next writes of block lines fail, whatever the rate
  int unsigned fail_writes = 0;
  int unsigned ready_percent = 80;
  bit err_all_reads = 0;

  // Statistics
  int unsigned stack_writes = 0;
  int unsigned stack_reads = 0;
  int unsigned ring_writes = 0;
  int unsigned ring_reads = 0;
  int unsigned rd_errs = 0;
  int unsigned wr_errs = 0;
  int unsigned early_reads = 0;
  // Writes of one line in memory at once on different IDs, which AXI would not keep in order
  int unsigned order_errors = 0;

  burst_t aw_q[$];
  burst_t w_open[$];
  axi_w_t w_beats[$];
  burst_t b_q[IDS][$];
  burst_t r_q[IDS][$];
  longint unsigned cycle = 0;
  int unsigned b_id = 0;

  function automatic int unsigned between(int unsigned lo, int unsigned hi);
    return lo + $urandom % (hi - lo + 1);
  endfunction

  function automatic logic [DATA_W-1:0] peek(longint unsigned line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void poke(longint unsigned line, logic [DATA_W-1:0] data);
    mem[line] = data;
  endfunction

  function automatic bit idle();
    int unsigned open = 0;
    for (int id = 0; id < IDS; id++) open += r_q[id].size() + b_q[id].size();
    return aw_q.size() == 0 && w_open.size() == 0 && w_beats.size() == 0 && open == 0;
  endfunction

  function automatic bit overlaps(burst_t b, longint unsigned line, int unsigned beats);
    return b.line < line + beats && line < b.line + b.beats;
  endfunction

  // A pending write of the line, for counting reads that overtook one
  function automatic bit write_pending(longint unsigned line, int unsigned beats);
    for (int id = 0; id < IDS; id++) begin
      foreach (b_q[id][i]) if (overlaps(b_q[id][i], line, beats)) return 1;
    end
    foreach (w_open[i]) if (overlaps(w_open[i], line, beats)) return 1;
    return 0;
  endfunction

  // An unanswered write of the lines on another ID
  function automatic int other_id_pending(longint unsigned line, int unsigned beats,
                                          int unsigned id);
    for (int other = 0; other < IDS; other++) begin
      if (other != int'(id))
        foreach (b_q[other][i]) if (overlaps(b_q[other][i], line, beats)) return other;
    end
    foreach (w_open[i])
    if (w_open[i].id != id && overlaps(w_open[i], line, beats)) return int'(w_open[i].id);
    return -1;
  endfunction

  always_ff @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_q.delete();
      w_open.delete();
      w_beats.delete();
      for (int id = 0; id < IDS; id++) begin
        r_q[id].delete();
        b_q[id].delete();
      end
      o_aw_ready <= 1'b0;
      o_w_ready  <= 1'b0;
      o_ar_ready <= 1'b0;
      o_b_valid  <= 1'b0;
      o_r_valid  <= 1'b0;
    end else begin
      // Write addresses
      if (i_aw_valid && o_aw_ready) begin
        automatic burst_t b;
        automatic int other;
        b.id    = int'(i_aw.id) % IDS;
        b.line  = longint'(i_aw.addr) >> 6;
        b.beats = int'(i_aw.len) + 1;
        b.got   = 0;
        b.err   = ($urandom % 1000) < wr_err_permille;
        if (fail_writes != 0 && i_aw.addr < 34'h2_0000_0000) begin
          b.err = 1'b1;
          fail_writes--;
        end
        other = other_id_pending(b.line, b.beats, b.id);
        if (other >= 0) begin
          order_errors++;
          $display("mem: write of line 0x%0h on ID %0d while ID %0d has one unanswered", b.line,
                   b.id, other);
        end
        w_open.push_back(b);
        if (i_aw.addr >= 34'h3_0000_0000) stack_writes++;
        else if (i_aw.addr >= 34'h2_0000_0000) ring_writes++;
      end

      // Write data, in address order, possibly ahead of its address
      if (i_w_valid && o_w_ready) begin
        w_beats.push_back(i_w);
      end
      while (w_open.size() != 0 && w_beats.size() != 0) begin
        automatic axi_w_t beat = w_beats.pop_front();
        w_open[0].data[w_open[0].got] = beat.data;
        w_open[0].strb[w_open[0].got] = beat.strb;
        w_open[0].got++;
        assert (beat.last == (w_open[0].got == w_open[0].beats))
        else $error("mem: wlast wrong");
        if (w_open[0].got == w_open[0].beats) begin
          automatic burst_t b = w_open.pop_front();
          b.due = cycle + between(wr_lat_min, wr_lat_max);
          if (b_q[b.id].size() != 0 && b.due < b_q[b.id][$].due) b.due = b_q[b.id][$].due;
          b_q[b.id].push_back(b);
        end
      end

      // Write answers in issue order per ID; the bytes land now
      if (o_b_valid && i_b_ready) begin
        automatic burst_t b = b_q[b_id].pop_front();
        if (!b.err) begin
          for (int k = 0; k < b.beats; k++) begin
            automatic logic [DATA_W-1:0] line;
            line = peek(b.line + k);
            for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
              if (b.strb[k][byte_index]) line[8*byte_index+:8] = b.data[k][8*byte_index+:8];
            end
            poke(b.line + k, line);
          end
        end else begin
          wr_errs++;
        end
        o_b_valid <= 1'b0;
      end
      if (!o_b_valid || i_b_ready) begin
        automatic int unsigned ready_ids[$];
        for (int id = 0; id < IDS; id++) begin
          if (b_q[id].size() != 0 && b_q[id][0].due <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0) begin
          b_id = ready_ids[$urandom%ready_ids.size()];
          o_b_valid <= 1'b1;
          o_b.id <= AXI_ID_W'(b_id);
          o_b.resp <= b_q[b_id][0].err ? AXI_SLVERR : AXI_OKAY;
        end
      end

      // Read addresses take their data at once
      if (i_ar_valid && o_ar_ready) begin
        automatic burst_t b;
        automatic int unsigned id = int'(i_ar.id);
        b.line  = longint'(i_ar.addr) >> 6;
        b.beats = int'(i_ar.len) + 1;
        b.got   = 0;
        b.err   = err_all_reads || (($urandom % 1000) < rd_err_permille);
        for (int k = 0; k < b.beats; k++) b.data[k] = peek(b.line + k);
        b.due = cycle + between(rd_lat_min, rd_lat_max);
        if (r_q[id].size() != 0 && b.due < r_q[id][$].due) b.due = r_q[id][$].due;
        if (write_pending(b.line, b.beats)) early_reads++;
        r_q[id].push_back(b);
        if (i_ar.addr >= 34'h3_0000_0000) stack_reads++;
        else if (i_ar.addr >= 34'h2_0000_0000) ring_reads++;
      end

      // Read data: one beat per cycle from a random ID whose burst is due
      if (o_r_valid && i_r_ready) o_r_valid <= 1'b0;
      if (!o_r_valid || i_r_ready) begin
        automatic int unsigned ready_ids[$];
        for (int id = 0; id < IDS; id++) begin
          if (r_q[id].size() != 0 && r_q[id][0].due <= cycle) ready_ids.push_back(id);
        end
        if (ready_ids.size() != 0 && ($urandom % 100) < 90) begin
          automatic int unsigned id = ready_ids[$urandom%ready_ids.size()];
          o_r_valid <= 1'b1;
          o_r.id <= AXI_ID_W'(id);
          o_r.data <= r_q[id][0].data[r_q[id][0].got];
          o_r.resp <= r_q[id][0].err ? AXI_SLVERR : AXI_OKAY;
          o_r.last <= r_q[id][0].got + 1 == r_q[id][0].beats;
          r_q[id][0].got++;
          if (r_q[id][0].got == r_q[id][0].beats) begin
            if (r_q[id][0].err) rd_errs++;
            void'(r_q[id].pop_front());
          end
        end
      end

      o_aw_ready <= ($urandom % 100) < ready_percent;
      o_w_ready  <= ($urandom % 100) < ready_percent;
      o_ar_ready <= ($urandom % 100) < ready_percent;
    end
  end

endmodule
