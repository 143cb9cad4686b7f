// TCP option walk over the up to 40 option bytes of one header.
// Every byte position first gets the position of the option after it (a NOP steps by one, EOL and
// errors end the walk). A one-hot pointer to the next option start then ripples through the
// positions, 20 per stage, so each position costs one row of multiplexers rather than a table
// lookup. The last stage reports the first MSS, window scale, SACK-permitted and timestamp options
// with their exact lengths, three cycles after the bytes.
module mly_parse_tcpopt
  import mly_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic      [39:0][7:0] i_bytes,
    input  logic      [ 5:0]      i_length,
    output tcp_opts_t             o_opts,
    output logic                  o_error
);

  // Positions 0 to 39 and the two end states
  localparam int unsigned OPT_BYTES = 40;
  localparam int unsigned HALF = OPT_BYTES / 2;
  localparam logic [5:0] ST_END = 6'(OPT_BYTES);
  localparam logic [5:0] ST_ERROR = 6'(OPT_BYTES + 1);

  localparam logic [7:0] KIND_EOL = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_MSS = 8'd2;
  localparam logic [7:0] KIND_WS = 8'd3;
  localparam logic [7:0] KIND_SACK_OK = 8'd4;
  localparam logic [7:0] KIND_TS = 8'd8;

  typedef logic [OPT_BYTES-1:0][5:0] links_t;

  typedef struct packed {
    logic [OPT_BYTES-1:0] pending;
    logic [OPT_BYTES-1:0] seen;
    logic error;
  } walk_t;

  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  // Next option after each position
  links_t next_one;

  always_comb begin
    for (int p = 0; p < int'(OPT_BYTES); p++) begin
      next_one[p] = ST_END;
      if (p < int'(i_length)) begin
        if (i_bytes[p] == KIND_EOL) begin
          next_one[p] = ST_END;
        end else if (i_bytes[p] == KIND_NOP) begin
          next_one[p] = (p + 1 < int'(i_length)) ? 6'(p + 1) : ST_END;
        end else if (p + 1 >= int'(i_length)) begin
          next_one[p] = ST_ERROR;
        end else if (i_bytes[p+1] < 8'd2 || p + int'(i_bytes[p+1]) > int'(i_length)) begin
          next_one[p] = ST_ERROR;
        end else if (p + int'(i_bytes[p+1]) == int'(i_length)) begin
          next_one[p] = ST_END;
        end else begin
          next_one[p] = 6'(p + int'(i_bytes[p+1]));
        end
      end
    end
  end

  logic [OPT_BYTES-1:0][7:0] bytes_a_r;
  links_t next_a_r;
  logic nonempty_a_r;

  always_ff @(posedge i_clk) begin
    bytes_a_r    <= i_bytes;
    next_a_r     <= next_one;
    nonempty_a_r <= (i_length != '0);
  end

  // The pointer is one-hot over the positions ahead and is replaced at every option start, so a
  // start costs one multiplexer delay on the way to the next position.
  function automatic walk_t walk_half(walk_t state, links_t next, int unsigned first);
    walk_t walked = state;
    for (int unsigned p = first; p < first + HALF; p++) begin
      walked.seen[p] = walked.pending[p];
      if (walked.pending[p]) begin
        walked.pending = '0;
        if (next[p] < ST_END) begin
          walked.pending[next[p]] = 1'b1;
        end
        walked.error = (next[p] == ST_ERROR);
      end
    end
    return walked;
  endfunction

  // Walk, first half
  walk_t walk_b;
  walk_t walk_b_r;
  logic [OPT_BYTES-1:0][7:0] bytes_b_r;
  links_t next_b_r;

  always_comb begin
    walk_t start;
    start = '0;
    start.pending[0] = nonempty_a_r;
    walk_b = walk_half(start, next_a_r, 0);
  end

  always_ff @(posedge i_clk) begin
    bytes_b_r <= bytes_a_r;
    next_b_r  <= next_a_r;
    walk_b_r  <= walk_b;
  end

  // Walk, second half
  walk_t walk_c;

  assign walk_c = walk_half(walk_b_r, next_b_r, HALF);

  logic [OPT_BYTES+9:0][7:0] bytes_c_r;
  logic [OPT_BYTES-1:0] seen_c_r;
  logic error_c_r;

  always_ff @(posedge i_clk) begin
    bytes_c_r <= {80'b0, bytes_b_r};
    seen_c_r  <= walk_c.seen;
    error_c_r <= walk_c.error;
  end

  // First option of each kind
  always_comb begin
    logic found_mss;
    logic found_ws;
    logic found_sack;
    logic found_ts;
    o_opts = '0;
    found_mss = 1'b0;
    found_ws = 1'b0;
    found_sack = 1'b0;
    found_ts = 1'b0;
    for (int p = 0; p < int'(OPT_BYTES); p++) begin
      if (seen_c_r[p]) begin
        if (!found_mss && bytes_c_r[p] == KIND_MSS && bytes_c_r[p+1] == 8'd4) begin
          found_mss  = 1'b1;
          o_opts.mss = {bytes_c_r[p+2], bytes_c_r[p+3]};
        end
        if (!found_ws && bytes_c_r[p] == KIND_WS && bytes_c_r[p+1] == 8'd3) begin
          found_ws  = 1'b1;
          o_opts.ws = (bytes_c_r[p+2] > 8'd14) ? 4'd14 : bytes_c_r[p+2][3:0];
        end
        if (!found_sack && bytes_c_r[p] == KIND_SACK_OK && bytes_c_r[p+1] == 8'd2) begin
          found_sack = 1'b1;
        end
        if (!found_ts && bytes_c_r[p] == KIND_TS && bytes_c_r[p+1] == 8'd10) begin
          found_ts = 1'b1;
          o_opts.tsval = {bytes_c_r[p+2], bytes_c_r[p+3], bytes_c_r[p+4], bytes_c_r[p+5]};
          o_opts.tsecr = {bytes_c_r[p+6], bytes_c_r[p+7], bytes_c_r[p+8], bytes_c_r[p+9]};
        end
      end
    end
    o_opts.mss_valid = found_mss;
    o_opts.ws_valid = found_ws;
    o_opts.sack_ok = found_sack;
    o_opts.ts_valid = found_ts;
    o_error = error_c_r;
    if (o_error) begin
      o_opts = '0;
    end
  end

`ifndef SYNTHESIS
  // The walk points at one option start at most
  a_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot0(
      walk_b_r.pending
  ));
  // Options never reach past the last position
  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> walk_c.pending == '0);
  a_error_has_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] && o_error |-> seen_c_r != '0);
`endif

endmodule
