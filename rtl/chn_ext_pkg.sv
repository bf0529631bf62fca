// Constants and types shared by the key extractor stages.
package chn_ext_pkg;

  import chn_acl_pkg::*;

  // ---------------------------------------------------------------------------
  // FRAME LAYOUT
  // ---------------------------------------------------------------------------
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned MAX_VLAN_TAGS = 2;
  localparam int unsigned TAG_COUNT_W = 2;
  localparam int unsigned IPV4_MIN_HDR_BYTES = 20;
  localparam int unsigned IPV4_MAX_HDR_BYTES = 60;
  localparam int unsigned IPV6_HDR_BYTES = 40;
  localparam int unsigned EXT_MIN_HDR_BYTES = 8;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [3:0] IP_VERSION_4 = 4'd4;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;
  localparam logic [3:0] IPV4_MIN_IHL = 4'd5;

  localparam logic [PROTO_W-1:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam logic [PROTO_W-1:0] PROTO_ICMP = 8'd1;
  localparam logic [PROTO_W-1:0] PROTO_TCP = 8'd6;
  localparam logic [PROTO_W-1:0] PROTO_UDP = 8'd17;
  localparam logic [PROTO_W-1:0] PROTO_ROUTING = 8'd43;
  localparam logic [PROTO_W-1:0] PROTO_FRAGMENT = 8'd44;
  localparam logic [PROTO_W-1:0] PROTO_AUTH = 8'd51;
  localparam logic [PROTO_W-1:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [PROTO_W-1:0] PROTO_DEST_OPTIONS = 8'd60;

  // Byte offsets and the datagram end; one bit above the frame length, so an
  // IPv6 payload length of 65535 after two tags still fits.
  localparam int unsigned OFFSET_W = PKT_LEN_W + 1;

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned IP_HEADER_LAT = 3;
  localparam int unsigned WALK_STEP_LAT = 3;
  localparam int unsigned WALK_STEPS = 4;

  // ---------------------------------------------------------------------------
  // WALK WORDS
  // ---------------------------------------------------------------------------
  // Every L3 start is 2 modulo 4 and every IPv4 header and extension header
  // length is a multiple of 4, so each walk offset is 2 modulo 4. The walk
  // reads aligned 4-byte words: word w holds bytes 4w+2 to 4w+5.
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_PHASE = 2;
  localparam int unsigned WORD_INDEX_W = 5;

  function automatic int unsigned chn_ext_word_of(int unsigned offset);
    return (offset - WORD_PHASE) / WORD_BYTES;
  endfunction

  function automatic int unsigned chn_ext_first_byte(int unsigned word);
    return WORD_BYTES * word + WORD_PHASE;
  endfunction

  function automatic int unsigned chn_ext_last_byte(int unsigned word);
    int unsigned last;
    last = WORD_BYTES * word + WORD_PHASE + WORD_BYTES - 1;
    return (last < HDR_BYTES) ? last : HDR_BYTES - 1;
  endfunction

  // offsets each walk step can read; step 1 is also the IPv4 upper layer
  localparam int unsigned WALK1_FIRST_OFFSET = ETH_HDR_BYTES + IPV4_MIN_HDR_BYTES;
  localparam int unsigned WALK1_LAST_OFFSET = ETH_HDR_BYTES + MAX_VLAN_TAGS * VLAN_TAG_BYTES
      + IPV4_MAX_HDR_BYTES;
  localparam int unsigned WALK2_FIRST_OFFSET = ETH_HDR_BYTES + IPV6_HDR_BYTES + EXT_MIN_HDR_BYTES;
  localparam int unsigned WALK3_FIRST_OFFSET = WALK2_FIRST_OFFSET + EXT_MIN_HDR_BYTES;
  localparam int unsigned WALK4_FIRST_OFFSET = WALK3_FIRST_OFFSET + EXT_MIN_HDR_BYTES;
  localparam int unsigned WALK_LAST_OFFSET = HDR_BYTES - WORD_BYTES + WORD_PHASE;

  // ---------------------------------------------------------------------------
  // WALK STATE
  // ---------------------------------------------------------------------------
  // Fields a header keeps after an exception, in parse order; a header
  // without exception keeps every field.
  typedef enum logic [1:0] {
    KEEP_NONE     = 2'd0,
    KEEP_FAMILY   = 2'd1,
    KEEP_ADDR     = 2'd2,
    KEEP_PROTOCOL = 2'd3
  } chn_ext_keep_e;

  typedef enum logic [2:0] {
    HDR_OTHER    = 3'd0,  // upper layer without key bytes
    HDR_PORTS    = 3'd1,  // TCP or UDP
    HDR_ICMP     = 3'd2,  // ICMP or ICMPv6
    HDR_OPTIONS  = 3'd3,  // hop-by-hop, routing, destination options
    HDR_FRAGMENT = 3'd4,
    HDR_AUTH     = 3'd5
  } chn_ext_hdr_e;

  typedef struct packed {
    logic                 gen;
    logic [IN_PORT_W-1:0] in_port;
    chn_family_e          family;
    chn_exc_e             exc_class;
    chn_ext_keep_e        keep;
    logic [OFFSET_W-1:0]  datagram_end;
    logic [OFFSET_W-1:0]  offset;        // header the walk reads next
    logic [PROTO_W-1:0]   next_header;   // type of the header at offset
    logic                 upper_done;    // upper layer reached, walk over
    logic [ADDR_W-1:0]    src_addr;
    logic [ADDR_W-1:0]    dst_addr;
    logic [L4_W-1:0]      src_l4;
    logic [L4_W-1:0]      dst_l4;
  } chn_ext_walk_t;

  function automatic chn_ext_hdr_e chn_ext_hdr_kind(chn_family_e family,
                                                    logic [PROTO_W-1:0] next_header);
    chn_ext_hdr_e kind;
    kind = HDR_OTHER;
    if (family == FAMILY_IPV6) begin
      unique case (next_header)
        PROTO_HOP_BY_HOP, PROTO_ROUTING, PROTO_DEST_OPTIONS: kind = HDR_OPTIONS;
        PROTO_FRAGMENT: kind = HDR_FRAGMENT;
        PROTO_AUTH: kind = HDR_AUTH;
        PROTO_TCP, PROTO_UDP: kind = HDR_PORTS;
        PROTO_ICMPV6: kind = HDR_ICMP;
        default: kind = HDR_OTHER;
      endcase
    end else begin
      unique case (next_header)
        PROTO_TCP, PROTO_UDP: kind = HDR_PORTS;
        PROTO_ICMP: kind = HDR_ICMP;
        default: kind = HDR_OTHER;
      endcase
    end
    return kind;
  endfunction

  function automatic logic chn_ext_is_tpid(logic [15:0] ether_type);
    return (ether_type == TPID_CTAG) || (ether_type == TPID_STAG);
  endfunction

endpackage
