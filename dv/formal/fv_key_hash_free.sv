// Keyed hash stand-in for proofs, a free value in every cycle
module mly_key_hash
  import mly_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_en,
    input  flow_key_t         i_key,
    input  logic      [127:0] i_hash_key,
    output logic      [ 31:0] o_hash
);

  // Left undriven on purpose, so the proof script turns it into a free input. The quota proof
  // holds for every mapping of senders to counters.
  logic [31:0] value;

  assign o_hash = value;

endmodule
