// Flow table replacement order of the four ways of a bucket
module mly_ftab_victim
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The order needs validity, state and age of each way
    input  way_sum_t [TAB_WAYS-1:0]            i_sum,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [TAB_WAYS-1:0]            i_bad,
    output logic     [TAB_WAYS-1:0][WAY_W-1:0] o_victim_order,
    output logic     [TAB_WAYS-1:0]            o_ending
);

  logic [TAB_WAYS-1:0][TAB_WAYS-1:0] precedes;

  // A flow that is ending waits in the table for its last gap and is never replaced
  always_comb begin
    for (int w = 0; w < TAB_WAYS; w++) begin
      o_ending[w] = i_sum[w].valid && (i_sum[w].state == FST_ENDING);
    end
  end

  // Free ways, closed flows, then oldest last_seen, then lowest way
  always_comb begin
    logic [TAB_WAYS-1:0] closed;
    logic [TAB_WAYS-1:0] empty;
    for (int w = 0; w < TAB_WAYS; w++) begin
      closed[w] = (i_sum[w].state == FST_CLOSED) || (i_sum[w].state == FST_RESET);
      empty[w]  = !i_sum[w].valid && !i_bad[w];
    end
    for (int a = 0; a < TAB_WAYS; a++) begin
      for (int b = 0; b < TAB_WAYS; b++) begin
        if (a == b) begin
          precedes[a][b] = 1'b0;
        end else if (empty[a] != empty[b]) begin
          precedes[a][b] = empty[a];
        end else if (closed[a] != closed[b]) begin
          precedes[a][b] = closed[a];
        end else if (i_sum[a].last_seen != i_sum[b].last_seen) begin
          precedes[a][b] = i_sum[a].last_seen < i_sum[b].last_seen;
        end else begin
          precedes[a][b] = (a < b);
        end
      end
    end
    o_victim_order = '0;
    for (int a = 0; a < TAB_WAYS; a++) begin
      logic [WAY_W-1:0] rank;
      rank = '0;
      for (int b = 0; b < TAB_WAYS; b++) begin
        rank = rank + WAY_W'(precedes[b][a]);
      end
      o_victim_order[rank] = WAY_W'(a);
    end
  end

endmodule
