// Beat assembly of mly_out. A holding register keeps the current read beat of a record, and each
// output beat is that beat joined with the next one read, shifted by the record's byte offset in
// the following stage. The last beat of a record and the first read of the next one share a
// cycle, so back-to-back records stream at one beat per cycle. Frames are freed here, once the
// last beat of their record has been formed.
module mly_out_align
  import mly_pkg::*;
  import mly_out_pkg::*;
#(
    parameter int unsigned OUT_DEPTH  = 4,
    parameter int unsigned FREE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Records with their reads issued
    input  logic  i_rec_valid,
    output logic  o_rec_pop,
    input  orec_t i_rec,

    // Read beats
    input  logic              i_ps_valid,
    input  logic [DATA_W-1:0] i_ps_data,
    output logic              o_ps_pop,
    input  logic              i_sb_valid,
    input  logic [DATA_W-1:0] i_sb_data,
    output logic              o_sb_pop,
    input  logic              i_sb_done_valid,
    input  logic              i_sb_done_err,
    output logic              o_sb_done_pop,

    // Credit of a failed segment record's unsent beats
    output logic                  o_refund_valid,
    output logic [   QUEUE_W-1:0] o_refund_queue,
    output logic [BEAT_CNT_W-1:0] o_refund_beats,

    // Output stream
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic     [ DATA_W-1:0] o_tdata,
    output logic     [ KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast,
    output out_hdr_t               o_tuser,
    output logic     [QUEUE_W-1:0] o_tdest,

    // Frame release
    output logic                       o_ps_free_valid,
    input  logic                       i_ps_free_ready,
    output ps_free_t                   o_ps_free,
    output logic                       o_free_done,
    output logic     [    QUEUE_W-1:0] o_free_queue,
    output logic     [REC_CELLS_W-1:0] o_free_cells
);

  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [KEEP_W-1:0] keep;
    logic last;
    out_hdr_t hdr;
    logic [QUEUE_W-1:0] dest;
  } beat_side_t;

  // Holding register and current record
  logic h_valid_r;
  logic [DATA_W-1:0] h_data_r;
  logic [BEAT_CNT_W-1:0] h_index_r;
  orec_t c_r;

  logic space;
  logic free_room;
  logic cur_store;
  logic head_store;
  logic cur_beat_valid;
  logic [DATA_W-1:0] cur_beat;
  logic head_beat_valid;
  logic [DATA_W-1:0] head_beat;
  logic need_next;
  logic last_out;
  logic cur_frees;
  logic head_frees;
  logic head_segment;
  logic head_free;
  logic head_done;
  logic head_failed;
  logic drop_start;
  logic drop_pop;
  logic [BEAT_CNT_W-1:0] drop_r;
  logic refund_valid_r;
  logic [QUEUE_W-1:0] refund_queue_r;
  logic [BEAT_CNT_W-1:0] refund_beats_r;

  logic emit;
  logic [DATA_W-1:0] emit_cur;
  logic [DATA_W-1:0] emit_next;
  logic [KEEP_CNT_W-1:0] emit_bytes;
  orec_t emit_rec;
  logic emit_last;
  logic pop_cur;
  logic pop_head;
  logic load_head;
  logic finish;
  orec_t finish_rec;
  logic h_valid_nxt;

  // Shift stage
  logic p_valid_r;
  logic [DATA_W-1:0] p_cur_r;
  logic [DATA_W-1:0] p_next_r;
  logic [SHIFT_W-1:0] p_shift_r;
  logic [KEEP_CNT_W-1:0] p_bytes_r;
  logic p_last_r;
  out_hdr_t p_hdr_r;
  logic [QUEUE_W-1:0] p_dest_r;
  logic [2*DATA_W-1:0] joined;
  logic [KEEP_W-1:0] p_keep;
  logic [DATA_W-1:0] p_data;
  beat_side_t p_side;
  beat_side_t out_side;
  logic [OCC_W-1:0] occ_r;
  logic out_pop;
  logic free_ready;
  ofree_t free_entry;
  ofree_t free_head;

  assign space = 32'(occ_r) < OUT_DEPTH;
  assign cur_store = c_r.entry.src == OSRC_STORE;
  assign head_store = i_rec.entry.src == OSRC_STORE;
  assign cur_beat_valid = cur_store ? i_ps_valid : i_sb_valid;
  assign cur_beat = cur_store ? i_ps_data : i_sb_data;
  assign head_beat_valid = head_store ? i_ps_valid : i_sb_valid;
  assign head_beat = head_store ? i_ps_data : i_sb_data;
  assign need_next = 32'(h_index_r) + 1 < 32'(c_r.entry.read_beats);
  assign last_out = 32'(h_index_r) + 1 == 32'(c_r.entry.out_beats);

  // Segment records start only once their whole read is in, and a failed read is dropped
  assign cur_frees = c_r.entry.free_frame && c_r.entry.src != OSRC_SEGMENT &&
      c_r.entry.src != OSRC_FREE;
  assign head_frees = i_rec.entry.free_frame && i_rec.entry.src != OSRC_SEGMENT &&
      i_rec.entry.src != OSRC_FREE;
  assign head_free = i_rec.entry.src == OSRC_FREE;
  assign head_segment = (i_rec.entry.src == OSRC_SEGMENT || head_free) &&
      i_rec.entry.read_beats != '0;
  assign head_done = i_sb_done_valid && drop_r == '0;
  assign head_failed = head_segment && i_sb_done_err;
  assign drop_pop = drop_r != '0 && i_sb_valid && !o_ps_pop;

  // Beat selection
  always_comb begin
    emit = 1'b0;
    emit_cur = h_data_r;
    emit_next = '0;
    emit_rec = c_r;
    emit_last = last_out;
    emit_bytes = last_out ? c_r.entry.last_bytes : KEEP_CNT_W'(BEAT_BYTES);
    pop_cur = 1'b0;
    pop_head = 1'b0;
    load_head = 1'b0;
    drop_start = 1'b0;
    finish = 1'b0;
    finish_rec = c_r;
    h_valid_nxt = h_valid_r;

    if (h_valid_r) begin
      if (need_next) begin
        if (space && cur_beat_valid && (!last_out || !cur_frees || free_room)) begin
          emit = 1'b1;
          emit_next = cur_beat;
          pop_cur = 1'b1;
          finish = last_out;
          h_valid_nxt = !last_out;
        end
      end else if (space && (!cur_frees || free_room)) begin
        // Last beat of this record, with the first read of the next one in the same cycle
        emit = 1'b1;
        finish = 1'b1;
        h_valid_nxt = 1'b0;
        if (i_rec_valid && i_rec.entry.read_beats != '0 && head_beat_valid && !head_free &&
            (!head_segment || (head_done && !i_sb_done_err))) begin
          pop_head = 1'b1;
          load_head = 1'b1;
          h_valid_nxt = 1'b1;
        end
      end
    end else if (i_rec_valid) begin
      emit_rec   = i_rec;
      emit_last  = 1'b1;
      emit_bytes = i_rec.entry.last_bytes;
      finish_rec = i_rec;
      if (i_rec.entry.read_beats == '0) begin
        if (space && (!head_frees || free_room)) begin
          emit = 1'b1;
          emit_cur = '0;
          pop_head = 1'b1;
          finish = 1'b1;
        end
      end else if (head_segment && !head_done) begin
        // Wait for the rest of the read
      end else if (head_free) begin
        // A free-only entry sends nothing, and its line is dropped with or without an error
        pop_head   = 1'b1;
        drop_start = 1'b1;
      end else if (head_failed) begin
        if (space) begin
          emit = 1'b1;
          emit_cur = '0;
          emit_bytes = '0;
          emit_rec.entry.hdr.rtype = REC_GAP;
          pop_head = 1'b1;
          drop_start = 1'b1;
          finish = 1'b1;
        end
      end else if (head_beat_valid) begin
        if (i_rec.entry.read_beats != BEAT_CNT_W'(1)) begin
          pop_head = 1'b1;
          load_head = 1'b1;
          h_valid_nxt = 1'b1;
        end else if (space && (!head_frees || free_room)) begin
          emit = 1'b1;
          emit_cur = head_beat;
          pop_head = 1'b1;
          finish = 1'b1;
        end
      end
    end
  end

  assign o_rec_pop = pop_head;
  assign o_ps_pop = (pop_cur && cur_store) || (pop_head && head_store && i_rec.entry.read_beats != '0);
  assign o_sb_pop = (pop_cur && !cur_store) ||
      (pop_head && !head_store && i_rec.entry.read_beats != '0 && !drop_start) || drop_pop;
  assign o_sb_done_pop = pop_head && head_segment;

  // Dropped beats and their credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
      refund_valid_r <= 1'b0;
    end else begin
      if (drop_start) begin
        drop_r <= i_rec.entry.read_beats;
      end else if (drop_pop) begin
        drop_r <= drop_r - 1'b1;
      end
      refund_valid_r <= drop_start && !head_free && i_rec.entry.out_beats != BEAT_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_start) begin
      refund_queue_r <= i_rec.dest;
      refund_beats_r <= i_rec.entry.out_beats - 1'b1;
    end
  end

  assign o_refund_valid = refund_valid_r;
  assign o_refund_queue = refund_queue_r;
  assign o_refund_beats = refund_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_valid_r <= 1'b0;
      h_index_r <= '0;
    end else begin
      h_valid_r <= h_valid_nxt;
      if (load_head) begin
        h_index_r <= '0;
      end else if (pop_cur) begin
        h_index_r <= h_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_head) begin
      h_data_r <= head_beat;
      c_r <= i_rec;
    end else if (pop_cur) begin
      h_data_r <= cur_beat;
    end
  end

  // Join and shift
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else begin
      p_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      p_cur_r   <= emit_cur;
      p_next_r  <= emit_next;
      p_shift_r <= emit_rec.entry.shift;
      p_bytes_r <= emit_bytes;
      p_last_r  <= emit_last;
      p_hdr_r   <= emit_rec.entry.hdr;
      p_dest_r  <= emit_rec.dest;
    end
  end

  assign joined = {p_next_r, p_cur_r} >> {p_shift_r, 3'b000};

  // Bytes past the record are sent as zero
  always_comb begin
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      p_keep[byte_index] = byte_index < 32'(p_bytes_r);
      p_data[byte_index*8+:8] = p_keep[byte_index] ? joined[byte_index*8+:8] : 8'h00;
    end
  end

  assign p_side.keep = p_keep;
  assign p_side.last = p_last_r;
  assign p_side.hdr  = p_hdr_r;
  assign p_side.dest = p_dest_r;

  // Output FIFO, with room counted up to the shift stage
  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy not needed here
  mly_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p_valid_r),
      .o_ready(),
      .i_data (p_data),
      .o_valid(o_tvalid),
      .i_ready(i_tready),
      .o_data (o_tdata),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */

  // Occupancy not needed here

  mly_fifo #(
      .WIDTH($bits(beat_side_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p_valid_r),
      .o_ready(),
      .i_data (p_side),
      .o_valid(),
      .i_ready(i_tready),
      .o_data (out_side),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_tkeep = out_side.keep;
  assign o_tlast = out_side.last;
  assign o_tuser = out_side.hdr;
  assign o_tdest = out_side.dest;
  assign out_pop = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_r + OCC_W'(emit) - OCC_W'(out_pop);
    end
  end

  // Frame release
  assign free_entry.store_cell = finish_rec.entry.store_cell;
  assign free_entry.dest = finish_rec.dest;
  assign free_entry.cells = finish_rec.entry.cells;
  assign free_room = free_ready;

  /* verilator lint_off PINCONNECTEMPTY */

  // Occupancy not needed here

  mly_fifo #(
      .WIDTH($bits(ofree_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(finish && finish_rec.entry.free_frame && finish_rec.entry.src != OSRC_SEGMENT),
      .o_ready(free_ready),
      .i_data (free_entry),
      .o_valid(o_ps_free_valid),
      .i_ready(i_ps_free_ready),
      .o_data (free_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_ps_free = free_head.store_cell;
  assign o_free_done = o_ps_free_valid && i_ps_free_ready;
  assign o_free_queue = free_head.dest;
  assign o_free_cells = free_head.cells;

`ifndef SYNTHESIS
  a_occ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occ_r) <= OUT_DEPTH);
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ps_pop && o_sb_pop));
  a_pop_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ps_pop |-> i_ps_valid) and (o_sb_pop |-> i_sb_valid));
  a_hold_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    h_valid_r |-> h_index_r < c_r.entry.out_beats && h_index_r < c_r.entry.read_beats);
  a_keep_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !o_tlast |-> o_tkeep == '1);
  a_free_once_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && finish_rec.entry.free_frame && finish_rec.entry.src != OSRC_SEGMENT |-> free_ready);
  a_drop_no_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_r != '0 |-> !(h_valid_r && !cur_store) && !(pop_head && head_segment));
  a_segment_read_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_head && head_segment |-> i_sb_done_valid);
`endif

endmodule
