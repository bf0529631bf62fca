package chn_ref_parse_pkg;

  localparam int unsigned KEY_WIDTH = 308;
  localparam int unsigned DATA_WIDTH = 1024;
  localparam longint WINDOW_BYTES = 128;
  localparam int unsigned ADDR_WIDTH = 128;
  localparam int unsigned IPV4_ADDR_WIDTH = 32;
  localparam int unsigned L4_WIDTH = 16;
  localparam int unsigned PORT_WIDTH = 10;
  localparam int unsigned LEN_WIDTH = 16;
  localparam int unsigned CLASS_WIDTH = 3;
  localparam int unsigned MAX_EXT_HEADERS = 3;

  typedef logic [$clog2(DATA_WIDTH)-1:0] data_bit_t;

  typedef struct packed {
    logic [KEY_WIDTH-1:0]   key;
    logic [CLASS_WIDTH-1:0] exc_class;
  } ref_parse_t;

  // EXCEPTION CLASSES
  localparam logic [CLASS_WIDTH-1:0] EXC_NONE = 3'd0;
  localparam logic [CLASS_WIDTH-1:0] EXC_TRUNCATED = 3'd1;
  localparam logic [CLASS_WIDTH-1:0] EXC_BAD_VERSION = 3'd2;
  localparam logic [CLASS_WIDTH-1:0] EXC_BAD_IHL = 3'd3;
  localparam logic [CLASS_WIDTH-1:0] EXC_LENGTH_MISMATCH = 3'd4;
  localparam logic [CLASS_WIDTH-1:0] EXC_CHAIN_PAST_WINDOW = 3'd5;
  localparam logic [CLASS_WIDTH-1:0] EXC_NON_FIRST_FRAGMENT = 3'd6;
  localparam logic [CLASS_WIDTH-1:0] EXC_NOT_IP = 3'd7;

  // FAMILIES
  localparam logic [1:0] FAMILY_NONE = 2'd0;
  localparam logic [1:0] FAMILY_IPV4 = 2'd1;
  localparam logic [1:0] FAMILY_IPV6 = 2'd2;

  // WIRE CONSTANTS
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam longint ETHERTYPE_AT = 12;
  localparam longint TAG_BYTES = 4;
  localparam int unsigned MAX_TAGS = 2;
  localparam longint IPV6_FIXED_BYTES = 40;

  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [7:0] EXT_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] EXT_ROUTING = 8'd43;
  localparam logic [7:0] EXT_FRAGMENT = 8'd44;
  localparam logic [7:0] EXT_AUTH = 8'd51;
  localparam logic [7:0] EXT_DEST_OPTS = 8'd60;

  typedef struct packed {
    logic [ADDR_WIDTH-1:0] src_addr;
    logic [ADDR_WIDTH-1:0] dst_addr;
    logic [L4_WIDTH-1:0]   src_l4;
    logic [L4_WIDTH-1:0]   dst_l4;
    logic [7:0]            protocol;
    logic [1:0]            family;
    logic [PORT_WIDTH-1:0] in_port;
  } ref_key_t;

  function automatic logic [7:0] frame_byte(input logic [DATA_WIDTH-1:0] data, input longint index);
    data_bit_t bit_at;
    if (index < 0 || index >= WINDOW_BYTES) begin
      $fatal(1, "ref_parse: read of byte %0d outside the window", index);
    end
    bit_at = data_bit_t'(8 * index);
    return data[bit_at+:8];
  endfunction

  function automatic logic [15:0] frame_word(input logic [DATA_WIDTH-1:0] data, input longint index);
    return {frame_byte(data, index), frame_byte(data, index + 1)};
  endfunction

  function automatic bit is_ext_header(input logic [7:0] next_header);
    return next_header == EXT_HOP_BY_HOP || next_header == EXT_ROUTING ||
        next_header == EXT_FRAGMENT || next_header == EXT_AUTH || next_header == EXT_DEST_OPTS;
  endfunction

  // Class of a run of needed bytes: truncation wins over the window.
  function automatic logic [CLASS_WIDTH-1:0] needed_bytes_class(input longint first, input longint count,
                                                                input longint dgram_end,
                                                                input longint frame_len);
    logic [CLASS_WIDTH-1:0] result;
    result = EXC_NONE;
    for (longint index = first; index < first + count; index++) begin
      if (index >= dgram_end || index >= frame_len) begin
        return EXC_TRUNCATED;
      end
    end
    for (longint index = first; index < first + count; index++) begin
      if (index >= WINDOW_BYTES) begin
        result = EXC_CHAIN_PAST_WINDOW;
      end
    end
    return result;
  endfunction

  function automatic ref_parse_t make_result(input logic [CLASS_WIDTH-1:0] exc_class, input ref_key_t key);
    ref_parse_t result;
    result.key = key;
    result.exc_class = exc_class;
    return result;
  endfunction

  function automatic ref_parse_t ref_parse(input logic [DATA_WIDTH-1:0] data, input logic [LEN_WIDTH-1:0] pkt_len,
                                           input logic [PORT_WIDTH-1:0] in_port);
    ref_key_t key;
    longint frame_len;
    longint ether_at;
    longint l3;
    longint dgram_end;
    longint cursor;
    longint ip_total_len;
    longint ip_header_len;
    logic [15:0] ether_type;
    logic [3:0] version;
    logic [3:0] ihl;
    logic [7:0] next_header;
    logic [7:0] ext_type;
    logic [7:0] ext_len;
    logic [15:0] field;
    logic [12:0] frag_offset;
    logic [CLASS_WIDTH-1:0] walk_class;
    bit is_ipv4;
    int unsigned tags;
    int unsigned ext_seen;
    longint l4_bytes;

    key = '0;
    key.family = FAMILY_NONE;
    key.in_port = in_port;
    frame_len = longint'(pkt_len);

    // ETHERNET
    // Every TPID or EtherType byte lies before L3, so a read past LEN means LEN < L3.
    ether_at = ETHERTYPE_AT;
    tags = 0;
    ether_type = '0;
    while (1) begin
      if (frame_len < ether_at + 2) begin
        return make_result(EXC_TRUNCATED, key);
      end
      ether_type = frame_word(data, ether_at);
      if (tags < MAX_TAGS && (ether_type == TPID_CTAG || ether_type == TPID_STAG)) begin
        tags++;
        ether_at += TAG_BYTES;
      end else begin
        break;
      end
    end
    l3 = ether_at + 2;
    if (ether_type != ETHERTYPE_IPV4 && ether_type != ETHERTYPE_IPV6) begin
      return make_result(EXC_NOT_IP, key);
    end
    is_ipv4 = ether_type == ETHERTYPE_IPV4;
    key.family = is_ipv4 ? FAMILY_IPV4 : FAMILY_IPV6;

    // IP HEADER
    if (frame_len < l3 + 1) begin
      return make_result(EXC_TRUNCATED, key);
    end
    {version, ihl} = frame_byte(data, l3);
    if (version != (is_ipv4 ? 4'd4 : 4'd6)) begin
      return make_result(EXC_BAD_VERSION, key);
    end
    if (is_ipv4) begin
      if (ihl < 4'd5) begin
        return make_result(EXC_BAD_IHL, key);
      end
      if (frame_len < l3 + 4) begin
        return make_result(EXC_TRUNCATED, key);
      end
      ip_total_len = longint'(frame_word(data, l3 + 2));
      ip_header_len = 4 * longint'(ihl);
      dgram_end = l3 + ip_total_len;
      if (dgram_end > frame_len || ip_total_len < ip_header_len) begin
        return make_result(EXC_LENGTH_MISMATCH, key);
      end
    end else begin
      if (frame_len < l3 + 6) begin
        return make_result(EXC_TRUNCATED, key);
      end
      ip_header_len = IPV6_FIXED_BYTES;
      dgram_end = l3 + IPV6_FIXED_BYTES + longint'(frame_word(data, l3 + 4));
      if (dgram_end > frame_len) begin
        return make_result(EXC_LENGTH_MISMATCH, key);
      end
    end

    // ADDRESSES AND PROTOCOL
    if (is_ipv4) begin
      for (longint index = 0; index < 4; index++) begin
        key.src_addr = {key.src_addr[ADDR_WIDTH-9:0], frame_byte(data, l3 + 12 + index)};
        key.dst_addr = {key.dst_addr[ADDR_WIDTH-9:0], frame_byte(data, l3 + 16 + index)};
      end
      key.src_addr = key.src_addr << (ADDR_WIDTH - IPV4_ADDR_WIDTH);
      key.dst_addr = key.dst_addr << (ADDR_WIDTH - IPV4_ADDR_WIDTH);
      next_header = frame_byte(data, l3 + 9);
    end else begin
      for (longint index = 0; index < 16; index++) begin
        key.src_addr = {key.src_addr[ADDR_WIDTH-9:0], frame_byte(data, l3 + 8 + index)};
        key.dst_addr = {key.dst_addr[ADDR_WIDTH-9:0], frame_byte(data, l3 + 24 + index)};
      end
      next_header = frame_byte(data, l3 + 6);
    end
    cursor = l3 + ip_header_len;

    // IPV4 FRAGMENT
    if (is_ipv4) begin
      field = frame_word(data, l3 + 6);
      frag_offset = field[12:0];
      if (frag_offset != '0) begin
        key.protocol = next_header;
        return make_result(EXC_NON_FIRST_FRAGMENT, key);
      end
    end

    // IPV6 EXTENSION WALK
    if (!is_ipv4) begin
      ext_seen = 0;
      while (is_ext_header(next_header)) begin
        if (ext_seen == MAX_EXT_HEADERS) begin
          return make_result(EXC_CHAIN_PAST_WINDOW, key);
        end
        ext_type = next_header;
        walk_class = needed_bytes_class(cursor, (ext_type == EXT_FRAGMENT) ? 4 : 2, dgram_end, frame_len);
        if (walk_class != EXC_NONE) begin
          return make_result(walk_class, key);
        end
        next_header = frame_byte(data, cursor);
        ext_len = frame_byte(data, cursor + 1);
        if (ext_type == EXT_FRAGMENT) begin
          field = frame_word(data, cursor + 2);
          frag_offset = field[15:3];
          if (frag_offset != '0) begin
            key.protocol = next_header;
            return make_result(EXC_NON_FIRST_FRAGMENT, key);
          end
          cursor += 8;
        end else if (ext_type == EXT_AUTH) begin
          cursor += (longint'(ext_len) + 2) * 4;
        end else begin
          cursor += (longint'(ext_len) + 1) * 8;
        end
        ext_seen++;
      end
    end

    // UPPER LAYER
    key.protocol = next_header;
    if (next_header == PROTO_TCP || next_header == PROTO_UDP) begin
      l4_bytes = 4;
    end else if ((is_ipv4 && next_header == PROTO_ICMP) || (!is_ipv4 && next_header == PROTO_ICMPV6)) begin
      l4_bytes = 2;
    end else begin
      l4_bytes = 0;
    end
    walk_class = needed_bytes_class(cursor, l4_bytes, dgram_end, frame_len);
    if (walk_class != EXC_NONE) begin
      return make_result(walk_class, key);
    end
    if (l4_bytes == 4) begin
      key.src_l4 = frame_word(data, cursor);
      key.dst_l4 = frame_word(data, cursor + 2);
    end else if (l4_bytes == 2) begin
      key.src_l4 = {8'h00, frame_byte(data, cursor)};
      key.dst_l4 = {8'h00, frame_byte(data, cursor + 1)};
    end
    return make_result(EXC_NONE, key);
  endfunction

endpackage
