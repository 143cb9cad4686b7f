// Packet store: frames written on both banks, read back in random runs and freed from random sources
module tb_pstore;
  import mly_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned NUM_FREE = 5;
  localparam int unsigned FRAMES = 4000;
  localparam int unsigned NUM_RD = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [1:0] wr_valid;
  logic [1:0] wr_ready;
  ps_wr_t [1:0] wr;
  logic [1:0][PS_CELL_W-1:0] wr_cell;
  logic [NUM_RD-1:0] rd_valid;
  logic [NUM_RD-1:0] rd_ready;
  ps_rd_req_t [NUM_RD-1:0] rd;
  logic [NUM_RD-1:0] rsp_valid;
  ps_rd_rsp_t rsp;
  logic [NUM_FREE-1:0] free_valid;
  logic [NUM_FREE-1:0] free_ready;
  ps_free_t [NUM_FREE-1:0] free;
  logic [1:0][PS_CELL_W-1:0] free_cells;

  mly_pstore #(
      .NUM_FREE(NUM_FREE),
      .NUM_RD  (NUM_RD)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (wr_valid),
      .o_wr_ready  (wr_ready),
      .i_wr        (wr),
      .o_wr_cell   (wr_cell),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .i_rd        (rd),
      .o_rsp_valid (rsp_valid),
      .o_rsp       (rsp),
      .i_free_valid(free_valid),
      .o_free_ready(free_ready),
      .i_free      (free),
      .o_free_cells(free_cells)
  );

  typedef logic [DATA_W-1:0] beat_t;
  typedef struct {
    logic [PS_CELL_W-1:0] head;
    beat_t beats[$];
    int reads_left;
  } frame_t;

  // Frames being written per bank, and stored frames
  beat_t writing[2][$];
  logic [PS_CELL_W-1:0] writing_head[2];
  int writing_len[2];
  int writing_pos[2];
  frame_t stored[$];
  frame_t to_free[$];

  // Reads in flight: expected beats in order
  beat_t expect_rsp[NUM_RD][$];
  logic [7:0] expect_tag[NUM_RD][$];
  bit expect_last[NUM_RD][$];
  int unsigned readers = 1;

  int unsigned errors = 0;
  int unsigned seed = 1;
  int unsigned frames_done = 0;
  int unsigned beats_read = 0;
  int unsigned frees_done = 0;
  bit busy = 0;
  bit reset_mid = 0;

  function automatic beat_t random_beat();
    beat_t b;
    for (int i = 0; i < DATA_W / 32; i++) b[32*i+:32] = $urandom;
    return b;
  endfunction

  task automatic new_frame(int bank);
    int len;
    len = ($urandom % 4 == 0) ? 1 + $urandom % 32 : 1 + $urandom % 3;
    writing[bank].delete();
    for (int i = 0; i < len; i++) writing[bank].push_back(random_beat());
    writing_pos[bank] = 0;
    writing_len[bank] = len;
  endtask

  function automatic bit expecting();
    for (int r = 0; r < NUM_RD; r++) if (expect_rsp[r].size() != 0) return 1;
    return 0;
  endfunction

  task automatic clear_all();
    for (int b = 0; b < 2; b++) begin
      writing[b].delete();
      writing_len[b] = 0;
    end
    stored.delete();
    to_free.delete();
    for (int r = 0; r < NUM_RD; r++) begin
      expect_rsp[r].delete();
      expect_tag[r].delete();
      expect_last[r].delete();
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    busy = $test$plusargs("busy");
    reset_mid = $test$plusargs("reset_mid");
    void'($value$plusargs("readers=%d", readers));
    void'($urandom(seed));
    wr_valid = '0;
    wr = '0;
    rd_valid = '0;
    rd = '0;
    free_valid = '0;
    free = '0;
    writing_len[0] = 0;
    writing_len[1] = 0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1;

    while (frames_done < FRAMES || stored.size() != 0 || to_free.size() != 0 ||
           expecting() || free_valid != '0) begin
      bit [1:0] wr_taken;
      logic [NUM_RD-1:0] rd_taken;
      logic [NUM_FREE-1:0] free_taken;

      if (reset_mid && frames_done == FRAMES / 2 && rst_n) begin
        rst_n = 0;
        wr_valid = '0;
        rd_valid = '0;
        free_valid = '0;
        clear_all();
        frames_done++;
        repeat (2) @(posedge clk);
        #0.1 rst_n = 1;
      end

      // Writes: both banks, with idle cycles unless busy
      for (int b = 0; b < 2; b++) begin
        if (!wr_valid[b]) begin
          if (writing_len[b] == 0 && frames_done < FRAMES && (busy || $urandom % 3 == 0))
            new_frame(b);
          if (writing_len[b] != 0) begin
            wr_valid[b] = 1;
            wr[b].data  = writing[b][writing_pos[b]];
            wr[b].sop   = (writing_pos[b] == 0);
            wr[b].eop   = (writing_pos[b] == writing_len[b] - 1);
          end
        end
      end

      // A read of a random run of a stored frame, from each reader in use
      for (int r = 0; r < int'(readers); r++) begin
        if (!rd_valid[r] && stored.size() != 0 && $urandom % 2 == 0) begin
          int pick;
          int first;
          int count;
          pick = $urandom % stored.size();
          first = $urandom % stored[pick].beats.size();
          count = 1 + $urandom % (stored[pick].beats.size() - first);
          rd_valid[r] = 1;
          rd[r].store_cell = stored[pick].head;
          rd[r].first_beat = 5'(first);
          rd[r].beats = 6'(count);
          rd[r].tag = 8'($urandom);
          for (int i = 0; i < count; i++) begin
            expect_rsp[r].push_back(stored[pick].beats[first+i]);
            expect_tag[r].push_back(rd[r].tag);
            expect_last[r].push_back(i == count - 1);
          end
          stored[pick].reads_left--;
          if (stored[pick].reads_left == 0) begin
            to_free.push_back(stored[pick]);
            stored.delete(pick);
          end
        end
      end

      // Frees from random sources once the frame's reads have been answered
      for (int s = 0; s < NUM_FREE; s++) begin
        if (!free_valid[s] && to_free.size() != 0 && !expecting() && $urandom % 3 == 0) begin
          free_valid[s] = 1;
          free[s] = to_free[0].head;
          void'(to_free.pop_front());
        end
      end
      #0.5;

      // Checks before the edge
      if ($countones(rsp_valid) > 1) begin
        $error("one response to two readers");
        errors++;
      end
      for (int r = 0; r < NUM_RD; r++) begin
        if (rsp_valid[r]) begin
          if (expect_rsp[r].size() == 0) begin
            $error("response with nothing expected");
            errors++;
          end else begin
            beat_t e;
            e = expect_rsp[r].pop_front();
            if (rsp.data !== e || rsp.tag !== expect_tag[r][0] || rsp.last !== expect_last[r][0]) begin
              $error("reader %0d data mismatch (tag %h/%h last %b/%b)", r, rsp.tag,
                     expect_tag[r][0], rsp.last, expect_last[r][0]);
              errors++;
            end
            void'(expect_tag[r].pop_front());
            void'(expect_last[r].pop_front());
            beats_read++;
          end
        end
      end
      wr_taken = wr_valid & wr_ready;
      for (int b = 0; b < 2; b++) begin
        if (wr_taken[b]) begin
          if (wr_cell[b][PS_CELL_W-1] !== 1'(b)) begin
            $error("bank %0d got a cell of the other bank", b);
            errors++;
          end
          if (writing_pos[b] == 0) writing_head[b] = wr_cell[b];
        end
      end
      rd_taken   = rd_valid & rd_ready;
      free_taken = free_valid & free_ready;

      @(posedge clk);
      #0.1;
      for (int b = 0; b < 2; b++) begin
        if (wr_taken[b]) begin
          wr_valid[b] = 0;
          writing_pos[b]++;
          if (writing_pos[b] == writing_len[b]) begin
            frame_t f;
            f.head = writing_head[b];
            f.beats = writing[b];
            f.reads_left = 1 + $urandom % 3;
            stored.push_back(f);
            writing_len[b] = 0;
            frames_done++;
          end
        end
      end
      rd_valid   = rd_valid & ~rd_taken;
      free_valid = free_valid & ~free_taken;
      frees_done += $countones(free_taken);
    end

    // Every cell is free again once the walks have finished
    repeat (100) @(posedge clk);
    #0.5;
    for (int b = 0; b < 2; b++) begin
      if (32'(free_cells[b]) != PS_BANK_CELLS) begin
        $error("bank %0d has %0d free cells at the end", b, free_cells[b]);
        errors++;
      end
    end
    $display("frames %0d, beats read %0d, frees %0d", frames_done, beats_read, frees_done);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
