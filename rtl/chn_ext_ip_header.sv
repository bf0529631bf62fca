// Ethernet tags and IP header checks of the key extractor, two stages.
module chn_ext_ip_header
  import chn_acl_pkg::*;
  import chn_ext_pkg::*;
#(
    localparam int unsigned OUT_FIRST_BYTE = WALK1_FIRST_OFFSET
) (
    input  logic                                            clk,
    input  logic                                            valid_s1,
    input  logic                                            valid_s2,
    input  logic                                            gen_s1,
    input  logic          [            HDR_DATA_W-1:0]      data_s1,
    input  chn_hdr_user_t                                   user_s1,
    output logic          [HDR_BYTES-1:OUT_FIRST_BYTE][7:0] beat_s3,
    output chn_ext_walk_t                                   walk_state_s3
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
    logic [TAG_COUNT_W-1:0] tag_count;
    chn_family_e            family;
    chn_exc_e               exc_class;
    chn_ext_keep_e          keep;
    logic                   short_version;  // LEN < L3 + 1
    logic                   short_length;   // length field not inside the frame
    logic                   room_negative;
    logic [PKT_LEN_W-1:0]   room;           // LEN minus the fixed IP header base
    logic [IP_BASE_W-1:0]   ip_base;        // L3, or L3 + 40 for IPv6
  } eth_t;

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
  logic [  IP_BASE_W-1:0]      l3_start_s1;
  logic                        ipv4_s1;
  logic                        ipv6_s1;
  logic [  PKT_LEN_W-1:0]      pkt_len_s1;
  logic [   OFFSET_W-1:0]      room_s1;
  eth_t                        eth_s1;

  assign frame_s1 = data_s1;
  assign pkt_len_s1 = user_s1.pkt_len;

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

  assign l3_start_s1 = IP_BASE_W'(ETH_HDR_BYTES) + IP_BASE_W'({tag_count_s1, 2'b00});
  assign ipv4_s1 = (ether_type_s1 == ETHERTYPE_IPV4);
  assign ipv6_s1 = (ether_type_s1 == ETHERTYPE_IPV6);

  // Length limits of the IP header checks
  // The room left after the fixed header is taken here so that the next stage
  // compares the length field with it directly instead of adding first.
  always_comb begin
    eth_s1 = '0;
    eth_s1.gen = gen_s1;
    eth_s1.in_port = user_s1.in_port;
    eth_s1.tag_count = tag_count_s1;
    eth_s1.family = ipv4_s1 ? FAMILY_IPV4 : (ipv6_s1 ? FAMILY_IPV6 : FAMILY_NONE);
    eth_s1.ip_base = ipv6_s1 ? l3_start_s1 + IP_BASE_W'(IPV6_HDR_BYTES) : l3_start_s1;
    eth_s1.short_version = {1'b0, pkt_len_s1} < OFFSET_W'(l3_start_s1) + OFFSET_W'(1);
    eth_s1.short_length = {1'b0, pkt_len_s1}
        < OFFSET_W'(l3_start_s1) + OFFSET_W'(ipv6_s1 ? IPV6_LENGTH_END : IPV4_LENGTH_END);
    room_s1 = {1'b0, pkt_len_s1} - OFFSET_W'(eth_s1.ip_base);
    eth_s1.room_negative = room_s1[OFFSET_W-1];
    eth_s1.room = room_s1[PKT_LEN_W-1:0];

    if ({1'b0, pkt_len_s1} < OFFSET_W'(l3_start_s1)) begin
      eth_s1.exc_class = EXC_TRUNCATED;
      eth_s1.keep = KEEP_NONE;
    end else if (!ipv4_s1 && !ipv6_s1) begin
      eth_s1.exc_class = EXC_NOT_IP;
      eth_s1.keep = KEEP_NONE;
    end else begin
      eth_s1.exc_class = EXC_NONE;
      eth_s1.keep = KEEP_PROTOCOL;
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
  // IP HEADER (s2)
  // ---------------------------------------------------------------------------
  logic          [IP_VIEW_BYTES-1:0][7:0] ip_s2;
  logic                                   ipv4_s2;
  logic          [              3:0]      version_s2;
  logic          [              3:0]      ihl_s2;
  logic          [    PKT_LEN_W-1:0]      length_field_s2;
  logic          [             12:0]      fragment_offset_s2;
  logic                                   version_bad_s2;
  logic                                   ihl_bad_s2;
  logic                                   length_bad_s2;
  logic          [       ADDR_W-1:0]      ipv6_src_s2;
  logic          [       ADDR_W-1:0]      ipv6_dst_s2;
  logic          [       ADDR_W-1:0]      ipv4_src_s2;
  logic          [       ADDR_W-1:0]      ipv4_dst_s2;
  logic          [    IP_BASE_W-1:0]      l3_start_s2;
  chn_ext_walk_t                          walk_s2;

  // IP header view from L3
  always_comb begin
    unique case (eth_s2.tag_count)
      TAG_COUNT_W'(1): ip_s2 = beat_s2[ETH_HDR_BYTES+VLAN_TAG_BYTES+:IP_VIEW_BYTES];
      TAG_COUNT_W'(2): ip_s2 = beat_s2[ETH_HDR_BYTES+2*VLAN_TAG_BYTES+:IP_VIEW_BYTES];
      default: ip_s2 = beat_s2[ETH_HDR_BYTES+:IP_VIEW_BYTES];
    endcase
  end

  assign l3_start_s2 = IP_BASE_W'(ETH_HDR_BYTES) + IP_BASE_W'({eth_s2.tag_count, 2'b00});
  assign ipv4_s2 = (eth_s2.family == FAMILY_IPV4);
  assign version_s2 = ip_s2[0][7:4];
  assign ihl_s2 = ip_s2[0][3:0];
  assign length_field_s2 = ipv4_s2 ? {ip_s2[2], ip_s2[3]} : {ip_s2[4], ip_s2[5]};
  assign fragment_offset_s2 = {ip_s2[6][4:0], ip_s2[7]};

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

  // Header checks
  assign version_bad_s2 = (version_s2 != (ipv4_s2 ? IP_VERSION_4 : IP_VERSION_6));
  assign ihl_bad_s2 = ipv4_s2 && (ihl_s2 < IPV4_MIN_IHL);
  assign length_bad_s2 = eth_s2.room_negative || (length_field_s2 > eth_s2.room)
      || (ipv4_s2 && (length_field_s2 < PKT_LEN_W'({ihl_s2, 2'b00})));

  always_comb begin
    walk_s2 = '0;
    walk_s2.gen = eth_s2.gen;
    walk_s2.in_port = eth_s2.in_port;
    walk_s2.family = eth_s2.family;
    walk_s2.exc_class = eth_s2.exc_class;
    walk_s2.keep = eth_s2.keep;
    walk_s2.datagram_end = OFFSET_W'(eth_s2.ip_base) + OFFSET_W'(length_field_s2);
    if (ipv4_s2) begin
      walk_s2.offset = OFFSET_W'(l3_start_s2) + OFFSET_W'({ihl_s2, 2'b00});
      walk_s2.next_header = ip_s2[9];
      walk_s2.src_addr = ipv4_src_s2;
      walk_s2.dst_addr = ipv4_dst_s2;
    end else begin
      walk_s2.offset = OFFSET_W'(eth_s2.ip_base);
      walk_s2.next_header = ip_s2[6];
      walk_s2.src_addr = ipv6_src_s2;
      walk_s2.dst_addr = ipv6_dst_s2;
    end

    if (eth_s2.exc_class == EXC_NONE) begin
      if (eth_s2.short_version) begin
        walk_s2.exc_class = EXC_TRUNCATED;
        walk_s2.keep = KEEP_FAMILY;
      end else if (version_bad_s2) begin
        walk_s2.exc_class = EXC_BAD_VER;
        walk_s2.keep = KEEP_FAMILY;
      end else if (ihl_bad_s2) begin
        walk_s2.exc_class = EXC_BAD_IHL;
        walk_s2.keep = KEEP_FAMILY;
      end else if (eth_s2.short_length) begin
        walk_s2.exc_class = EXC_TRUNCATED;
        walk_s2.keep = KEEP_FAMILY;
      end else if (length_bad_s2) begin
        walk_s2.exc_class = EXC_LEN_MISM;
        walk_s2.keep = KEEP_FAMILY;
      end else if (ipv4_s2 && (fragment_offset_s2 != '0)) begin
        walk_s2.exc_class = EXC_FRAGMENT;
        walk_s2.keep = KEEP_PROTOCOL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      walk_state_s3 <= walk_s2;
      beat_s3 <= beat_s2[HDR_BYTES-1:OUT_FIRST_BYTE];
    end
  end

endmodule
