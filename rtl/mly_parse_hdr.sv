// Header pipeline of the parser, working on the first 256 bytes of a frame.
// The first two stages find the VLAN tags and the IP header and walk up to eight IPv6 extension
// headers, four in each, noting the routing header that holds the final destination. The third
// pulls the TCP or UDP header out of the window and checks the lengths, and the option walk and the
// checksum trees fill the next three. The results are held from the seventh cycle after the window
// until the next frame's results replace them.
module mly_parse_hdr
  import mly_pkg::*;
#(
    localparam int unsigned WIN_BYTES = 256,
    localparam int unsigned IP_END_W = 17,
    localparam int unsigned HDR_END_W = 12,
    localparam int unsigned ADJ_W = 17,
    localparam int unsigned NUM_PERR = 17
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic   [WIN_BYTES-1:0][7:0] i_window,
    input  logic   [ IP_END_W-1:0]      i_ip_end,
    output logic                        o_valid,
    output pdesc_t                      o_desc,
    output logic   [ NUM_PERR-1:0]      o_flags,
    output logic                        o_ip_valid,
    output logic   [ IP_END_W-1:0]      o_ip_end,
    output logic   [HDR_END_W-1:0]      o_hdr_end,
    output logic   [          1:0]      o_l4_beat,
    output logic                        o_csum_check,
    output logic   [    ADJ_W-1:0]      o_csum_adj
);

  localparam int unsigned EXT_MAX = 8;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned L3_BYTES = 64;
  localparam int unsigned L4_BYTES = 60;
  localparam int unsigned EXT_FIRST = 13;
  localparam int unsigned EXT_LAST = 63;
  localparam int unsigned ROUTE_FIRST = EXT_FIRST + 2;
  localparam int unsigned ROUTE_LAST = EXT_LAST - 4;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETH_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_IPV6 = 16'h86DD;
  localparam logic [7:0] NH_HOP = 8'd0;
  localparam logic [7:0] NH_ROUTING = 8'd43;
  localparam logic [7:0] NH_FRAGMENT = 8'd44;
  localparam logic [7:0] NH_DEST = 8'd60;
  localparam logic [7:0] ROUTE_SOURCE = 8'd0;
  localparam logic [7:0] ROUTE_HOME = 8'd2;
  localparam logic [7:0] ROUTE_SEGMENT = 8'd4;

  function automatic logic is_ext(input logic [7:0] nh);
    return nh == NH_HOP || nh == NH_ROUTING || nh == NH_DEST;
  endfunction

  // Stage 1 registers
  logic valid1_r;
  logic [WIN_BYTES-1:0][7:0] win1_r;
  logic [IP_END_W-1:0] ip_end1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
    win1_r    <= i_window;
    ip_end1_r <= i_ip_end;
  end

  // Layer 2
  logic [1:0] vlan_count;
  logic [11:0] vid;
  logic [15:0] ethertype;
  logic [4:0] l3_start;
  logic [L3_BYTES-1:0][7:0] l3;

  always_comb begin
    logic tag_outer;
    logic tag_inner;
    tag_outer = {win1_r[12], win1_r[13]} == TPID_CTAG || {win1_r[12], win1_r[13]} == TPID_STAG;
    tag_inner = tag_outer && {win1_r[16], win1_r[17]} == TPID_CTAG;
    vid = tag_outer ? {win1_r[14][3:0], win1_r[15]} : 12'd0;
    if (tag_inner) begin
      vlan_count = 2'd2;
      ethertype = {win1_r[20], win1_r[21]};
      l3_start = 5'd22;
      l3 = win1_r[22+:L3_BYTES];
    end else if (tag_outer) begin
      vlan_count = 2'd1;
      ethertype = {win1_r[16], win1_r[17]};
      l3_start = 5'd18;
      l3 = win1_r[18+:L3_BYTES];
    end else begin
      vlan_count = 2'd0;
      ethertype = {win1_r[12], win1_r[13]};
      l3_start = 5'd14;
      l3 = win1_r[14+:L3_BYTES];
    end
  end

  // Layer 3 base header
  logic is_v4;
  logic is_v6;
  logic ethertype_err;
  logic version_err;
  logic l3_ok;
  logic ihl_err;
  logic [6:0] ip_hdr_len;
  logic ip_len_err4;
  logic frag4;
  logic [127:0] src_addr;
  logic [127:0] dst_addr;

  always_comb begin
    logic [15:0] total_len;
    is_v4 = ethertype == ETH_IPV4;
    is_v6 = ethertype == ETH_IPV6;
    ethertype_err = !is_v4 && !is_v6;
    version_err = (is_v4 && l3[0][7:4] != 4'd4) || (is_v6 && l3[0][7:4] != 4'd6);
    l3_ok = !ethertype_err && !version_err;
    ihl_err = is_v4 && l3[0][3:0] < 4'd5;
    ip_hdr_len = (l3[0][3:0] < 4'd5) ? 7'd20 : {1'b0, l3[0][3:0], 2'b00};
    total_len = {l3[2], l3[3]};
    ip_len_err4 = total_len < 16'(ip_hdr_len);
    frag4 = l3[6][5] || {l3[6][4:0], l3[7]} != 13'd0;
    if (is_v4) begin
      src_addr = {96'b0, l3[12], l3[13], l3[14], l3[15]};
      dst_addr = {96'b0, l3[16], l3[17], l3[18], l3[19]};
    end else begin
      for (int i = 0; i < 16; i++) begin
        src_addr[127-8*i-:8] = l3[8+i];
        dst_addr[127-8*i-:8] = l3[24+i];
      end
    end
  end

  // IPv6 extension walk, in 4-byte units of the window (header at 4u+2), first half
  logic [EXT_LAST:EXT_FIRST][9:0] ext_next;
  logic [EXT_LAST:EXT_FIRST][7:0] ext_nh;
  logic [5:0] walk_unit;
  logic [7:0] walk_nh;
  logic walk_done;
  logic walk_chain;
  logic [HDR_END_W-1:0] walk_stop;
  logic [EXT_LAST:EXT_FIRST] route_final;
  logic [EXT_LAST:EXT_FIRST][5:0] route_unit;
  logic walk_route;
  logic [5:0] walk_route_unit;

  always_comb begin
    logic [9:0] next;
    for (int u = EXT_FIRST; u <= EXT_LAST; u++) begin
      ext_nh[u]   = win1_r[4*u+2];
      ext_next[u] = 10'(u) + {1'b0, win1_r[4*u+3], 1'b0} + 10'd2;
    end

    // A routing header at unit u names the final destination when segments are left. Type 0 and 2
    // carry it in their last whole address, type 4 in Segment List[0]. Units 62 and 63 cannot hold
    // a routing header that the walk steps past.
    route_final = '0;
    route_unit  = '0;
    for (int u = EXT_FIRST; u <= EXT_LAST - 2; u++) begin
      route_final[u] = win1_r[4*u+5] != 8'd0 && win1_r[4*u+3] >= 8'd2 &&
          (win1_r[4*u+4] == ROUTE_SOURCE || win1_r[4*u+4] == ROUTE_HOME ||
           win1_r[4*u+4] == ROUTE_SEGMENT);
      route_unit[u] = (win1_r[4*u+4] == ROUTE_SEGMENT) ? 6'(u + 2) :
          6'(u - 2) + {win1_r[4*u+3][4:1], 2'b00};
    end

    walk_unit = 6'((l3_start + 5'd6) >> 2) + 6'd8;
    walk_nh = l3[6];
    walk_chain = 1'b0;
    walk_stop = '0;
    walk_done = !(is_v6 && l3_ok);
    walk_route = 1'b0;
    walk_route_unit = '0;
    next = '0;
    for (int s = 0; s < int'(EXT_MAX / 2); s++) begin
      if (!walk_done) begin
        if (is_ext(walk_nh)) begin
          next = ext_next[walk_unit];
          if (next > 10'(EXT_LAST)) begin
            walk_chain = 1'b1;
            walk_stop  = {next, 2'b10};
            walk_done  = 1'b1;
          end else begin
            if (walk_nh == NH_ROUTING && route_final[walk_unit]) begin
              walk_route = 1'b1;
              walk_route_unit = route_unit[walk_unit];
            end
            walk_nh   = ext_nh[walk_unit];
            walk_unit = next[5:0];
          end
        end else begin
          walk_done = 1'b1;
        end
      end
    end
  end

  // IPv4 header checksum, started here
  logic [29:0][15:0] ip_words;
  logic [SUM_W-1:0] ip_sum;

  always_comb begin
    for (int w = 0; w < 30; w++) begin
      ip_words[w] = (w < 2 * int'(l3[0][3:0])) ? {l3[2*w], l3[2*w+1]} : 16'd0;
    end
  end

  mly_parse_sum #(
      .WORDS(30)
  ) u_ip_sum (
      .i_clk  (i_clk),
      .i_words(ip_words),
      .o_sum  (ip_sum)
  );

  // Stage 2 registers
  logic valid2_r;
  logic [WIN_BYTES-1:0][7:0] win2_r;
  logic [IP_END_W-1:0] ip_end2_r;
  pdesc_t desc2_r;
  logic [4:0] l3_start2_r;
  logic [6:0] ip_hdr_len2_r;
  logic [7:0] proto4_2_r;
  logic is_v4_2_r;
  logic l3_ok2_r;
  logic ethertype_err2_r;
  logic version_err2_r;
  logic ihl_err2_r;
  logic ip_len_err2_r;
  logic frag4_2_r;
  logic [EXT_LAST:EXT_FIRST][9:0] ext_next2_r;
  logic [EXT_LAST:EXT_FIRST][7:0] ext_nh2_r;
  logic [5:0] walk_unit2_r;
  logic [7:0] walk_nh2_r;
  logic walk_done2_r;
  logic walk_chain2_r;
  logic [HDR_END_W-1:0] walk_stop2_r;
  logic [EXT_LAST:EXT_FIRST] route_final2_r;
  logic [EXT_LAST:EXT_FIRST][5:0] route_unit2_r;
  logic walk_route2_r;
  logic [5:0] walk_route_unit2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
    win2_r <= win1_r;
    ip_end2_r <= ip_end1_r;
    desc2_r <= '0;
    desc2_r.vlan_count <= vlan_count;
    desc2_r.vid <= vid;
    if (l3_ok) begin
      desc2_r.ipv6 <= is_v6;
      desc2_r.src_addr <= src_addr;
      desc2_r.dst_addr <= dst_addr;
    end
    l3_start2_r <= l3_start;
    ip_hdr_len2_r <= ip_hdr_len;
    proto4_2_r <= l3[9];
    is_v4_2_r <= is_v4;
    l3_ok2_r <= l3_ok;
    ethertype_err2_r <= ethertype_err;
    version_err2_r <= version_err;
    ihl_err2_r <= l3_ok && ihl_err;
    ip_len_err2_r <= l3_ok && is_v4 && ip_len_err4;
    frag4_2_r <= frag4;
    ext_next2_r <= ext_next;
    ext_nh2_r <= ext_nh;
    walk_unit2_r <= walk_unit;
    walk_nh2_r <= walk_nh;
    walk_done2_r <= walk_done;
    walk_chain2_r <= walk_chain;
    walk_stop2_r <= walk_stop;
    route_final2_r <= route_final;
    route_unit2_r <= route_unit;
    walk_route2_r <= walk_route;
    walk_route_unit2_r <= walk_route_unit;
  end

  // IPv6 extension walk, second half
  logic [5:0] walk_unit2;
  logic [7:0] walk_nh2;
  logic walk_chain2;
  logic [HDR_END_W-1:0] walk_stop2;
  logic walk_route2;
  logic [5:0] walk_route_unit2;

  always_comb begin
    logic done;
    logic [9:0] next;
    walk_unit2 = walk_unit2_r;
    walk_nh2 = walk_nh2_r;
    walk_chain2 = walk_chain2_r;
    walk_stop2 = walk_stop2_r;
    walk_route2 = walk_route2_r;
    walk_route_unit2 = walk_route_unit2_r;
    done = walk_done2_r;
    next = '0;
    for (int s = 0; s < int'(EXT_MAX / 2); s++) begin
      if (!done) begin
        if (is_ext(walk_nh2)) begin
          next = ext_next2_r[walk_unit2];
          if (next > 10'(EXT_LAST)) begin
            walk_chain2 = 1'b1;
            walk_stop2 = {next, 2'b10};
            done = 1'b1;
          end else begin
            if (walk_nh2 == NH_ROUTING && route_final2_r[walk_unit2]) begin
              walk_route2 = 1'b1;
              walk_route_unit2 = route_unit2_r[walk_unit2];
            end
            walk_nh2   = ext_nh2_r[walk_unit2];
            walk_unit2 = next[5:0];
          end
        end else begin
          done = 1'b1;
        end
      end
    end
    if (!done && is_ext(walk_nh2)) begin
      walk_chain2 = 1'b1;
      walk_stop2  = HDR_END_W'({walk_unit2, 2'b10});
    end
  end

  // Stage 3 registers
  logic valid3_r;
  logic [WIN_BYTES-1:0][7:0] win3_r;
  logic [IP_END_W-1:0] ip_end3_r;
  pdesc_t desc3_r;
  logic l3_ok3_r;
  logic ethertype_err3_r;
  logic version_err3_r;
  logic ihl_err3_r;
  logic ip_len_err3_r;
  logic frag3_r;
  logic chain3_r;
  logic is_v4_3_r;
  logic [7:0] l4_off3_r;
  logic [HDR_END_W-1:0] l3_end3_r;
  logic l4_cand3_r;
  logic route3_r;
  logic [5:0] route_unit3_r;

  always_ff @(posedge i_clk) begin
    logic [7:0] proto;
    logic [7:0] l4_off;
    logic frag;
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
    proto  = is_v4_2_r ? proto4_2_r : walk_nh2;
    l4_off = is_v4_2_r ? 8'(l3_start2_r) + 8'(ip_hdr_len2_r) : {walk_unit2, 2'b10};
    frag   = is_v4_2_r ? frag4_2_r : (walk_nh2 == NH_FRAGMENT && !walk_chain2);
    win3_r <= win2_r;
    ip_end3_r <= ip_end2_r;
    desc3_r <= desc2_r;
    if (l3_ok2_r) begin
      desc3_r.proto <= proto;
      desc3_r.l4_offset <= walk_chain2 ? '0 : FLEN_W'(l4_off);
    end
    l3_ok3_r <= l3_ok2_r;
    ethertype_err3_r <= ethertype_err2_r;
    version_err3_r <= version_err2_r;
    ihl_err3_r <= ihl_err2_r;
    ip_len_err3_r <= ip_len_err2_r;
    frag3_r <= l3_ok2_r && frag;
    chain3_r <= l3_ok2_r && walk_chain2;
    is_v4_3_r <= is_v4_2_r;
    l4_off3_r <= l4_off;
    if (ethertype_err2_r) begin
      l3_end3_r <= HDR_END_W'(l3_start2_r);
    end else if (version_err2_r) begin
      l3_end3_r <= HDR_END_W'(l3_start2_r) + (is_v4_2_r ? HDR_END_W'(20) : HDR_END_W'(40));
    end else if (walk_chain2) begin
      l3_end3_r <= walk_stop2;
    end else begin
      l3_end3_r <= HDR_END_W'(l4_off);
    end
    l4_cand3_r <= l3_ok2_r && !walk_chain2 && !frag && (proto == PROTO_TCP || proto == PROTO_UDP);
    route3_r <= walk_route2;
    route_unit3_r <= walk_route_unit2;
  end

  // Final destination of a routing header with segments left
  logic [15:0][7:0] final_dst;

  always_comb begin
    final_dst = '0;
    for (int u = ROUTE_FIRST; u <= ROUTE_LAST; u++) begin
      if (route_unit3_r == 6'(u)) begin
        final_dst = win3_r[4*u+2+:16];
      end
    end
  end

  // Layer 4 header
  /* verilator lint_off UNUSEDSIGNAL */
  // The TCP checksum and urgent pointer bytes are only summed, never read as fields
  logic [L4_BYTES-1:0][7:0] l4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_tcp;
  logic is_udp;
  logic [3:0] doff;
  logic [6:0] l4_hdr_len;
  logic [8:0] l4_end;
  logic chain_l4;
  logic l4_ok;
  logic signed [IP_END_W+1:0] l4_len;
  logic [5:0] opt_len;
  pdesc_t desc3;
  logic [HDR_END_W-1:0] hdr_end3;
  logic doff_err3;
  logic udp_len_err3;
  logic ip_len_err3;
  logic csum_check3;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first 60 bytes of the shifted window hold the L4 header
    logic [WIN_BYTES-1:0][7:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    // Every L4 offset is 2 modulo 4, so the variable part of the shift moves whole 4-byte units
    shifted = (win3_r >> 16) >> {l4_off3_r[7:2], 5'b00000};
    l4 = shifted[L4_BYTES-1:0];
    is_tcp = desc3_r.proto == PROTO_TCP;
    is_udp = desc3_r.proto == PROTO_UDP;
    doff = l4[12][7:4];
    l4_hdr_len = !is_tcp ? 7'd8 : (doff < 4'd5) ? 7'd20 : {1'b0, doff, 2'b00};
    l4_end = 9'(l4_off3_r) + 9'(l4_hdr_len);
    chain_l4 = l4_cand3_r && l4_end > 9'(WIN_BYTES);
    l4_ok = l4_cand3_r && !chain_l4;
    l4_len = $signed({2'b00, ip_end3_r}) - $signed((IP_END_W + 2)'(l4_off3_r));
    opt_len = (l4_ok && is_tcp && doff >= 4'd5) ? {doff, 2'b00} - 6'd20 : 6'd0;

    desc3 = desc3_r;
    if (route3_r) begin
      for (int i = 0; i < 16; i++) begin
        desc3.dst_addr[127-8*i-:8] = final_dst[i];
      end
    end
    if (chain_l4) begin
      desc3.l4_offset = '0;
    end
    if (l4_ok) begin
      desc3.sport = {l4[0], l4[1]};
      desc3.dport = {l4[2], l4[3]};
      desc3.pl_offset = FLEN_W'(l4_end);
      if ($signed({2'b00, ip_end3_r}) > $signed((IP_END_W + 2)'(l4_end))) begin
        desc3.pl_len = 16'(ip_end3_r - IP_END_W'(l4_end));
      end
      if (is_tcp) begin
        desc3.seq = {l4[4], l4[5], l4[6], l4[7]};
        desc3.ack = {l4[8], l4[9], l4[10], l4[11]};
        desc3.flags = l4[13];
        desc3.window = {l4[14], l4[15]};
      end
    end

    hdr_end3 = l3_end3_r + (l4_cand3_r ? HDR_END_W'(l4_hdr_len) : '0);
    ip_len_err3 = ip_len_err3_r || (l3_ok3_r && !is_v4_3_r && !chain3_r && l4_len < 0);
    doff_err3 = l4_ok && is_tcp &&
        (doff < 4'd5 || $signed((IP_END_W + 2)'({doff, 2'b00})) > l4_len);
    udp_len_err3 = l4_ok && is_udp &&
        (l4_len < 0 || l4_len != $signed((IP_END_W + 2)'({l4[4], l4[5]})));
    csum_check3 = l4_ok && !(is_udp && is_v4_3_r && {l4[6], l4[7]} == 16'd0);
  end

  // TCP options
  tcp_opts_t opts;
  logic opt_err;

  mly_parse_tcpopt u_tcpopt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid3_r),
      .i_bytes (l4[L4_BYTES-1:20]),
      .i_length(opt_len),
      .o_opts  (opts),
      .o_error (opt_err)
  );

  // Checksum parts known from the headers. The words in front of the L4 header are inverted, which
  // subtracts them in one's-complement arithmetic, so both trees simply add.
  logic [31:0][15:0] front_words;
  logic [17:0][15:0] pseudo_words;
  logic [SUM_W-1:0] front_sum;
  logic [SUM_W-1:0] pseudo_sum;

  always_comb begin
    logic [63:0][7:0] beat;
    beat = win3_r[64*l4_off3_r[7:6]+:64];
    for (int w = 0; w < 32; w++) begin
      front_words[w] = (5'(w) < l4_off3_r[5:1]) ? ~{beat[2*w], beat[2*w+1]} : 16'd0;
    end
    for (int w = 0; w < 8; w++) begin
      pseudo_words[w] = desc3_r.src_addr[127-16*w-:16];
      pseudo_words[8+w] = desc3.dst_addr[127-16*w-:16];
    end
    pseudo_words[16] = {8'd0, desc3_r.proto};
    pseudo_words[17] = l4_len[15:0];
  end

  mly_parse_sum #(
      .WORDS(32)
  ) u_front_sum (
      .i_clk  (i_clk),
      .i_words(front_words),
      .o_sum  (front_sum)
  );

  mly_parse_sum #(
      .WORDS(18)
  ) u_pseudo_sum (
      .i_clk  (i_clk),
      .i_words(pseudo_words),
      .o_sum  (pseudo_sum)
  );

  // Stages 4 to 6 carry the fields
  logic [6:4] valid_r;
  pdesc_t desc_r[6:4];
  logic [NUM_PERR-1:0] flags_r[6:4];
  logic [6:4] ip_valid_r;
  logic [IP_END_W-1:0] ip_end_r[6:4];
  logic [HDR_END_W-1:0] hdr_end_r[6:4];
  logic [1:0] l4_beat_r[6:4];
  logic [6:4] csum_check_r;
  logic [6:4] is_v4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[5:4], valid3_r};
    end
    desc_r[4] <= desc3;
    flags_r[4] <= '0;
    flags_r[4][PERR_ETHERTYPE] <= ethertype_err3_r;
    flags_r[4][PERR_IP_VERSION] <= version_err3_r;
    flags_r[4][PERR_IHL] <= ihl_err3_r;
    flags_r[4][PERR_IP_LEN] <= ip_len_err3;
    flags_r[4][PERR_FRAGMENT] <= frag3_r;
    flags_r[4][PERR_CHAIN] <= chain3_r || chain_l4;
    flags_r[4][PERR_TCP_DOFF] <= doff_err3;
    flags_r[4][PERR_UDP_LEN] <= udp_len_err3;
    flags_r[4][PERR_PROTO] <= l3_ok3_r && !chain3_r && !frag3_r && !is_tcp && !is_udp;
    ip_valid_r[4] <= l3_ok3_r;
    ip_end_r[4] <= ip_end3_r;
    hdr_end_r[4] <= hdr_end3;
    l4_beat_r[4] <= l4_off3_r[7:6];
    csum_check_r[4] <= csum_check3;
    is_v4_r[4] <= l3_ok3_r && is_v4_3_r;
    for (int s = 5; s <= 6; s++) begin
      desc_r[s] <= desc_r[s-1];
      flags_r[s] <= flags_r[s-1];
      ip_valid_r[s] <= ip_valid_r[s-1];
      ip_end_r[s] <= ip_end_r[s-1];
      hdr_end_r[s] <= hdr_end_r[s-1];
      l4_beat_r[s] <= l4_beat_r[s-1];
      csum_check_r[s] <= csum_check_r[s-1];
      is_v4_r[s] <= is_v4_r[s-1];
    end
    // The IPv4 header sum leaves its tree in stage 4
    if (is_v4_r[4]) begin
      logic [16:0] folded;
      folded = 17'(ip_sum[15:0]) + 17'(ip_sum[SUM_W-1:16]);
      flags_r[5][PERR_IP_CSUM] <= folded != 17'h0 && folded != 17'h0ffff;
    end
  end

  // Stage 7 holds the result
  logic valid7_r;
  pdesc_t desc7_r;
  logic [NUM_PERR-1:0] flags7_r;
  logic ip_valid7_r;
  logic [IP_END_W-1:0] ip_end7_r;
  logic [HDR_END_W-1:0] hdr_end7_r;
  logic [1:0] l4_beat7_r;
  logic csum_check7_r;
  logic [ADJ_W-1:0] adj7_r;

  always_ff @(posedge i_clk) begin
    logic [SUM_W:0] adj;
    if (!i_rst_n) begin
      valid7_r <= 1'b0;
    end else begin
      valid7_r <= valid_r[6];
    end
    adj = (SUM_W + 1)'(pseudo_sum) + (SUM_W + 1)'(front_sum);
    if (valid_r[6]) begin
      desc7_r <= desc_r[6];
      desc7_r.opts <= opts;
      flags7_r <= flags_r[6];
      flags7_r[PERR_TCP_OPT] <= opt_err;
      ip_valid7_r <= ip_valid_r[6];
      ip_end7_r <= ip_end_r[6];
      hdr_end7_r <= hdr_end_r[6];
      l4_beat7_r <= l4_beat_r[6];
      csum_check7_r <= csum_check_r[6];
      adj7_r <= ADJ_W'(adj[15:0]) + ADJ_W'(adj[SUM_W:16]);
    end
  end

  assign o_valid = valid7_r;
  assign o_desc = desc7_r;
  assign o_flags = flags7_r;
  assign o_ip_valid = ip_valid7_r;
  assign o_ip_end = ip_end7_r;
  assign o_hdr_end = hdr_end7_r;
  assign o_l4_beat = l4_beat7_r;
  assign o_csum_check = csum_check7_r;
  assign o_csum_adj = adj7_r;

`ifndef SYNTHESIS
  a_l4_inside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid7_r && desc7_r.pl_offset != '0 |-> desc7_r.pl_offset <= FLEN_W'(WIN_BYTES));
  a_l4_offset_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid3_r |-> l4_off3_r[1:0] == 2'b10);
  a_final_dst_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid3_r && route3_r |-> route_unit3_r >= 6'(ROUTE_FIRST) && route_unit3_r <= 6'(ROUTE_LAST));
  a_options_tcp_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid7_r && desc7_r.proto != PROTO_TCP |-> desc7_r.opts == '0);
`endif

endmodule
