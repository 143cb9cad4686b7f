// Stand-in for the keyed hash in proofs: any value in every cycle. The quota proof holds for every
// mapping of senders to counters, so the hash itself need not be carried into the solver.
module mly_key_hash
  import mly_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_en,
    input  flow_key_t         i_key,
    input  logic      [127:0] i_hash_key,
    output logic      [ 31:0] o_hash
);

  // Left undriven on purpose: the proof script turns it into a free input
  logic [31:0] value;

  assign o_hash = value;

endmodule
