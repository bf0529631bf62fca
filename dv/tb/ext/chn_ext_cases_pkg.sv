package chn_ext_cases_pkg;

  import chn_frame_pkg::*;

  localparam int unsigned KEY_WIDTH = 308;
  localparam int unsigned PORT_WIDTH = 10;

  localparam logic [2:0] CLASS_NONE = 3'd0;
  localparam logic [2:0] CLASS_TRUNCATED = 3'd1;
  localparam logic [2:0] CLASS_BAD_VERSION = 3'd2;
  localparam logic [2:0] CLASS_BAD_IHL = 3'd3;
  localparam logic [2:0] CLASS_LENGTH_MISMATCH = 3'd4;
  localparam logic [2:0] CLASS_CHAIN_PAST_WINDOW = 3'd5;
  localparam logic [2:0] CLASS_NON_FIRST_FRAGMENT = 3'd6;
  localparam logic [2:0] CLASS_NOT_IP = 3'd7;

  localparam logic [1:0] FAMILY_NONE = 2'd0;
  localparam logic [1:0] FAMILY_IPV4 = 2'd1;
  localparam logic [1:0] FAMILY_IPV6 = 2'd2;

  localparam logic [ADDR_WIDTH-1:0] IPV6_SRC = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
  localparam logic [ADDR_WIDTH-1:0] IPV6_DST = 128'hFE80_0000_0000_0000_0211_22FF_FE33_4455;

  // A directed frame with the key fields worked out by hand from the interface specification.
  class chn_ext_case;
    string name;
    chn_frame frame;
    logic [PORT_WIDTH-1:0] in_port;
    logic [2:0] hand_class;
    logic [1:0] hand_family;
    bit hand_addr_kept;
    logic [7:0] hand_protocol;
    logic [15:0] hand_src_l4;
    logic [15:0] hand_dst_l4;

    function new(input string case_name, input int unsigned index);
      name = case_name;
      frame = new();
      frame.fill_seed = 32'hC0DE_0000 + index;
      in_port = PORT_WIDTH'(index * 37 + 5);
    endfunction

    function void expect_fields(input logic [2:0] exc_class, input logic [1:0] family, input bit addr_kept,
                                input logic [7:0] protocol, input logic [15:0] src_l4,
                                input logic [15:0] dst_l4);
      hand_class = exc_class;
      hand_family = family;
      hand_addr_kept = addr_kept;
      hand_protocol = protocol;
      hand_src_l4 = src_l4;
      hand_dst_l4 = dst_l4;
    endfunction

    function logic [KEY_WIDTH-1:0] hand_key();
      logic [ADDR_WIDTH-1:0] src;
      logic [ADDR_WIDTH-1:0] dst;
      src = '0;
      dst = '0;
      if (hand_addr_kept && hand_family == FAMILY_IPV4) begin
        src = {frame.src_addr[ADDR_WIDTH-1-:IPV4_ADDR_WIDTH], 96'h0};
        dst = {frame.dst_addr[ADDR_WIDTH-1-:IPV4_ADDR_WIDTH], 96'h0};
      end else if (hand_addr_kept) begin
        src = frame.src_addr;
        dst = frame.dst_addr;
      end
      return {src, dst, hand_src_l4, hand_dst_l4, hand_protocol, hand_family, in_port};
    endfunction
  endclass

  // CASE BUILDERS
  function automatic chn_ext_case ipv4_case(ref chn_ext_case cases[$], input string name, input logic [7:0] protocol);
    chn_ext_case item;
    item = new(name, cases.size());
    item.frame.ether_type = ETHERTYPE_IPV4;
    item.frame.protocol = protocol;
    item.frame.src_port = 16'hABCD;
    item.frame.dst_port = 16'h0050;
    cases.push_back(item);
    return item;
  endfunction

  function automatic chn_ext_case ipv6_case(ref chn_ext_case cases[$], input string name, input logic [7:0] protocol);
    chn_ext_case item;
    item = ipv4_case(cases, name, protocol);
    item.frame.ether_type = ETHERTYPE_IPV6;
    item.frame.src_addr = IPV6_SRC;
    item.frame.dst_addr = IPV6_DST;
    return item;
  endfunction

  function automatic void set_ext(input chn_ext_case item, input int unsigned index, input logic [7:0] ext_type,
                                  input logic [7:0] ext_len);
    item.frame.ext_type[index] = ext_type;
    item.frame.ext_len[index] = ext_len;
    if (index + 1 > item.frame.ext_count) begin
      item.frame.ext_count = index + 1;
    end
  endfunction

  // Offsets in the comments assume no tag (L3 at 14, IPv4 header end 34, IPv6 fixed header end 54).
  function automatic void build_directed(ref chn_ext_case cases[$]);
    chn_ext_case c;

    // ETHERNET
    c = ipv4_case(cases, "eth_len0", PROTO_TCP);
    c.frame.frame_len = 0;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "eth_len13", PROTO_TCP);
    c.frame.frame_len = 13;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "eth_len14_ip_header_missing", PROTO_TCP);
    c.frame.frame_len = 14;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "vlan1_len17", PROTO_TCP);
    c.frame.vlan_count = 1;
    c.frame.frame_len = 17;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "vlan1_len18", PROTO_TCP);
    c.frame.vlan_count = 1;
    c.frame.frame_len = 18;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "vlan2_len21", PROTO_TCP);
    c.frame.vlan_count = 2;
    c.frame.frame_len = 21;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "vlan2_len22", PROTO_TCP);
    c.frame.vlan_count = 2;
    c.frame.frame_len = 22;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "not_ip_arp", PROTO_TCP);
    c.frame.ether_type = 16'h0806;
    c.frame.payload_len = 28;
    c.expect_fields(CLASS_NOT_IP, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "not_ip_len14", PROTO_TCP);
    c.frame.ether_type = 16'h88CC;
    c.frame.frame_len = 14;
    c.expect_fields(CLASS_NOT_IP, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "not_ip_len13", PROTO_TCP);
    c.frame.ether_type = 16'h88CC;
    c.frame.frame_len = 13;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "vlan1_ctag_tcp", PROTO_TCP);
    c.frame.vlan_count = 1;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "vlan1_stag_udp", PROTO_UDP);
    c.frame.vlan_count = 1;
    c.frame.vlan_tpid[0] = TPID_STAG;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "vlan2_tcp", PROTO_TCP);
    c.frame.vlan_count = 2;
    c.frame.vlan_tpid[0] = TPID_STAG;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "vlan2_ipv6_udp", PROTO_UDP);
    c.frame.vlan_count = 2;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "vlan3_not_ip", PROTO_TCP);
    c.frame.vlan_count = 3;
    c.expect_fields(CLASS_NOT_IP, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "vlan3_stag_not_ip", PROTO_TCP);
    c.frame.vlan_count = 3;
    c.frame.vlan_tpid[2] = TPID_STAG;
    c.expect_fields(CLASS_NOT_IP, FAMILY_NONE, 0, 8'd0, 16'd0, 16'd0);

    // IP HEADER
    c = ipv4_case(cases, "v4_version6", PROTO_TCP);
    c.frame.ip_version = 6;
    c.expect_fields(CLASS_BAD_VERSION, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_version4", PROTO_TCP);
    c.frame.ip_version = 4;
    c.expect_fields(CLASS_BAD_VERSION, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_version5_len15", PROTO_TCP);
    c.frame.ip_version = 5;
    c.frame.frame_len = 15;
    c.expect_fields(CLASS_BAD_VERSION, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl4", PROTO_TCP);
    c.frame.ihl = 4;
    c.expect_fields(CLASS_BAD_IHL, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl0", PROTO_UDP);
    c.frame.ihl = 0;
    c.expect_fields(CLASS_BAD_IHL, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl3_len15", PROTO_TCP);
    c.frame.ihl = 3;
    c.frame.frame_len = 15;
    c.expect_fields(CLASS_BAD_IHL, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl5_tcp", PROTO_TCP);
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_ihl15_udp", PROTO_UDP);
    c.frame.ihl = 15;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_ihl15_vlan2_tcp", PROTO_TCP);
    c.frame.ihl = 15;
    c.frame.vlan_count = 2;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_len17_length_field_cut", PROTO_TCP);
    c.frame.frame_len = 17;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_len18_length_mismatch", PROTO_TCP);
    c.frame.frame_len = 18;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_len19_length_field_cut", PROTO_TCP);
    c.frame.frame_len = 19;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_len20_length_mismatch", PROTO_TCP);
    c.frame.frame_len = 20;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    // total 50 ends at 64, the frame length
    c = ipv4_case(cases, "v4_total_equals_frame", PROTO_TCP);
    c.frame.payload_len = 10;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_total_frame_plus1", PROTO_TCP);
    c.frame.payload_len = 10;
    c.frame.ip_total_len = 51;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl5_total10_len64", PROTO_TCP);
    c.frame.ip_total_len = 10;
    c.frame.frame_len = 64;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_len30_total46", PROTO_TCP);
    c.frame.ip_total_len = 46;
    c.frame.frame_len = 30;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl6_total23", 8'd47);
    c.frame.ihl = 6;
    c.frame.ip_total_len = 23;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_ihl6_total24_gre", 8'd47);
    c.frame.ihl = 6;
    c.frame.ip_total_len = 24;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, 8'd47, 16'd0, 16'd0);
    // UDP ends at 62
    c = ipv6_case(cases, "v6_payload_equals_frame", PROTO_UDP);
    c.frame.pad_to_minimum = 0;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_payload_frame_plus1", PROTO_UDP);
    c.frame.pad_to_minimum = 0;
    c.frame.ip6_payload_len = 9;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_total65535_len65535", PROTO_TCP);
    c.frame.ip_total_len = 65535;
    c.frame.frame_len = 65535;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_total65521_len65535", PROTO_TCP);
    c.frame.ip_total_len = 65521;
    c.frame.frame_len = 65535;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_payload65535_len65535", PROTO_TCP);
    c.frame.ip6_payload_len = 65535;
    c.frame.frame_len = 65535;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV6, 0, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_payload65481_len65535", PROTO_TCP);
    c.frame.ip6_payload_len = 65481;
    c.frame.frame_len = 65535;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);

    // IPV4 FRAGMENTS
    c = ipv4_case(cases, "v4_first_fragment", PROTO_UDP);
    c.frame.more_fragments = 1;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_dont_fragment", PROTO_TCP);
    c.frame.dont_fragment = 1;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_offset1", PROTO_UDP);
    c.frame.frag_offset = 1;
    c.frame.more_fragments = 1;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV4, 1, PROTO_UDP, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_offset8191_last", PROTO_TCP);
    c.frame.frag_offset = 13'h1FFF;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV4, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_offset_len_mismatch", PROTO_TCP);
    c.frame.frag_offset = 5;
    c.frame.ip_total_len = 100;
    c.expect_fields(CLASS_LENGTH_MISMATCH, FAMILY_IPV4, 0, 8'd0, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_offset_total20", PROTO_TCP);
    c.frame.frag_offset = 7;
    c.frame.ip_total_len = 20;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV4, 1, PROTO_TCP, 16'd0, 16'd0);

    // IPV6 EXTENSION WALK
    // three headers end at 86
    c = ipv6_case(cases, "v6_three_ext", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    set_ext(c, 1, EXT_ROUTING, 8'd1);
    set_ext(c, 2, EXT_DEST_OPTS, 8'd0);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_four_ext", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    set_ext(c, 1, EXT_ROUTING, 8'd1);
    set_ext(c, 2, EXT_DEST_OPTS, 8'd0);
    set_ext(c, 3, EXT_DEST_OPTS, 8'd0);
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    // the fourth header is named by the third, so no byte of it is needed
    c = ipv6_case(cases, "v6_fourth_ext_past_end", EXT_DEST_OPTS);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    set_ext(c, 1, EXT_AUTH, 8'd1);
    set_ext(c, 2, EXT_FRAGMENT, 8'd0);
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_three_ext_frag_last", PROTO_ICMPV6);
    set_ext(c, 0, EXT_DEST_OPTS, 8'd2);
    set_ext(c, 1, EXT_AUTH, 8'd4);
    set_ext(c, 2, EXT_FRAGMENT, 8'd0);
    c.frame.icmp_type = 8'd135;
    c.frame.icmp_code = 8'd7;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_ICMPV6, 16'd135, 16'd7);
    c = ipv6_case(cases, "v6_first_fragment", PROTO_UDP);
    set_ext(c, 0, EXT_FRAGMENT, 8'd0);
    c.frame.ext_more_fragments[0] = 1;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_nonfirst_fragment", PROTO_UDP);
    set_ext(c, 0, EXT_FRAGMENT, 8'd0);
    c.frame.ext_frag_offset[0] = 13'd100;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV6, 1, PROTO_UDP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_nonfirst_fragment_third", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd1);
    set_ext(c, 1, EXT_DEST_OPTS, 8'd0);
    set_ext(c, 2, EXT_FRAGMENT, 8'd0);
    c.frame.ext_frag_offset[2] = 13'd1;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_nonfirst_fragment_next_ext", PROTO_TCP);
    set_ext(c, 0, EXT_FRAGMENT, 8'd0);
    set_ext(c, 1, EXT_DEST_OPTS, 8'd0);
    c.frame.ext_frag_offset[0] = 13'h1FFF;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV6, 1, EXT_DEST_OPTS, 16'd0, 16'd0);
    // an authentication header of length 1 is 12 bytes, so TCP starts at 66
    c = ipv6_case(cases, "v6_auth_len1", PROTO_TCP);
    set_ext(c, 0, EXT_AUTH, 8'd1);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_auth_len4_udp", PROTO_UDP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    set_ext(c, 1, EXT_AUTH, 8'd4);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    // chains end at 118, 122 and 126, always 2 modulo 4
    c = ipv6_case(cases, "v6_chain_end118_tcp", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd7);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_chain_end122_tcp", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd6);
    set_ext(c, 1, EXT_AUTH, 8'd1);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv6_case(cases, "v6_chain_end126_tcp", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_chain_end126_icmpv6", PROTO_ICMPV6);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    c.frame.icmp_type = 8'd1;
    c.frame.icmp_code = 8'd4;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_ICMPV6, 16'd1, 16'd4);
    c = ipv6_case(cases, "v6_chain_end126_udp_dgram_end128", PROTO_UDP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    c.frame.ip6_payload_len = 74;
    c.frame.frame_len = 200;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, PROTO_UDP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_ext_at126_no_next", PROTO_NO_NEXT);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    set_ext(c, 1, EXT_DEST_OPTS, 8'd0);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_NO_NEXT, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_ext_at126_tcp", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    set_ext(c, 1, EXT_DEST_OPTS, 8'd0);
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    // 300-byte frames: a fragment header at 126 has its offset bytes at 128 and 129
    c = ipv6_case(cases, "v6_frag_at126_offset_at128", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    set_ext(c, 1, EXT_FRAGMENT, 8'd0);
    c.frame.payload_len = 146;
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_second_ext_at134", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd9);
    set_ext(c, 1, EXT_FRAGMENT, 8'd0);
    c.frame.payload_len = 138;
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_frag_at126_dgram_end129", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    set_ext(c, 1, EXT_FRAGMENT, 8'd0);
    c.frame.payload_len = 146;
    c.frame.ip6_payload_len = 75;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_frag_at126_dgram_end130", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd8);
    set_ext(c, 1, EXT_FRAGMENT, 8'd0);
    c.frame.payload_len = 146;
    c.frame.ip6_payload_len = 76;
    c.expect_fields(CLASS_CHAIN_PAST_WINDOW, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_frag_at122_nonfirst", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd6);
    set_ext(c, 1, EXT_AUTH, 8'd1);
    set_ext(c, 2, EXT_FRAGMENT, 8'd0);
    c.frame.ext_frag_offset[2] = 13'd9;
    c.expect_fields(CLASS_NON_FIRST_FRAGMENT, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_ext_len_byte_at_end", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    c.frame.ip6_payload_len = 1;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_ext_len_byte_inside", PROTO_TCP);
    set_ext(c, 0, EXT_HOP_BY_HOP, 8'd0);
    c.frame.ip6_payload_len = 2;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_frag_offset_byte_at_end", PROTO_UDP);
    set_ext(c, 0, EXT_FRAGMENT, 8'd0);
    c.frame.ip6_payload_len = 3;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, 8'd0, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_frag_whole_udp_cut", PROTO_UDP);
    set_ext(c, 0, EXT_FRAGMENT, 8'd0);
    c.frame.ip6_payload_len = 4;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, PROTO_UDP, 16'd0, 16'd0);

    // UPPER LAYER
    c = ipv4_case(cases, "v4_total22_udp_len64", PROTO_UDP);
    c.frame.ip_total_len = 22;
    c.frame.frame_len = 64;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 1, PROTO_UDP, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_total24_udp_len64", PROTO_UDP);
    c.frame.ip_total_len = 24;
    c.frame.frame_len = 64;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_total23_tcp", PROTO_TCP);
    c.frame.ip_total_len = 23;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_payload0_tcp", PROTO_TCP);
    c.frame.ip6_payload_len = 0;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV6, 1, PROTO_TCP, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_payload4_tcp", PROTO_TCP);
    c.frame.ip6_payload_len = 4;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_icmp", PROTO_ICMP);
    c.frame.icmp_type = 8'd3;
    c.frame.icmp_code = 8'd13;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_ICMP, 16'd3, 16'd13);
    c = ipv4_case(cases, "v4_icmp_total21", PROTO_ICMP);
    c.frame.icmp_type = 8'd11;
    c.frame.ip_total_len = 21;
    c.expect_fields(CLASS_TRUNCATED, FAMILY_IPV4, 1, PROTO_ICMP, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_icmp_total22", PROTO_ICMP);
    c.frame.icmp_type = 8'd11;
    c.frame.icmp_code = 8'd1;
    c.frame.ip_total_len = 22;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_ICMP, 16'd11, 16'd1);
    c = ipv6_case(cases, "v6_icmpv6", PROTO_ICMPV6);
    c.frame.icmp_type = 8'd128;
    c.frame.icmp_code = 8'd255;
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_ICMPV6, 16'd128, 16'd255);
    c = ipv6_case(cases, "v6_protocol1_no_l4", PROTO_ICMP);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_ICMP, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_protocol58_no_l4", PROTO_ICMPV6);
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_ICMPV6, 16'd0, 16'd0);
    c = ipv4_case(cases, "v4_gre_total20", 8'd47);
    c.frame.ip_total_len = 20;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, 8'd47, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_no_next_header", PROTO_NO_NEXT);
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_NO_NEXT, 16'd0, 16'd0);
    c = ipv6_case(cases, "v6_mapped_ipv4_tcp", PROTO_TCP);
    c.frame.src_addr = {80'h0, 16'hFFFF, 32'h0A01_0203};
    c.expect_fields(CLASS_NONE, FAMILY_IPV6, 1, PROTO_TCP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_long_frame", PROTO_UDP);
    c.frame.payload_len = 1400;
    c.in_port = 10'h3FF;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_UDP, 16'hABCD, 16'h0050);
    c = ipv4_case(cases, "v4_tcp_port0", PROTO_TCP);
    c.frame.src_port = 16'h0000;
    c.frame.dst_port = 16'hFFFF;
    c.in_port = 10'h000;
    c.expect_fields(CLASS_NONE, FAMILY_IPV4, 1, PROTO_TCP, 16'h0000, 16'hFFFF);
  endfunction

endpackage
