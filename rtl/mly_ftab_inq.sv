// Two-place request queue whose places can be seen. Each place counts the operations of the other
// channel that were taken before it and still wait for an entry, so the lanes keep arrival order.
module mly_ftab_inq
  import mly_pkg::*;
  import mly_ftab_pkg::*;
#(
    // Ready only with a free place, so that ready comes from a register
    parameter bit REGISTERED_READY = 1'b1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    output logic            o_ready,
    input  ftab_req_t       i_req,
    input  older_t          i_older,
    // An operation of the other channel got its entry
    input  logic            i_other_left,
    output logic            o_valid,
    input  logic            i_pop,
    output ftab_req_t       o_req,
    output older_t          o_older,
    // Both places, head first
    output logic      [1:0] o_place_valid,
    output bucket_t   [1:0] o_place_bucket
);

  logic [1:0] valid_r;
  ftab_req_t [1:0] req_r;
  older_t [1:0] older_r;
  older_t [1:0] older_now;
  logic push;
  logic pop;

  assign o_ready = !valid_r[1] || (!REGISTERED_READY && i_pop);
  assign push = i_valid && o_ready;
  assign pop = i_pop && valid_r[0];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      older_now[k] = older_r[k] - older_t'(i_other_left && older_r[k] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      case ({
        push, pop
      })
        2'b10:   valid_r <= {valid_r[0], 1'b1};
        2'b01:   valid_r <= {1'b0, valid_r[1]};
        default: valid_r <= valid_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    older_r <= older_now;
    if (pop) begin
      req_r[0]   <= req_r[1];
      older_r[0] <= older_now[1];
    end
    if (push) begin
      if (pop ? !valid_r[1] : !valid_r[0]) begin
        req_r[0]   <= i_req;
        older_r[0] <= i_older;
      end else begin
        req_r[1]   <= i_req;
        older_r[1] <= i_older;
      end
    end
  end

  assign o_valid = valid_r[0];
  assign o_req = req_r[0];
  assign o_place_valid = valid_r;
  assign o_place_bucket = {req_r[1].bucket, req_r[0].bucket};
  assign o_older = older_r[0];

`ifndef SYNTHESIS
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> valid_r[0]);
`endif

endmodule
