// Ethernet tags and IP header checks of the key extractor, three stages.
module chn_ext_ip_header
  import chn_acl_pkg::*;
  import chn_ext_pkg::*;
#(
    localparam int unsigned OUT_FIRST_BYTE = WALK1_FIRST_OFFSET
) (
    input  logic                                            clk,
    input  logic                                            valid_s1,
    input  logic                                            valid_s2,
    input  logic                                            valid_s3,
    input  logic                                            gen_s1,
    input  logic          [            HDR_DATA_W-1:0]      data_s1,
    input  chn_hdr_user_t                                   user_s1,
    output logic          [HDR_BYTES-1:OUT_FIRST_BYTE][7:0] beat_s4,
    output chn_ext_walk_t                                   walk_state_s4
);

  localparam int unsigned IP_VIEW_BYTES = IPV6_HDR_BYTES;
  localparam int unsigned ADDR_BYTES = ADDR_W / 8;
  localparam int unsigned IPV4_ADDR_BYTES = 4;
  localparam int unsigned IPV4_SRC_BYTE = 12;
  localparam int unsigned IPV4_DST_BYTE = 16;
  localparam int unsigned IPV6_SRC_BYTE = 8;
  localparam int unsigned IPV6_DST_BYTE = 24;
  localparam int unsigned IPV4_LENGTH_END = 4;  // total length ends at byte 3
  localparam int unsigned IPV6_LENGTH_END = 6;  // payload length ends at byte 5
  localparam int unsigned IP_BASE_W = 7;

  typedef struct packed {
    logic                   gen;
    logic [IN_PORT_W-1:0]   in_port;
    logic [PKT_LEN_W-1:0]   pkt_len;
    logic [TAG_COUNT_W-1:0] tag_count;
    chn_family_e            family;
  } eth_t;

  typedef struct packed {
    chn_ext_walk_t        walk;             // offset and datagram end not yet set
    logic                 short_version;    // LEN < L3 + 1
    logic                 short_length;     // length field not inside the frame
    logic                 room_negative;
    logic [PKT_LEN_W-1:0] room;             // LEN minus the fixed IP header base
    logic [IP_BASE_W-1:0] l3_start;
    logic [IP_BASE_W-1:0] ip_base;          // L3, or L3 + 40 for IPv6
    logic [3:0]           version;
    logic [3:0]           ihl;
    logic [PKT_LEN_W-1:0] length_field;
    logic                 fragment_offset;  // IPv4 fragment offset not zero
  } l3_t;

  // ---------------------------------------------------------------------------
  // ETHERNET (s1)
  // ---------------------------------------------------------------------------
  // MAC addresses are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  HDR_BYTES-1:0][7:0] frame_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        outer_tag_s1;
  logic                        inner_tag_s1;
  logic [TAG_COUNT_W-1:0]      tag_count_s1;
  logic [           15:0]      ether_type_s1;
  eth_t                        eth_s1;

  assign frame_s1 = data_s1;

  assign outer_tag_s1 = chn_ext_is_tpid({frame_s1[12], frame_s1[13]});
  assign inner_tag_s1 = chn_ext_is_tpid({frame_s1[16], frame_s1[17]});

  always_comb begin
    if (!outer_tag_s1) begin
      tag_count_s1  = TAG_COUNT_W'(0);
      ether_type_s1 = {frame_s1[12], frame_s1[13]};
    end else if (!inner_tag_s1) begin
      tag_count_s1  = TAG_COUNT_W'(1);
      ether_type_s1 = {frame_s1[16], frame_s1[17]};
    end else begin
      tag_count_s1  = TAG_COUNT_W'(2);
      ether_type_s1 = {frame_s1[20], frame_s1[21]};
    end
  end

  always_comb begin
    eth_s1 = '0;
    eth_s1.gen = gen_s1;
    eth_s1.in_port = user_s1.in_port;
    eth_s1.pkt_len = user_s1.pkt_len;
    eth_s1.tag_count = tag_count_s1;
    if (ether_type_s1 == ETHERTYPE_IPV4) begin
      eth_s1.family = FAMILY_IPV4;
    end else if (ether_type_s1 == ETHERTYPE_IPV6) begin
      eth_s1.family = FAMILY_IPV6;
    end else begin
      eth_s1.family = FAMILY_NONE;
    end
  end

  eth_t                                  eth_s2;
  logic [HDR_BYTES-1:ETH_HDR_BYTES][7:0] beat_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      eth_s2  <= eth_s1;
      beat_s2 <= frame_s1[HDR_BYTES-1:ETH_HDR_BYTES];
    end
  end

  // ---------------------------------------------------------------------------
  // L3 LIMITS AND IP FIELDS (s2)
  // ---------------------------------------------------------------------------
  logic [IP_VIEW_BYTES-1:0][7:0] ip_s2;
  logic                          ipv4_s2;
  logic                          ipv6_s2;
  logic [     OFFSET_W-1:0]      pkt_len_s2;
  logic [     OFFSET_W-1:0]      room_s2;
  logic [       ADDR_W-1:0]      ipv6_src_s2;
  logic [       ADDR_W-1:0]      ipv6_dst_s2;
  logic [       ADDR_W-1:0]      ipv4_src_s2;
  logic [       ADDR_W-1:0]      ipv4_dst_s2;
  l3_t                           l3_s2;

  assign ipv4_s2 = (eth_s2.family == FAMILY_IPV4);
  assign ipv6_s2 = (eth_s2.family == FAMILY_IPV6);
  assign pkt_len_s2 = OFFSET_W'(eth_s2.pkt_len);

  // IP header view from L3
  always_comb begin
    unique case (eth_s2.tag_count)
      TAG_COUNT_W'(1): ip_s2 = beat_s2[ETH_HDR_BYTES+VLAN_TAG_BYTES+:IP_VIEW_BYTES];
      TAG_COUNT_W'(2): ip_s2 = beat_s2[ETH_HDR_BYTES+2*VLAN_TAG_BYTES+:IP_VIEW_BYTES];
      default: ip_s2 = beat_s2[ETH_HDR_BYTES+:IP_VIEW_BYTES];
    endcase
  end

  // Addresses, first byte on the wire most significant
  always_comb begin
    ipv4_src_s2 = '0;
    ipv4_dst_s2 = '0;
    for (int unsigned index = 0; index < ADDR_BYTES; index++) begin
      ipv6_src_s2[ADDR_W-1-8*index-:8] = ip_s2[IPV6_SRC_BYTE+index];
      ipv6_dst_s2[ADDR_W-1-8*index-:8] = ip_s2[IPV6_DST_BYTE+index];
    end
    for (int unsigned index = 0; index < IPV4_ADDR_BYTES; index++) begin
      ipv4_src_s2[ADDR_W-1-8*index-:8] = ip_s2[IPV4_SRC_BYTE+index];
      ipv4_dst_s2[ADDR_W-1-8*index-:8] = ip_s2[IPV4_DST_BYTE+index];
    end
  end

  // The room left after the fixed header is taken here so that the next stage
  // compares the length field with it directly instead of adding first.
  always_comb begin
    l3_s2 = '0;
    l3_s2.walk.gen = eth_s2.gen;
    l3_s2.walk.in_port = eth_s2.in_port;
    l3_s2.walk.family = eth_s2.family;
    l3_s2.l3_start = IP_BASE_W'(ETH_HDR_BYTES) + IP_BASE_W'({eth_s2.tag_count, 2'b00});
    l3_s2.ip_base = ipv6_s2 ? l3_s2.l3_start + IP_BASE_W'(IPV6_HDR_BYTES) : l3_s2.l3_start;
    l3_s2.short_version = pkt_len_s2 < OFFSET_W'(l3_s2.l3_start) + OFFSET_W'(1);
    l3_s2.short_length = pkt_len_s2
        < OFFSET_W'(l3_s2.l3_start) + OFFSET_W'(ipv6_s2 ? IPV6_LENGTH_END : IPV4_LENGTH_END);
    room_s2 = pkt_len_s2 - OFFSET_W'(l3_s2.ip_base);
    l3_s2.room_negative = room_s2[OFFSET_W-1];
    l3_s2.room = room_s2[PKT_LEN_W-1:0];

    l3_s2.version = ip_s2[0][7:4];
    l3_s2.ihl = ip_s2[0][3:0];
    l3_s2.fragment_offset = ({ip_s2[6][4:0], ip_s2[7]} != '0);
    if (ipv4_s2) begin
      l3_s2.length_field = {ip_s2[2], ip_s2[3]};
      l3_s2.walk.next_header = ip_s2[9];
      l3_s2.walk.src_addr = ipv4_src_s2;
      l3_s2.walk.dst_addr = ipv4_dst_s2;
    end else begin
      l3_s2.length_field = {ip_s2[4], ip_s2[5]};
      l3_s2.walk.next_header = ip_s2[6];
      l3_s2.walk.src_addr = ipv6_src_s2;
      l3_s2.walk.dst_addr = ipv6_dst_s2;
    end

    if (pkt_len_s2 < OFFSET_W'(l3_s2.l3_start)) begin
      l3_s2.walk.exc_class = EXC_TRUNCATED;
      l3_s2.walk.keep = KEEP_NONE;
    end else if (!ipv4_s2 && !ipv6_s2) begin
      l3_s2.walk.exc_class = EXC_NOT_IP;
      l3_s2.walk.keep = KEEP_NONE;
    end else begin
      l3_s2.walk.exc_class = EXC_NONE;
      l3_s2.walk.keep = KEEP_PROTOCOL;
    end
  end

  l3_t                                    l3_s3;
  logic [HDR_BYTES-1:OUT_FIRST_BYTE][7:0] beat_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      l3_s3   <= l3_s2;
      beat_s3 <= beat_s2[HDR_BYTES-1:OUT_FIRST_BYTE];
    end
  end

  // ---------------------------------------------------------------------------
  // IP HEADER CHECKS (s3)
  // ---------------------------------------------------------------------------
  logic          ipv4_s3;
  logic          version_bad_s3;
  logic          ihl_bad_s3;
  logic          length_bad_s3;
  chn_ext_walk_t walk_s3;

  assign ipv4_s3 = (l3_s3.walk.family == FAMILY_IPV4);
  assign version_bad_s3 = (l3_s3.version != (ipv4_s3 ? IP_VERSION_4 : IP_VERSION_6));
  assign ihl_bad_s3 = ipv4_s3 && (l3_s3.ihl < IPV4_MIN_IHL);
  assign length_bad_s3 = l3_s3.room_negative || (l3_s3.length_field > l3_s3.room)
      || (ipv4_s3 && (l3_s3.length_field < PKT_LEN_W'({l3_s3.ihl, 2'b00})));

  always_comb begin
    walk_s3 = l3_s3.walk;
    walk_s3.datagram_end = OFFSET_W'(l3_s3.ip_base) + OFFSET_W'(l3_s3.length_field);
    if (ipv4_s3) begin
      walk_s3.offset = OFFSET_W'(l3_s3.l3_start) + OFFSET_W'({l3_s3.ihl, 2'b00});
    end else begin
      walk_s3.offset = OFFSET_W'(l3_s3.ip_base);
    end

    if (l3_s3.walk.exc_class == EXC_NONE) begin
      if (l3_s3.short_version) begin
        walk_s3.exc_class = EXC_TRUNCATED;
        walk_s3.keep = KEEP_FAMILY;
      end else if (version_bad_s3) begin
        walk_s3.exc_class = EXC_BAD_VER;
        walk_s3.keep = KEEP_FAMILY;
      end else if (ihl_bad_s3) begin
        walk_s3.exc_class = EXC_BAD_IHL;
        walk_s3.keep = KEEP_FAMILY;
      end else if (l3_s3.short_length) begin
        walk_s3.exc_class = EXC_TRUNCATED;
        walk_s3.keep = KEEP_FAMILY;
      end else if (length_bad_s3) begin
        walk_s3.exc_class = EXC_LEN_MISM;
        walk_s3.keep = KEEP_FAMILY;
      end else if (ipv4_s3 && l3_s3.fragment_offset) begin
        walk_s3.exc_class = EXC_FRAGMENT;
        walk_s3.keep = KEEP_PROTOCOL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      walk_state_s4 <= walk_s3;
      beat_s4 <= beat_s3;
    end
  end

endmodule
