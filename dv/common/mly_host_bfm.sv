// Host-side models: output stream with per-queue credits, command and event streams, APB master
package mly_host_bfm_pkg;

  import mly_pkg::*;

  class mly_out_record;
    out_hdr_t hdr;
    int queue_index;
    byte unsigned bytes[$];
    int beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  endclass

  class mly_command;
    bit [HOST_W-1:0] beats[4];
    int count;
  endclass

  typedef struct {
    int queue_index;
    int beats;
    longint unsigned due;
  } credit_return_t;

  class mly_host_bfm;
    virtual mly_stream_if #(512, OUT_USER_W, 4) out_vif;
    virtual mly_credit_if credit_vif;
    virtual mly_stream_if #(128, 1, 1) cmd_vif;
    virtual mly_stream_if #(128, 1, 1) evt_vif;

    // Output stream
    int ready_pct = 100;
    bit credit_auto[NUM_QUEUES];
    int credit_delay = 4;
    longint credit_given[NUM_QUEUES];
    longint credit_used[NUM_QUEUES];
    credit_return_t credit_due[$];
    mly_out_record records[$];
    mly_out_record current;
    int protocol_errors;
    longint unsigned cycle;
    longint unsigned out_beats;

    // Commands and events
    mly_command commands[$];
    mly_command commands_done[$];
    mly_command command_now;
    int command_beat;
    int evt_ready_pct = 100;
    bit [HOST_W-1:0] event_beats[$];
    event_t events[$];

    function new(virtual mly_stream_if #(512, OUT_USER_W, 4) out_stream,
                 virtual mly_credit_if credit, virtual mly_stream_if #(128, 1, 1) cmd_stream,
                 virtual mly_stream_if #(128, 1, 1) evt_stream);
      out_vif = out_stream;
      credit_vif = credit;
      cmd_vif = cmd_stream;
      evt_vif = evt_stream;
      foreach (credit_auto[q]) credit_auto[q] = 1'b1;
    endfunction

    function void error(string text);
      protocol_errors++;
      $display("ERROR: host: %s", text);
    endfunction

    // Credits start at zero after reset, so the model of them restarts too
    function void reset_credits();
      foreach (credit_given[q]) begin
        credit_given[q] = 0;
        credit_used[q]  = 0;
      end
      credit_due.delete();
      current = null;
    endfunction

    function void give_credit(int queue_index, int beats, int delay = 0);
      credit_return_t c;
      c.queue_index = queue_index;
      c.beats = beats;
      c.due = cycle + longint'(delay);
      credit_due.push_back(c);
    endfunction

    function void push_command(mly_command command);
      commands.push_back(command);
    endfunction

    function int beats_of(out_hdr_t hdr);
      if (hdr.rtype == REC_GAP || hdr.len == 0) return 1;
      return int'((hdr.len + 63) / 64);
    endfunction

    // One beat of the output stream
    function void out_beat();
      out_hdr_t hdr = out_hdr_t'(out_vif.tuser);
      int queue_index = int'(out_vif.tdest);
      int count = 0;
      out_beats++;
      while (count < 64 && out_vif.tkeep[count]) count++;
      for (int i = count; i < 64; i++)
      if (out_vif.tkeep[i]) error("tkeep not contiguous from byte 0");
      if (current == null) begin
        current = new();
        current.hdr = hdr;
        current.queue_index = queue_index;
        current.first_cycle = cycle;
        if (credit_given[queue_index] - credit_used[queue_index] < longint'(beats_of(hdr)))
          error($sformatf(
                "record of %0d beats started on queue %0d with %0d credits",
                beats_of(
                    hdr
                ),
                queue_index,
                credit_given[queue_index] - credit_used[queue_index]
                ));
      end else if (hdr != current.hdr || queue_index != current.queue_index) begin
        error("tuser or tdest changed inside a record");
      end
      credit_used[queue_index]++;
      current.beats++;
      if (!out_vif.tlast && count != 64) error("partial beat before the last");
      for (int i = 0; i < count; i++) current.bytes.push_back(out_vif.tdata[8*i+:8]);
      if (out_vif.tlast) begin
        current.last_cycle = cycle;
        if (current.beats != beats_of(current.hdr))
          error($sformatf(
                "record of %0d beats, header says %0d", current.beats, beats_of(current.hdr)));
        if (current.hdr.rtype != REC_GAP && current.bytes.size() != int'(current.hdr.len))
          error($sformatf(
                "record carries %0d bytes, header says %0d", current.bytes.size(), current.hdr.len
                ));
        if (current.hdr.rtype == REC_GAP && current.bytes.size() != 0)
          error("gap record with tkeep set");
        records.push_back(current);
        if (credit_auto[queue_index])
          give_credit(queue_index, current.beats, credit_delay + int'($urandom_range(0, 8)));
        current = null;
      end
    endfunction

    function void event_beat();
      event_beats.push_back(evt_vif.tdata);
      if (evt_vif.tlast != (event_beats.size() == EVENT_BEATS))
        error($sformatf("event tlast on beat %0d", event_beats.size()));
      if (evt_vif.tlast) begin
        bit [EVENT_W-1:0] bits;
        for (int i = 0; i < event_beats.size() && i < EVENT_BEATS; i++)
        bits[HOST_W*i+:HOST_W] = event_beats[i];
        events.push_back(event_t'(bits));
        event_beats.delete();
      end
    endfunction

    task run();
      out_vif.tready = 1'b0;
      credit_vif.valid = 1'b0;
      credit_vif.queue_index = '0;
      credit_vif.beats = '0;
      cmd_vif.tvalid = 1'b0;
      cmd_vif.tdata = '0;
      cmd_vif.tkeep = '0;
      cmd_vif.tlast = 1'b0;
      cmd_vif.tuser = '0;
      cmd_vif.tdest = '0;
      evt_vif.tready = 1'b0;
      forever begin
        @(posedge out_vif.clk);
        cycle++;

        // Handshakes
        if (!out_vif.rst_n) begin
          current = null;
          event_beats.delete();
          if (command_now != null && command_beat > 0) command_now = null;
        end else begin
          if (out_vif.tvalid && out_vif.tready) out_beat();
          if (evt_vif.tvalid && evt_vif.tready) event_beat();
          if (credit_vif.valid) credit_given[credit_vif.queue_index] += longint'(credit_vif.beats);
          if (cmd_vif.tvalid && cmd_vif.tready) begin
            if (cmd_vif.tlast) begin
              commands_done.push_back(command_now);
              command_now = null;
            end else begin
              command_beat++;
            end
          end
        end

        // Drive
        @(negedge out_vif.clk);
        out_vif.tready   = ready_pct >= 100 || int'($urandom_range(0, 99)) < ready_pct;
        evt_vif.tready   = evt_ready_pct >= 100 || int'($urandom_range(0, 99)) < evt_ready_pct;
        credit_vif.valid = 1'b0;
        foreach (credit_due[i]) begin
          if (credit_due[i].due <= cycle) begin
            credit_vif.valid = 1'b1;
            credit_vif.queue_index = 4'(credit_due[i].queue_index);
            credit_vif.beats = 16'(credit_due[i].beats);
            credit_due.delete(i);
            break;
          end
        end
        if (command_now == null && commands.size() > 0) begin
          command_now  = commands.pop_front();
          command_beat = 0;
        end
        cmd_vif.tvalid = command_now != null;
        if (command_now != null) begin
          cmd_vif.tdata = command_now.beats[command_beat];
          cmd_vif.tlast = command_beat == command_now.count - 1;
        end
      end
    endtask

  endclass

  class mly_apb_master;
    virtual mly_apb_if vif;
    int slverr_count;

    // With back_to_back set, an access that is called in the cycle in which the previous one ended
    // puts its setup phase right after that access phase, with no idle cycle between them
    bit back_to_back;
    realtime last_end = -1.0;

    function new(virtual mly_apb_if apb);
      vif = apb;
    endfunction

    task init();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
    endtask

    task access (bit write, int address, bit [31:0] wdata, output bit [31:0] rdata);
      if (!back_to_back || $realtime != last_end) @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = 16'(address);
      vif.pwdata = wdata;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      do @(posedge vif.clk); while (!vif.pready);
      rdata = vif.prdata;
      if (vif.pslverr) begin
        slverr_count++;
        $display("APB error: %s of address %h", write ? "write" : "read", 16'(address));
      end
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      last_end = $realtime;
    endtask

    task write(int address, bit [31:0] data);
      bit [31:0] unused;
      access (1'b1, address, data, unused);
    endtask

    task read(int address, output bit [31:0] data);
      access (1'b0, address, '0, data);
    endtask

  endclass

endpackage
