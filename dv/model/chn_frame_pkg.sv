package chn_frame_pkg;

  localparam int unsigned DATA_WIDTH = 1024;
  localparam int unsigned WINDOW_BYTES = 128;
  localparam int unsigned ADDR_WIDTH = 128;
  localparam int unsigned IPV4_ADDR_WIDTH = 32;
  localparam int unsigned LEN_WIDTH = 16;
  localparam int unsigned MAX_TAGS = 3;  // one more than the parser takes
  localparam int unsigned MAX_VALID_TAGS = 2;
  localparam int unsigned MAX_EXT_HEADERS = 4;
  localparam int unsigned MAX_OPTION_BYTES = 40;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 65535;
  localparam int unsigned IPV4_BASE_BYTES = 20;
  localparam int unsigned IPV6_FIXED_BYTES = 40;
  localparam int unsigned TCP_BYTES = 20;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned ICMP_BYTES = 8;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;

  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [7:0] PROTO_NO_NEXT = 8'd59;
  localparam logic [7:0] EXT_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] EXT_ROUTING = 8'd43;
  localparam logic [7:0] EXT_FRAGMENT = 8'd44;
  localparam logic [7:0] EXT_AUTH = 8'd51;
  localparam logic [7:0] EXT_DEST_OPTS = 8'd60;

  // MUTATION OPERATORS
  typedef enum int unsigned {
    MUT_BIT_FLIP,
    MUT_BYTE_OVERWRITE,
    MUT_IPV4_TOTAL_LEN,
    MUT_IPV4_IHL,
    MUT_IPV6_PAYLOAD_LEN,
    MUT_EXT_LEN,
    MUT_NEXT_HEADER,
    MUT_FRAG_OFFSET,
    MUT_ETHER_TYPE,
    MUT_TPID,
    MUT_TRUNCATE,
    MUT_GARBAGE
  } mutation_e;

  localparam int unsigned NUM_MUTATIONS = 12;

  function automatic bit is_ext_type(input logic [7:0] value);
    return value == EXT_HOP_BY_HOP || value == EXT_ROUTING || value == EXT_FRAGMENT ||
        value == EXT_AUTH || value == EXT_DEST_OPTS;
  endfunction

  function automatic int unsigned ext_header_bytes(input logic [7:0] ext_type, input logic [7:0] ext_len);
    if (ext_type == EXT_FRAGMENT) begin
      return 8;
    end
    if (ext_type == EXT_AUTH) begin
      return (int'(ext_len) + 2) * 4;
    end
    return (int'(ext_len) + 1) * 8;
  endfunction

  class chn_frame;

    // ETHERNET
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    int unsigned vlan_count;
    logic [15:0] vlan_tpid[MAX_TAGS];
    logic [15:0] vlan_tci[MAX_TAGS];
    logic [15:0] ether_type;

    // IP HEADER
    int ip_version;  // -1 follows the EtherType
    logic [ADDR_WIDTH-1:0] src_addr;  // IPv4 in the upper 32 bits
    logic [ADDR_WIDTH-1:0] dst_addr;
    logic [7:0] protocol;  // IPv6 upper-layer next header
    logic [7:0] traffic_class;
    logic [7:0] hop_limit;
    logic [15:0] ip_id;
    logic [3:0] ihl;
    logic [7:0] ip_options[MAX_OPTION_BYTES];
    int ip_total_len;  // -1 follows the layout
    logic [12:0] frag_offset;
    logic more_fragments;
    logic dont_fragment;
    int ip6_payload_len;  // -1 follows the layout
    logic [19:0] flow_label;

    // IPV6 EXTENSION HEADERS
    int unsigned ext_count;
    logic [7:0] ext_type[MAX_EXT_HEADERS];
    logic [7:0] ext_len[MAX_EXT_HEADERS];
    logic [12:0] ext_frag_offset[MAX_EXT_HEADERS];
    logic ext_more_fragments[MAX_EXT_HEADERS];

    // UPPER LAYER
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0] icmp_type;
    logic [7:0] icmp_code;

    // LENGTH AND FILL
    int unsigned payload_len;
    int frame_len;  // -1 follows the layout
    bit pad_to_minimum;
    logic [31:0] fill_seed;

    // BYTE PATCHES
    // Applied after the layout as byte = (byte & keep) ^ flip, so a patch can corrupt a field
    // without moving the headers behind it.
    int unsigned patch_at[$];
    logic [7:0] patch_keep[$];
    logic [7:0] patch_flip[$];

    // LAYOUT OF THE LAST BUILD
    int unsigned l3_at;
    int unsigned ext_at[MAX_EXT_HEADERS];
    int unsigned l4_at;
    int unsigned layout_len;
    int unsigned built_len;

    local logic [31:0] fill_state;

    function new();
      set_defaults();
    endfunction

    function void set_defaults();
      dst_mac = 48'h02_00_00_00_00_01;
      src_mac = 48'h02_00_00_00_00_02;
      vlan_count = 0;
      foreach (vlan_tpid[index]) begin
        vlan_tpid[index] = TPID_CTAG;
        vlan_tci[index] = 16'(index + 1);
      end
      ether_type = ETHERTYPE_IPV4;
      ip_version = -1;
      src_addr = {32'h0A01_0203, 96'h0};
      dst_addr = {32'hC0A8_0001, 96'h0};
      protocol = PROTO_TCP;
      traffic_class = 8'h00;
      hop_limit = 8'd64;
      ip_id = 16'h1234;
      ihl = 4'd5;
      foreach (ip_options[index]) begin
        ip_options[index] = 8'h01;
      end
      ip_total_len = -1;
      frag_offset = '0;
      more_fragments = 1'b0;
      dont_fragment = 1'b0;
      ip6_payload_len = -1;
      flow_label = '0;
      ext_count = 0;
      foreach (ext_type[index]) begin
        ext_type[index] = EXT_DEST_OPTS;
        ext_len[index] = 8'd0;
        ext_frag_offset[index] = '0;
        ext_more_fragments[index] = 1'b0;
      end
      src_port = 16'd1024;
      dst_port = 16'd80;
      icmp_type = 8'd8;
      icmp_code = 8'd0;
      payload_len = 0;
      frame_len = -1;
      pad_to_minimum = 1'b1;
      fill_seed = 32'h1;
      patch_at.delete();
      patch_keep.delete();
      patch_flip.delete();
    endfunction

    // FILL BYTES
    local function logic [7:0] next_fill();
      fill_state = fill_state * 32'd1664525 + 32'd1013904223;
      return fill_state[31:24];
    endfunction

    local function void push_fill(ref logic [7:0] bytes[$], input int unsigned count);
      repeat (count) bytes.push_back(next_fill());
    endfunction

    local function void push_word(ref logic [7:0] bytes[$], input logic [15:0] value);
      bytes.push_back(value[15:8]);
      bytes.push_back(value[7:0]);
    endfunction

    function bit is_ipv4();
      return ether_type == ETHERTYPE_IPV4;
    endfunction

    function bit is_ipv6();
      return ether_type == ETHERTYPE_IPV6;
    endfunction

    function void add_patch(input int unsigned at, input logic [7:0] keep, input logic [7:0] flip);
      patch_at.push_back(at);
      patch_keep.push_back(keep);
      patch_flip.push_back(flip);
    endfunction

    local function void push_upper_layer(ref logic [7:0] bytes[$]);
      bit icmp_like;
      icmp_like = protocol == PROTO_ICMP || protocol == PROTO_ICMPV6;
      if (protocol == PROTO_TCP) begin
        push_word(bytes, src_port);
        push_word(bytes, dst_port);
        push_fill(bytes, 8);
        bytes.push_back(8'h50);
        bytes.push_back(8'h18);
        push_fill(bytes, TCP_BYTES - 14);
      end else if (protocol == PROTO_UDP) begin
        push_word(bytes, src_port);
        push_word(bytes, dst_port);
        push_word(bytes, 16'(UDP_BYTES + payload_len));
        push_fill(bytes, 2);
      end else if (icmp_like) begin
        bytes.push_back(icmp_type);
        bytes.push_back(icmp_code);
        push_fill(bytes, ICMP_BYTES - 2);
      end
    endfunction

    function void build(output logic [DATA_WIDTH-1:0] data, output logic [LEN_WIDTH-1:0] pkt_len);
      logic [7:0] bytes[$];
      logic [7:0] next_header;
      logic [15:0] field;
      int unsigned total_len_at;
      int unsigned payload_len_at;
      int unsigned final_len;
      int unsigned option_bytes;
      logic [3:0] version;

      fill_state = fill_seed;
      bytes.delete();

      // ETHERNET
      for (int index = 47; index >= 7; index -= 8) begin
        bytes.push_back(dst_mac[index-:8]);
      end
      for (int index = 47; index >= 7; index -= 8) begin
        bytes.push_back(src_mac[index-:8]);
      end
      for (int unsigned index = 0; index < vlan_count && index < MAX_TAGS; index++) begin
        push_word(bytes, vlan_tpid[index]);
        push_word(bytes, vlan_tci[index]);
      end
      push_word(bytes, ether_type);
      l3_at = bytes.size();
      foreach (ext_at[index]) begin
        ext_at[index] = 0;
      end

      // IPV4
      if (is_ipv4()) begin
        version = (ip_version < 0) ? 4'd4 : 4'(ip_version);
        option_bytes = (ihl > 4'd5) ? 4 * int'(ihl) - IPV4_BASE_BYTES : 0;
        bytes.push_back({version, ihl});
        bytes.push_back(traffic_class);
        total_len_at = bytes.size();
        push_word(bytes, 16'h0);
        push_word(bytes, ip_id);
        push_word(bytes, {1'b0, dont_fragment, more_fragments, frag_offset});
        bytes.push_back(hop_limit);
        bytes.push_back(protocol);
        push_fill(bytes, 2);
        for (int index = ADDR_WIDTH - 1; index >= int'(ADDR_WIDTH - IPV4_ADDR_WIDTH); index -= 8) begin
          bytes.push_back(src_addr[index-:8]);
        end
        for (int index = ADDR_WIDTH - 1; index >= int'(ADDR_WIDTH - IPV4_ADDR_WIDTH); index -= 8) begin
          bytes.push_back(dst_addr[index-:8]);
        end
        for (int unsigned index = 0; index < option_bytes; index++) begin
          bytes.push_back(ip_options[index]);
        end
        l4_at = bytes.size();
        push_upper_layer(bytes);
        push_fill(bytes, payload_len);
        field = (ip_total_len < 0) ? 16'(bytes.size() - l3_at) : 16'(ip_total_len);
        bytes[total_len_at] = field[15:8];
        bytes[total_len_at+1] = field[7:0];

      // IPV6
      end else if (is_ipv6()) begin
        version = (ip_version < 0) ? 4'd6 : 4'(ip_version);
        bytes.push_back({version, traffic_class[7:4]});
        bytes.push_back({traffic_class[3:0], flow_label[19:16]});
        push_word(bytes, flow_label[15:0]);
        payload_len_at = bytes.size();
        push_word(bytes, 16'h0);
        bytes.push_back((ext_count > 0) ? ext_type[0] : protocol);
        bytes.push_back(hop_limit);
        for (int index = ADDR_WIDTH - 1; index >= 7; index -= 8) begin
          bytes.push_back(src_addr[index-:8]);
        end
        for (int index = ADDR_WIDTH - 1; index >= 7; index -= 8) begin
          bytes.push_back(dst_addr[index-:8]);
        end
        for (int unsigned index = 0; index < ext_count && index < MAX_EXT_HEADERS; index++) begin
          ext_at[index] = bytes.size();
          next_header = (index + 1 < ext_count) ? ext_type[index+1] : protocol;
          bytes.push_back(next_header);
          bytes.push_back(ext_len[index]);
          if (ext_type[index] == EXT_FRAGMENT) begin
            push_word(bytes, {ext_frag_offset[index], 2'b00, ext_more_fragments[index]});
            push_fill(bytes, 4);
          end else begin
            push_fill(bytes, ext_header_bytes(ext_type[index], ext_len[index]) - 2);
          end
        end
        l4_at = bytes.size();
        push_upper_layer(bytes);
        push_fill(bytes, payload_len);
        field = (ip6_payload_len < 0) ? 16'(bytes.size() - l3_at - IPV6_FIXED_BYTES) : 16'(ip6_payload_len);
        bytes[payload_len_at] = field[15:8];
        bytes[payload_len_at+1] = field[7:0];

      // OTHER ETHERTYPE
      end else begin
        l4_at = l3_at;
        push_fill(bytes, payload_len);
      end

      // FRAME LENGTH
      layout_len = bytes.size();
      if (frame_len >= 0) begin
        final_len = int'(frame_len);
      end else if (pad_to_minimum && layout_len < MIN_FRAME_BYTES) begin
        final_len = MIN_FRAME_BYTES;
      end else begin
        final_len = layout_len;
      end
      if (final_len > MAX_FRAME_BYTES) begin
        final_len = MAX_FRAME_BYTES;
      end
      built_len = final_len;
      pkt_len = LEN_WIDTH'(final_len);

      // WINDOW
      // Padding inside the frame is zero, and bytes past the frame are filler that must be ignored.
      for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
        if (index < final_len && index < layout_len) begin
          data[8*index+:8] = bytes[index];
        end else if (index < final_len) begin
          data[8*index+:8] = 8'h00;
        end else begin
          data[8*index+:8] = next_fill();
        end
      end
      foreach (patch_at[index]) begin
        if (patch_at[index] < WINDOW_BYTES) begin
          data[8*patch_at[index]+:8] = (data[8*patch_at[index]+:8] & patch_keep[index]) ^ patch_flip[index];
        end
      end
    endfunction

    // RANDOM CHOICES
    local function logic [7:0] random_other_protocol(input bit ipv6);
      logic [7:0] value;
      do begin
        value = 8'($urandom);
      end while (value == PROTO_TCP || value == PROTO_UDP || (!ipv6 && value == PROTO_ICMP) ||
                 (ipv6 && (value == PROTO_ICMPV6 || is_ext_type(value))));
      return value;
    endfunction

    local function logic [7:0] random_upper_protocol(input bit ipv6);
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 35) begin
        return PROTO_TCP;
      end
      if (pick < 70) begin
        return PROTO_UDP;
      end
      if (pick < 85) begin
        return ipv6 ? PROTO_ICMPV6 : PROTO_ICMP;
      end
      if (pick < 90) begin
        return ipv6 ? PROTO_ICMP : PROTO_ICMPV6;
      end
      if (pick < 93 && ipv6) begin
        return PROTO_NO_NEXT;
      end
      return random_other_protocol(ipv6);
    endfunction

    local function logic [7:0] random_ext_type();
      case ($urandom_range(0, 4))
        0: return EXT_HOP_BY_HOP;
        1: return EXT_ROUTING;
        2: return EXT_FRAGMENT;
        3: return EXT_AUTH;
        default: return EXT_DEST_OPTS;
      endcase
    endfunction

    local function logic [15:0] random_other_ether_type();
      logic [15:0] value;
      case ($urandom_range(0, 5))
        0: return 16'h0806;
        1: return 16'h8847;
        2: return 16'h88CC;
        3: return 16'h0000;
        4: return 16'hFFFF;
        default: begin
          do begin
            value = 16'($urandom);
          end while (value == ETHERTYPE_IPV4 || value == ETHERTYPE_IPV6 || value == TPID_CTAG ||
                     value == TPID_STAG);
          return value;
        end
      endcase
    endfunction

    local function void randomize_ext_chain(input int unsigned count);
      ext_count = count;
      for (int unsigned index = 0; index < MAX_EXT_HEADERS; index++) begin
        ext_type[index] = random_ext_type();
        ext_len[index] = ($urandom_range(0, 9) == 0) ? 8'($urandom_range(0, 12)) : 8'($urandom_range(0, 2));
        ext_frag_offset[index] = ($urandom_range(0, 9) == 0) ? 13'($urandom_range(1, 8191)) : 13'h0;
        ext_more_fragments[index] = ($urandom_range(0, 1) == 1);
      end
    endfunction

    // Grows the first extension header so that the upper layer starts near a chosen offset, which
    // puts the chain across the window edge.
    local function void stretch_chain_to(input int unsigned target);
      int unsigned unit;
      void'(layout_only());
      if (ext_type[0] == EXT_FRAGMENT || l4_at >= target) begin
        return;
      end
      unit = (ext_type[0] == EXT_AUTH) ? 4 : 8;
      ext_len[0] = 8'(int'(ext_len[0]) + (target - l4_at + unit - 1) / unit);
    endfunction

    function void randomize_valid();
      int unsigned pick;
      set_defaults();
      dst_mac = 48'({$urandom, $urandom}) & 48'hFEFF_FFFF_FFFF;
      src_mac = 48'({$urandom, $urandom}) & 48'hFEFF_FFFF_FFFF;
      pick = $urandom_range(0, 9);
      vlan_count = (pick < 5) ? 0 : (pick < 8) ? 1 : MAX_VALID_TAGS;
      foreach (vlan_tpid[index]) begin
        vlan_tpid[index] = ($urandom_range(0, 1) != 0) ? TPID_STAG : TPID_CTAG;
        vlan_tci[index] = 16'($urandom);
      end
      fill_seed = $urandom;
      traffic_class = 8'($urandom);
      hop_limit = 8'($urandom);
      ip_id = 16'($urandom);
      flow_label = 20'($urandom);
      src_port = 16'($urandom);
      dst_port = 16'($urandom);
      icmp_type = 8'($urandom);
      icmp_code = 8'($urandom);
      foreach (ip_options[index]) begin
        ip_options[index] = 8'($urandom);
      end

      pick = $urandom_range(0, 99);
      if (pick < 50) begin
        payload_len = $urandom_range(0, 40);
      end else if (pick < 80) begin
        payload_len = $urandom_range(0, 200);
      end else begin
        payload_len = $urandom_range(0, 1500);
      end

      // FAMILY
      pick = $urandom_range(0, 99);
      if (pick < 10) begin
        ether_type = (vlan_count == MAX_VALID_TAGS && $urandom_range(0, 3) == 0) ? TPID_CTAG : random_other_ether_type();
      end else if (pick < 55) begin
        ether_type = ETHERTYPE_IPV4;
        src_addr = {32'($urandom), 96'h0};
        dst_addr = {32'($urandom), 96'h0};
        ihl = ($urandom_range(0, 9) < 7) ? 4'd5 : 4'($urandom_range(5, 15));
        protocol = random_upper_protocol(1'b0);
        dont_fragment = ($urandom_range(0, 1) == 1);
        more_fragments = ($urandom_range(0, 1) == 1);
        frag_offset = ($urandom_range(0, 19) == 0) ? 13'($urandom_range(1, 8191)) : 13'h0;
      end else begin
        ether_type = ETHERTYPE_IPV6;
        src_addr = {$urandom, $urandom, $urandom, $urandom};
        dst_addr = {$urandom, $urandom, $urandom, $urandom};
        if ($urandom_range(0, 9) == 0) begin
          src_addr = {80'h0, 16'hFFFF, 32'($urandom)};
        end
        protocol = random_upper_protocol(1'b1);
        pick = $urandom_range(0, 99);
        randomize_ext_chain((pick < 40) ? 0 : (pick < 65) ? 1 : (pick < 85) ? 2 : 3);
        if (ext_count != 0 && $urandom_range(0, 4) == 0) begin
          stretch_chain_to($urandom_range(110, 140));
        end
      end

      // TRAILER
      // Some frames carry bytes after the datagram, such as padding or a frame check sequence.
      if ($urandom_range(0, 9) == 0) begin
        void'(layout_only());
        frame_len = int'(layout_len) + $urandom_range(1, 64);
      end
    endfunction

    // Runs a build for its layout fields only.
    function int unsigned layout_only();
      logic [DATA_WIDTH-1:0] data;
      logic [LEN_WIDTH-1:0] pkt_len;
      build(data, pkt_len);
      return built_len;
    endfunction

    local function int unsigned random_header_byte();
      int unsigned header_end;
      header_end = l4_at + 8;
      if (header_end > built_len) begin
        header_end = built_len;
      end
      if (header_end > WINDOW_BYTES) begin
        header_end = WINDOW_BYTES;
      end
      if (header_end == 0 || $urandom_range(0, 3) == 0) begin
        return $urandom_range(0, WINDOW_BYTES - 1);
      end
      return $urandom_range(0, header_end - 1);
    endfunction

    local function int random_length_near(input int unsigned natural, input int unsigned span);
      int value;
      case ($urandom_range(0, 3))
        0: value = int'($urandom_range(0, 65535));
        1: value = int'($urandom_range(0, span));
        default: value = int'(natural) + int'($urandom_range(0, 16)) - 8;
      endcase
      return (value < 0) ? 0 : value;
    endfunction

    function void corrupt();
      int unsigned at;
      int unsigned count;
      int unsigned datagram_len;
      int unsigned index;
      logic [15:0] field;
      void'(layout_only());
      datagram_len = layout_len - l3_at;
      case ($urandom_range(0, 13))

        // BIT FLIP
        0, 1: begin
          add_patch(random_header_byte(), 8'hFF, 8'(1 << $urandom_range(0, 7)));
        end

        // BYTE OVERWRITE
        2: begin
          add_patch(random_header_byte(), 8'h00, 8'($urandom));
        end

        // IP LENGTH FIELD
        3, 4: begin
          if ($urandom_range(0, 2) == 0 && (is_ipv4() || is_ipv6())) begin
            at = l4_at + $urandom_range(0, 4);
            if (is_ipv6() && ext_count != 0 && $urandom_range(0, 1) == 0) begin
              at = ext_at[$urandom_range(0, ext_count - 1)] + $urandom_range(0, 4);
            end
            if (is_ipv6()) begin
              ip6_payload_len = int'(at) - int'(l3_at + IPV6_FIXED_BYTES);
            end else begin
              ip_total_len = int'(at) - int'(l3_at);
            end
          end else if (is_ipv6()) begin
            ip6_payload_len = random_length_near(datagram_len - IPV6_FIXED_BYTES, 96);
          end else begin
            ip_total_len = random_length_near(datagram_len, 64);
          end
        end

        // IHL OR VERSION NIBBLE
        5: begin
          if ($urandom_range(0, 1) == 0 && is_ipv4()) begin
            add_patch(l3_at, 8'hF0, 8'($urandom_range(0, 15)));
          end else begin
            add_patch(l3_at, 8'h0F, {4'($urandom), 4'h0});
          end
        end

        // FRAGMENT OFFSET
        6: begin
          if (is_ipv6()) begin
            if (ext_count < MAX_EXT_HEADERS) begin
              ext_type[ext_count] = EXT_FRAGMENT;
              ext_count++;
            end
            index = $urandom_range(0, ext_count - 1);
            ext_type[index] = EXT_FRAGMENT;
            ext_frag_offset[index] = 13'($urandom);
          end else begin
            frag_offset = 13'($urandom);
          end
        end

        // EXTENSION CHAIN
        7: begin
          if (is_ipv6()) begin
            randomize_ext_chain($urandom_range(1, MAX_EXT_HEADERS));
            for (index = 0; index < MAX_EXT_HEADERS; index++) begin
              ext_len[index] = ($urandom_range(0, 1) != 0) ? 8'($urandom) : 8'($urandom_range(0, 12));
            end
          end else begin
            ihl = 4'($urandom);
          end
        end

        // UPPER-LAYER OR NEXT-HEADER BYTE
        8: begin
          if (is_ipv4()) begin
            at = l3_at + 9;
          end else if (is_ipv6() && ext_count > 0) begin
            at = ext_at[$urandom_range(0, ext_count - 1)];
          end else begin
            at = l3_at + 6;
          end
          case ($urandom_range(0, 5))
            0: add_patch(at, 8'h00, PROTO_TCP);
            1: add_patch(at, 8'h00, PROTO_UDP);
            2: add_patch(at, 8'h00, PROTO_ICMP);
            3: add_patch(at, 8'h00, PROTO_ICMPV6);
            4: add_patch(at, 8'h00, random_ext_type());
            default: add_patch(at, 8'h00, 8'($urandom));
          endcase
        end

        // TRUNCATION
        9, 10: begin
          frame_len = int'($urandom_range(0, (layout_len < WINDOW_BYTES + 8) ? layout_len : WINDOW_BYTES + 8));
        end

        // GARBAGE RUN
        11: begin
          at = random_header_byte();
          count = $urandom_range(1, 32);
          for (index = at; index < at + count && index < WINDOW_BYTES; index++) begin
            add_patch(index, 8'h00, 8'($urandom));
          end
        end

        // WHOLE GARBAGE
        12: begin
          for (index = 0; index < WINDOW_BYTES; index++) begin
            add_patch(index, 8'h00, 8'($urandom));
          end
          if ($urandom_range(0, 1) == 0) begin
            at = 12 + 4 * $urandom_range(0, MAX_VALID_TAGS);
            field = ($urandom_range(0, 1) != 0) ? ETHERTYPE_IPV6 : ETHERTYPE_IPV4;
            add_patch(at, 8'h00, field[15:8]);
            add_patch(at + 1, 8'h00, field[7:0]);
            add_patch(at + 2, 8'h0F, (field == ETHERTYPE_IPV6) ? 8'h60 : 8'h40);
          end
          frame_len = int'($urandom_range(0, 300));
        end

        // TAGS AND ETHERTYPE
        default: begin
          case ($urandom_range(0, 3))
            0: vlan_count = MAX_TAGS;
            1: vlan_tpid[$urandom_range(0, MAX_VALID_TAGS - 1)] = 16'($urandom);
            2: ether_type = ($urandom_range(0, 1) != 0) ? ETHERTYPE_IPV4 : ETHERTYPE_IPV6;
            default: vlan_count = $urandom_range(0, MAX_TAGS);
          endcase
        end
      endcase
    endfunction

    // MUTATION
    // Each operator corrupts one field or region of the frame as it is now laid out, so operators
    // can be stacked. The result is 0 when the frame has no such field.
    local function void patch_word(input int unsigned at, input logic [15:0] value);
      add_patch(at, 8'h00, value[15:8]);
      add_patch(at + 1, 8'h00, value[7:0]);
    endfunction

    local function logic [7:0] random_next_header();
      case ($urandom_range(0, 7))
        0: return PROTO_TCP;
        1: return PROTO_UDP;
        2: return PROTO_ICMP;
        3: return PROTO_ICMPV6;
        4: return PROTO_NO_NEXT;
        5, 6: return random_ext_type();
        default: return 8'($urandom);
      endcase
    endfunction

    local function int find_fragment_header();
      for (int unsigned index = 0; index < ext_count && index < MAX_EXT_HEADERS; index++) begin
        if (ext_type[index] == EXT_FRAGMENT) begin
          return int'(index);
        end
      end
      return -1;
    endfunction

    function bit mutate(input mutation_e kind);
      int unsigned at;
      int unsigned index;
      int unsigned header_end;
      int value;
      int fragment;
      logic [12:0] offset;
      logic [15:0] field;
      void'(layout_only());
      header_end = l4_at + 8;
      case (kind)

        MUT_BIT_FLIP: begin
          repeat ($urandom_range(1, 3)) begin
            add_patch(random_header_byte(), 8'hFF, 8'(1 << $urandom_range(0, 7)));
          end
        end

        MUT_BYTE_OVERWRITE: begin
          repeat ($urandom_range(1, 3)) begin
            add_patch(random_header_byte(), 8'h00, 8'($urandom));
          end
        end

        // Cuts inside the upper-layer ports are favoured, the rest lands near the true length
        MUT_IPV4_TOTAL_LEN: begin
          if (!is_ipv4()) begin
            return 1'b0;
          end
          if ($urandom_range(0, 2) == 0) begin
            value = int'(l4_at) + int'($urandom_range(0, 4)) - int'(l3_at);
          end else begin
            value = random_length_near(layout_len - l3_at, 4 * int'(ihl) + 8);
          end
          patch_word(l3_at + 2, 16'(value));
        end

        MUT_IPV4_IHL: begin
          if (!is_ipv4()) begin
            return 1'b0;
          end
          add_patch(l3_at, 8'hF0, ($urandom_range(0, 1) == 0) ? 8'($urandom_range(0, 4)) :
                                   8'($urandom_range(0, 15)));
        end

        MUT_IPV6_PAYLOAD_LEN: begin
          if (!is_ipv6()) begin
            return 1'b0;
          end
          if ($urandom_range(0, 2) == 0) begin
            at = l4_at;
            if (ext_count != 0 && $urandom_range(0, 1) == 0) begin
              at = ext_at[$urandom_range(0, ext_count - 1)];
            end
            value = int'(at) + int'($urandom_range(0, 4)) - int'(l3_at + IPV6_FIXED_BYTES);
          end else begin
            value = random_length_near(layout_len - l3_at - IPV6_FIXED_BYTES, 96);
          end
          patch_word(l3_at + 4, 16'(value));
        end

        MUT_EXT_LEN: begin
          if (!is_ipv6() || ext_count == 0) begin
            return 1'b0;
          end
          index = $urandom_range(0, ext_count - 1);
          case ($urandom_range(0, 2))
            0: add_patch(ext_at[index] + 1, 8'h00, 8'($urandom));
            1: add_patch(ext_at[index] + 1, 8'h00, 8'($urandom_range(0, 15)));
            default: add_patch(ext_at[index] + 1, 8'hFF, 8'($urandom_range(1, 3)));
          endcase
        end

        MUT_NEXT_HEADER: begin
          if (is_ipv4()) begin
            at = l3_at + 9;
          end else if (is_ipv6()) begin
            at = l3_at + 6;
            if (ext_count != 0 && $urandom_range(0, 1) == 0) begin
              at = ext_at[$urandom_range(0, ext_count - 1)];
            end
          end else begin
            return 1'b0;
          end
          add_patch(at, 8'h00, random_next_header());
        end

        // Zero is drawn at times too, which clears an offset the seed already had
        MUT_FRAG_OFFSET: begin
          offset = ($urandom_range(0, 4) == 0) ? 13'h0 :
              ($urandom_range(0, 1) == 0) ? 13'($urandom_range(1, 8)) : 13'($urandom);
          if (is_ipv4()) begin
            add_patch(l3_at + 6, 8'hE0, {3'b000, offset[12:8]});
            add_patch(l3_at + 7, 8'h00, offset[7:0]);
          end else if (is_ipv6()) begin
            fragment = find_fragment_header();
            if (fragment < 0) begin
              if (ext_count < MAX_EXT_HEADERS - 1) begin
                ext_count++;
              end
              fragment = $urandom_range(0, ext_count - 1);
              ext_type[fragment] = EXT_FRAGMENT;
              ext_frag_offset[fragment] = offset;
            end else begin
              at = ext_at[fragment] + 2;
              add_patch(at, 8'h00, offset[12:5]);
              add_patch(at + 1, 8'h07, {offset[4:0], 3'b000});
            end
          end else begin
            return 1'b0;
          end
        end

        MUT_ETHER_TYPE: begin
          case ($urandom_range(0, 4))
            0: field = is_ipv4() ? ETHERTYPE_IPV6 : ETHERTYPE_IPV4;
            1: field = random_other_ether_type();
            2: field = ($urandom_range(0, 1) != 0) ? TPID_CTAG : TPID_STAG;
            3: field = ether_type ^ 16'(1 << $urandom_range(0, 15));
            default: field = 16'($urandom);
          endcase
          patch_word(l3_at - 2, field);
        end

        MUT_TPID: begin
          if (vlan_count == 0) begin
            at = 12;
          end else begin
            at = 12 + 4 * $urandom_range(0, vlan_count - 1);
          end
          case ($urandom_range(0, 4))
            0: field = TPID_CTAG;
            1: field = TPID_STAG;
            2: field = 16'h9100;
            3: field = ($urandom_range(0, 1) != 0) ? ETHERTYPE_IPV4 : ETHERTYPE_IPV6;
            default: field = 16'($urandom);
          endcase
          patch_word(at, field);
        end

        MUT_TRUNCATE: begin
          if (built_len == 0) begin
            return 1'b0;
          end
          if (header_end > built_len) begin
            header_end = built_len;
          end
          frame_len = int'(($urandom_range(0, 1) == 0) ? $urandom_range(0, header_end - 1) :
                                                          $urandom_range(0, built_len - 1));
        end

        // The whole window is replaced. Half the beats keep a plausible EtherType and version
        // so that the parser gets past the Ethernet checks.
        MUT_GARBAGE: begin
          for (index = 0; index < WINDOW_BYTES; index++) begin
            add_patch(index, 8'h00, 8'($urandom));
          end
          if ($urandom_range(0, 1) == 0) begin
            at = 12 + 4 * $urandom_range(0, MAX_VALID_TAGS);
            field = ($urandom_range(0, 1) != 0) ? ETHERTYPE_IPV6 : ETHERTYPE_IPV4;
            patch_word(at, field);
            add_patch(at + 2, 8'h0F, (field == ETHERTYPE_IPV6) ? 8'h60 : 8'h40);
          end
          case ($urandom_range(0, 2))
            0: frame_len = int'($urandom_range(0, WINDOW_BYTES));
            1: frame_len = int'($urandom_range(0, 300));
            default: frame_len = int'($urandom_range(0, MAX_FRAME_BYTES));
          endcase
        end

        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

  endclass

endpackage
