// Out-of-order path of chosen flows, printed with +trace_flow=<flow ID in hex> (repeatable as
// +trace_flow2=, +trace_flow3=) or every flow with +trace_all

flow_id_t trace_flows[$];
bit trace_all = 1'b0;
int trace_slot[int];
bit trace_inside = 1'b0;

initial begin
  flow_id_t flow_id;
  trace_all = $test$plusargs("trace_all");
  if ($value$plusargs("trace_flow=%h", flow_id)) trace_flows.push_back(flow_id);
  if ($value$plusargs("trace_flow2=%h", flow_id)) trace_flows.push_back(flow_id);
  if ($value$plusargs("trace_flow3=%h", flow_id)) trace_flows.push_back(flow_id);
end

function automatic bit traced(flow_id_t flow_id);
  if (trace_all) return 1'b1;
  foreach (trace_flows[i]) if (trace_flows[i] == flow_id) return 1'b1;
  return 1'b0;
endfunction

// Slots are {engine, ecell} of the flow's in-flight entry
function automatic string trace_slot_flow(int slot);
  return trace_slot.exists(slot) ? $sformatf("%08h", trace_slot[slot]) : "--------";
endfunction

always @(posedge clk) begin
  if (rst_n && (trace_all || trace_flows.size() > 0)) begin
    for (int e = 0; e < int'(NUM_ENGINES); e++) begin
      if (u_dut.u_reasm.i_rseg_valid[e] && u_dut.u_reasm.o_rseg_ready[e]) begin
        rseg_t item;
        item = u_dut.u_reasm.i_rseg[e];
        if (item.op == ROP_SEGMENT || item.op == ROP_AGE || item.op == ROP_EVICT || item.op == ROP_END)
          trace_slot[e*int'(CELLS_PER_ENGINE)+int'(item.ecell)] = int'(item.flow_id);
        if (traced(item.flow_id))
          $display(
              "trace [%0d] rseg e%0d cell %0d flow %08h op %0d dir %0d rdir %0d seq %0d ack %0d len %0d flags %02h rcv_nxt %0d rev %0d fresh %0d rrec %0d/%0d",
              cycle, e, item.ecell, item.flow_id, item.op, item.dir, item.rdir,
              item.desc.pkt.seq - item.isn - 1, item.desc.pkt.ack - item.reverse.isn - 1,
              item.desc.pkt.pl_len, item.desc.pkt.flags, item.rcv_nxt - item.isn - 1,
              item.reverse.rcv_nxt - item.reverse.isn - 1, item.fresh, item.rrec_valid,
              item.rrec_block);
      end
      if (u_dut.u_reasm.o_rret_valid[e] && u_dut.u_reasm.i_rret_ready[e]) begin
        rret_t item;
        item = u_dut.u_reasm.o_rret[e];
        if (traced(item.odesc.hdr.flow_id))
          $display(
              "trace [%0d] rret e%0d cell %0d flow %08h kind %0d dir %0d rec %0d/%0d/%0d flags %02h src %0d free %0d rcv_nxt %0d processed %0d fin %0d rrec %0d/%0d start %0d",
              cycle, e, item.ecell, item.odesc.hdr.flow_id, item.kind, item.dir,
              item.odesc.hdr.rtype, item.odesc.hdr.offset, item.odesc.hdr.len,
              item.odesc.hdr.flags, item.odesc.src, item.odesc.free_frame, item.rcv_nxt,
              item.processed, item.fin, item.rrec_valid, item.rrec_block, item.release_start);
      end
    end
    if (u_dut.u_reasm.i_drain_valid && u_dut.u_reasm.o_drain_ready &&
        (trace_all || trace_slot.exists(int'(u_dut.u_reasm.i_drain_slot))) &&
        traced(flow_id_t'(trace_slot[int'(u_dut.u_reasm.i_drain_slot)])))
      $display("trace [%0d] drain slot %0d flow %s", cycle, u_dut.u_reasm.i_drain_slot,
               trace_slot_flow(int'(u_dut.u_reasm.i_drain_slot)));
    if (u_dut.u_reasm.o_drain_done_valid && u_dut.u_reasm.i_drain_done_ready &&
        (trace_all || trace_slot.exists(int'(u_dut.u_reasm.o_drain_done_slot))) &&
        traced(flow_id_t'(trace_slot[int'(u_dut.u_reasm.o_drain_done_slot)])))
      $display("trace [%0d] drain done slot %0d flow %s lost %0d", cycle,
               u_dut.u_reasm.o_drain_done_slot, trace_slot_flow(int'(u_dut.u_reasm.o_drain_done_slot)),
               u_dut.u_reasm.o_drain_done_lost);
  end
end

// Output records of traced flows
always @(posedge clk) begin
  if (rst_n && trace_flows.size() > 0 && out_if.tvalid && out_if.tready && !trace_inside) begin
    out_hdr_t hdr;
    hdr = out_hdr_t'(out_if.tuser);
    if (traced(hdr.flow_id) && !trace_all)
      $display("trace [%0d] out flow %08h %s", cycle, hdr.flow_id, hdr_string(hdr));
  end
  if (!rst_n) trace_inside <= 1'b0;
  else if (out_if.tvalid && out_if.tready) trace_inside <= !out_if.tlast;
end
