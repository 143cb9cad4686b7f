// TCP option walk over the up to 40 option bytes of one header.
// Every byte position first gets the position of the option after it (a NOP steps by one, EOL and
// errors end the walk), and these links are composed into links four options long. Two stages
// follow the long links and keep the positions they pass, and the last stage marks every option
// start from those positions and reports the first MSS, window scale, SACK-permitted and timestamp
// options with their exact lengths. The result is valid three cycles after the bytes.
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

  // Positions 0 to 39 and the two end states. Links never point past them, so the tables and their
  // lookups stay at 42 entries rather than the 64 that the 6-bit code could name.
  localparam int unsigned OPT_BYTES = 40;
  localparam int unsigned STATES = OPT_BYTES + 2;
  localparam int unsigned HOPS = 5;
  localparam logic [5:0] ST_END = 6'(OPT_BYTES);
  localparam logic [5:0] ST_ERROR = 6'(OPT_BYTES + 1);

  localparam logic [7:0] KIND_EOL = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_MSS = 8'd2;
  localparam logic [7:0] KIND_WS = 8'd3;
  localparam logic [7:0] KIND_SACK_OK = 8'd4;
  localparam logic [7:0] KIND_TS = 8'd8;

  typedef logic [STATES-1:0][5:0] links_t;

  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  // Links of one, two and four options
  links_t next_one;
  links_t next_two;
  links_t next_four;
  logic [5:0] start;

  always_comb begin
    for (int p = 0; p < int'(STATES); p++) begin
      next_one[p] = ST_END;
      if (p == int'(ST_ERROR)) begin
        next_one[p] = ST_ERROR;
      end else if (p < int'(i_length)) begin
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
    for (int p = 0; p < int'(STATES); p++) begin
      next_two[p] = next_one[next_one[p]];
    end
    for (int p = 0; p < int'(STATES); p++) begin
      next_four[p] = next_two[next_two[p]];
    end
    start = (i_length == '0) ? ST_END : 6'd0;
  end

  logic [OPT_BYTES+9:0][7:0] bytes_a_r;
  links_t next_one_a_r;
  links_t next_two_a_r;
  links_t next_four_a_r;
  logic [5:0] start_a_r;

  always_ff @(posedge i_clk) begin
    bytes_a_r     <= {80'b0, i_bytes};
    next_one_a_r  <= next_one;
    next_two_a_r  <= next_two;
    next_four_a_r <= next_four;
    start_a_r     <= start;
  end

  // Walk, first five hops
  logic [HOPS-1:0][5:0] hops_b;
  logic [5:0] cur_b;

  always_comb begin
    cur_b = start_a_r;
    for (int h = 0; h < int'(HOPS); h++) begin
      hops_b[h] = cur_b;
      cur_b = next_four_a_r[cur_b];
    end
  end

  logic [OPT_BYTES+9:0][7:0] bytes_b_r;
  links_t next_one_b_r;
  links_t next_two_b_r;
  links_t next_four_b_r;
  logic [HOPS-1:0][5:0] hops_b_r;
  logic [5:0] cur_b_r;

  always_ff @(posedge i_clk) begin
    bytes_b_r     <= bytes_a_r;
    next_one_b_r  <= next_one_a_r;
    next_two_b_r  <= next_two_a_r;
    next_four_b_r <= next_four_a_r;
    hops_b_r      <= hops_b;
    cur_b_r       <= cur_b;
  end

  // Walk, second five hops
  logic [HOPS-1:0][5:0] hops_c;
  logic [5:0] cur_c;

  always_comb begin
    cur_c = cur_b_r;
    for (int h = 0; h < int'(HOPS); h++) begin
      hops_c[h] = cur_c;
      cur_c = next_four_b_r[cur_c];
    end
  end

  logic [OPT_BYTES+9:0][7:0] bytes_c_r;
  links_t next_one_c_r;
  links_t next_two_c_r;
  logic [2*HOPS-1:0][5:0] hops_c_r;
  logic [5:0] cur_c_r;

  always_ff @(posedge i_clk) begin
    bytes_c_r    <= bytes_b_r;
    next_one_c_r <= next_one_b_r;
    next_two_c_r <= next_two_b_r;
    hops_c_r     <= {hops_c, hops_b_r};
    cur_c_r      <= cur_c;
  end

  // Option starts: each hop and the three options after it
  logic [OPT_BYTES-1:0] seen;

  always_comb begin
    logic [3:0][5:0] marks;
    seen = '0;
    for (int h = 0; h < 2 * int'(HOPS); h++) begin
      marks[0] = hops_c_r[h];
      marks[1] = next_one_c_r[hops_c_r[h]];
      marks[2] = next_two_c_r[hops_c_r[h]];
      marks[3] = next_one_c_r[marks[2]];
      for (int m = 0; m < 4; m++) begin
        if (marks[m] < 6'(OPT_BYTES)) begin
          seen[marks[m]] = 1'b1;
        end
      end
    end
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
      if (seen[p]) begin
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
    o_error = (cur_c_r == ST_ERROR);
    if (o_error) begin
      o_opts = '0;
    end
  end

`ifndef SYNTHESIS
  // Ten hops of four options reach the end of any option area
  a_walk_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] |-> cur_c_r == ST_END || cur_c_r == ST_ERROR);
`endif

endmodule
