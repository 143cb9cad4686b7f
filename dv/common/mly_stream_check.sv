// Exactly-once cover of every stream at the block's output and mly_reasm's return channel
//
// Per-stream state is looked up at the falling edge, while the ports are stable, and updated at
// the rising edge that takes the record, so the assertions compare sampled values only.
module mly_stream_check
  import mly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Output stream
    input logic o_out_tvalid,
    input logic i_out_tready,
    input logic o_out_tlast,
    input out_hdr_t o_out_tuser,

    // Event stream
    input logic o_evt_tvalid,
    input logic i_evt_tready,
    input logic [HOST_W-1:0] o_evt_tdata,
    input logic o_evt_tlast,

    // mly_reasm's return channel
    input logic  [NUM_ENGINES-1:0] o_rret_valid,
    input logic  [NUM_ENGINES-1:0] i_rret_ready,
    input rret_t [NUM_ENGINES-1:0] o_rret
);

  typedef struct {
    longint unsigned next;
    bit closed;
    bit ended;
  } stream_t;

  // Streams by flow ID and direction
  stream_t out_streams[longint unsigned];
  longint unsigned reasm_end[longint unsigned];

  function automatic longint unsigned stream_index(flow_id_t flow_id, logic dir);
    return {31'd0, flow_id, dir};
  endfunction

  function automatic bit stream_record(out_hdr_t hdr);
    return hdr.rtype == REC_DATA || hdr.rtype == REC_GAP;
  endfunction

  // Output records
  logic in_record;
  logic out_start;
  logic out_want_fresh;
  logic [63:0] out_want;
  logic out_after_end;
  logic [NUM_ENGINES-1:0] reasm_start;
  logic [NUM_ENGINES-1:0][63:0] reasm_floor;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_record <= 1'b0;
    else if (o_out_tvalid && i_out_tready) in_record <= !o_out_tlast;
  end

  assign out_start = o_out_tvalid && i_out_tready && !in_record && stream_record(o_out_tuser);

  // A flow ID comes back once its place is reused, so a flow-start record, or a record at offset 0
  // of a flow that has ended, begins a new stream. Records may still follow the flow-end event,
  // because the output queue can trail the event stream, but none may continue a direction after
  // its flow_end record. A flow that ends with gaps pending in both directions flags the last gap
  // of each direction, not only the last of the flow.
  always @(negedge i_clk) begin
    longint unsigned index;
    bit fresh;
    index = stream_index(o_out_tuser.flow_id, o_out_tuser.dir);
    fresh = !out_streams.exists(index) || o_out_tuser.flags.flow_start ||
        (o_out_tuser.offset == 0 && (out_streams[index].closed || out_streams[index].ended));
    out_want_fresh <= fresh;
    out_want <= fresh ? 64'd0 : out_streams[index].next;
    out_after_end <= !fresh && out_streams[index].ended;
  end

  // Events, least significant beat first
  logic [EVENT_W-1:0] event_bits;
  event_t event_now;

  assign event_now = event_t'({o_evt_tdata, event_bits[EVENT_W-1:HOST_W]});

  // State updates
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_streams.delete();
      reasm_end.delete();
    end else begin
      if (out_start) begin
        longint unsigned index;
        stream_t stream;
        index = stream_index(o_out_tuser.flow_id, o_out_tuser.dir);
        stream.next = o_out_tuser.offset + 64'(o_out_tuser.len);
        stream.closed = 1'b0;
        stream.ended = 1'b0;
        if (!out_want_fresh) begin
          stream.closed = out_streams[index].closed;
          stream.ended  = out_streams[index].ended;
        end
        if (!out_want_fresh && o_out_tuser.offset < out_want) stream.next = out_want;
        out_streams[index] = stream;
        if (o_out_tuser.flags.flow_start)
          out_streams.delete(stream_index(o_out_tuser.flow_id, !o_out_tuser.dir));
        if (o_out_tuser.flags.flow_end) begin
          out_streams[index].closed = 1'b1;
          out_streams[index].ended  = 1'b1;
        end
      end

      if (o_evt_tvalid && i_evt_tready) begin
        event_bits <= {o_evt_tdata, event_bits[EVENT_W-1:HOST_W]};
        if (o_evt_tlast && event_now.body.etype == EVT_FLOW_END) end_flow(event_now.body.flow_id);
      end

      for (int e = 0; e < int'(NUM_ENGINES); e++) begin
        if (reasm_start[e]) begin
          out_hdr_t hdr;
          longint unsigned index;
          hdr   = o_rret[e].odesc.hdr;
          index = stream_index(hdr.flow_id, hdr.dir);
          if (hdr.flags.flow_end) begin
            reasm_end.delete(stream_index(hdr.flow_id, 1'b0));
            reasm_end.delete(stream_index(hdr.flow_id, 1'b1));
          end else if (!reasm_end.exists(index) || reasm_end[index] < hdr.offset + 64'(hdr.len))
            reasm_end[index] = hdr.offset + 64'(hdr.len);
        end
      end
    end
  end

  // mly_reasm returns nothing more for an ended flow
  function automatic void end_flow(flow_id_t flow_id);
    for (int d = 0; d < 2; d++) begin
      longint unsigned index;
      index = stream_index(flow_id, d[0]);
      if (out_streams.exists(index)) out_streams[index].closed = 1'b1;
      reasm_end.delete(index);
    end
  endfunction

  // Records returned by mly_reasm
  always_comb
    for (int e = 0; e < int'(NUM_ENGINES); e++)
      reasm_start[e] = o_rret_valid[e] && i_rret_ready[e] && o_rret[e].kind == RRET_OUTPUT &&
          stream_record(o_rret[e].odesc.hdr) && o_rret[e].odesc.hdr.len != 0;

  always @(negedge i_clk)
    for (int e = 0; e < int'(NUM_ENGINES); e++) begin
      longint unsigned index;
      index = stream_index(o_rret[e].odesc.hdr.flow_id, o_rret[e].odesc.hdr.dir);
      reasm_floor[e] <= reasm_end.exists(index) ? reasm_end[index] : 64'd0;
    end

  // Output stream
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> o_out_tuser.offset >= out_want)
  else
    $error(
        "stream %08h.%0d: record at offset %0d overlaps the stream, which continues at %0d",
        o_out_tuser.flow_id,
        o_out_tuser.dir,
        o_out_tuser.offset,
        out_want
    );

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> o_out_tuser.offset <= out_want)
  else
    $error(
        "stream %08h.%0d: record at offset %0d leaves a hole, the stream continues at %0d",
        o_out_tuser.flow_id,
        o_out_tuser.dir,
        o_out_tuser.offset,
        out_want
    );

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> !out_after_end)
  else
    $error(
        "stream %08h.%0d: record at offset %0d after the direction's flow_end record",
        o_out_tuser.flow_id,
        o_out_tuser.dir,
        o_out_tuser.offset
    );

  // Return channel
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_reasm
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reasm_start[e] |-> o_rret[e].odesc.hdr.offset >= reasm_floor[e])
    else
      $error(
          "engine %0d: mly_reasm returns stream %08h.%0d at offset %0d, below %0d returned before",
          e,
          o_rret[e].odesc.hdr.flow_id,
          o_rret[e].odesc.hdr.dir,
          o_rret[e].odesc.hdr.offset,
          reasm_floor[e]
      );
  end

endmodule
