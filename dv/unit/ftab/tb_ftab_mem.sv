// Sparse memory of 64-byte beats for the full-size flow table runs, fixed latency and in order
module tb_ftab_mem
  import mly_pkg::*;
#(
    parameter int unsigned LATENCY = 144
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

  typedef struct {
    axi_a_t a;
    longint unsigned due;
  } burst_t;

  logic [DATA_W-1:0] mem[longint unsigned];
  longint unsigned rd_beats = 0;
  longint unsigned wr_beats = 0;
  longint unsigned cycle = 0;

  burst_t rd_q[$];
  burst_t b_q[$];
  axi_a_t aw_q[$];
  axi_w_t w_q[$];
  int rd_beat = 0;

  function automatic void poke_beat(longint unsigned addr, logic [DATA_W-1:0] data);
    mem[addr>>6] = data;
  endfunction

  function automatic logic [DATA_W-1:0] peek_beat(longint unsigned addr);
    return mem.exists(addr >> 6) ? mem[addr>>6] : '0;
  endfunction

  function automatic bit idle();
    return rd_q.size() == 0 && b_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 &&
        !o_r_valid && !o_b_valid;
  endfunction

  assign o_ar_ready = i_rst_n;
  assign o_aw_ready = i_rst_n;
  assign o_w_ready  = i_rst_n;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q.delete();
      b_q.delete();
      aw_q.delete();
      w_q.delete();
      rd_beat = 0;
      o_r_valid <= 1'b0;
      o_b_valid <= 1'b0;
    end else begin
      cycle++;

      // Requests
      if (i_ar_valid && o_ar_ready) rd_q.push_back('{i_ar, cycle + LATENCY - 1});
      if (i_aw_valid && o_aw_ready) aw_q.push_back(i_aw);

      // A whole burst lands under its strobes once its address and data are in
      if (i_w_valid && o_w_ready) begin
        w_q.push_back(i_w);
        wr_beats++;
      end
      if (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        for (int i = 0; i <= int'(aw_q[0].len); i++) begin
          longint unsigned addr;
          logic [DATA_W-1:0] data;
          axi_w_t beat;
          beat = w_q.pop_front();
          addr = longint'(aw_q[0].addr) + longint'(i) * BEAT_BYTES;
          data = peek_beat(addr);
          for (int j = 0; j < BEAT_BYTES; j++) begin
            if (beat.strb[j]) data[8*j+:8] = beat.data[8*j+:8];
          end
          poke_beat(addr, data);
        end
        b_q.push_back('{aw_q.pop_front(), cycle + LATENCY - 1});
      end

      // Read data, one beat per cycle in request order
      if (o_r_valid && i_r_ready) begin
        rd_beats++;
        rd_beat++;
        if (rd_beat > int'(rd_q[0].a.len)) begin
          void'(rd_q.pop_front());
          rd_beat = 0;
        end
      end
      if (!(o_r_valid && !i_r_ready)) begin
        if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
          o_r_valid <= 1'b1;
          o_r.id <= rd_q[0].a.id;
          o_r.data <= peek_beat(longint'(rd_q[0].a.addr) + longint'(rd_beat) * BEAT_BYTES);
          o_r.resp <= AXI_OKAY;
          o_r.last <= (rd_beat == int'(rd_q[0].a.len));
        end else begin
          o_r_valid <= 1'b0;
        end
      end

      // Write responses
      if (o_b_valid && i_b_ready) o_b_valid <= 1'b0;
      if (!(o_b_valid && !i_b_ready) && b_q.size() != 0 && b_q[0].due <= cycle) begin
        o_b_valid <= 1'b1;
        o_b.id <= b_q[0].a.id;
        o_b.resp <= AXI_OKAY;
        void'(b_q.pop_front());
      end
    end
  end

endmodule
