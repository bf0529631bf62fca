class chn_tb_stimulus;
  chn_frame_pkg::chn_frame frame;

  function new();
    frame = new();
  endfunction

  function logic [IN_PORT_W-1:0] random_port();
    return IN_PORT_W'($urandom);
  endfunction

  function chn_tb_header from_frame(string kind, logic [IN_PORT_W-1:0] in_port);
    chn_tb_header header = new();
    frame.build(header.data, header.pkt_len);
    header.in_port = in_port;
    header.kind = kind;
    header.parse();
    return header;
  endfunction

  // FRAMES
  function chn_tb_header random_valid();
    frame.randomize_valid();
    return from_frame("random", random_port());
  endfunction

  function chn_tb_header random_corrupt();
    frame.randomize_valid();
    frame.corrupt();
    return from_frame("corrupt", random_port());
  endfunction

  function chn_tb_header ipv6(logic [ADDR_W-1:0] src_addr, logic [ADDR_W-1:0] dst_addr,
                              string kind = "ipv6");
    frame.set_defaults();
    frame.ether_type = chn_frame_pkg::ETHERTYPE_IPV6;
    frame.src_addr = src_addr;
    frame.dst_addr = dst_addr;
    frame.protocol = chn_frame_pkg::PROTO_UDP;
    frame.src_port = 16'($urandom);
    frame.dst_port = 16'($urandom);
    return from_frame(kind, random_port());
  endfunction

  function chn_tb_header ipv4(logic [31:0] src_addr, logic [31:0] dst_addr, string kind = "ipv4");
    frame.set_defaults();
    frame.ether_type = chn_frame_pkg::ETHERTYPE_IPV4;
    frame.src_addr = {src_addr, 96'h0};
    frame.dst_addr = {dst_addr, 96'h0};
    frame.protocol = chn_frame_pkg::PROTO_TCP;
    frame.src_port = 16'($urandom);
    frame.dst_port = 16'($urandom);
    return from_frame(kind, random_port());
  endfunction

  function chn_tb_header non_ip(logic [15:0] ether_type, string kind = "non-ip");
    frame.set_defaults();
    frame.ether_type = ether_type;
    frame.payload_len = 46;
    return from_frame(kind, random_port());
  endfunction

  // DESCRIPTORS
  // Short prefixes are favoured so that rules drawn from a few keys overlap.
  function desc_t random_desc();
    int unsigned addr_lengths[8] = '{0, 0, 0, 8, 16, 24, 32, 128};
    int unsigned l4_lengths[4] = '{0, 0, 8, 16};
    desc_t desc;
    desc.src_addr_len = 8'(addr_lengths[$urandom_range(0, 7)]);
    desc.dst_addr_len = 8'(addr_lengths[$urandom_range(0, 7)]);
    desc.src_l4_len = 5'(l4_lengths[$urandom_range(0, 3)]);
    desc.dst_l4_len = 5'(l4_lengths[$urandom_range(0, 3)]);
    desc.protocol_len = $urandom_range(0, 2) == 0 ? 4'd8 : 4'd0;
    desc.family_len = $urandom_range(0, 1) == 0 ? 2'd2 : 2'd0;
    desc.in_port_len = $urandom_range(0, 5) == 0 ? 4'($urandom_range(1, 10)) : 4'd0;
    return desc;
  endfunction

  function desc_t illegal_desc();
    desc_t desc = random_desc();
    case ($urandom_range(0, 6))
      0: desc.src_addr_len = 8'($urandom_range(129, 255));
      1: desc.dst_addr_len = 8'($urandom_range(129, 255));
      2: desc.src_l4_len = 5'($urandom_range(17, 31));
      3: desc.dst_l4_len = 5'($urandom_range(17, 31));
      4: desc.protocol_len = 4'($urandom_range(9, 15));
      5: desc.family_len = 2'd3;
      default: desc.in_port_len = 4'($urandom_range(11, 15));
    endcase
    return desc;
  endfunction

  // PRIORITIES AND RULE INDICES
  // Seven draws in eight come from four shared priorities and from eight indices around 2^13,
  // so that the tie-breaks on rule index, table and overflow still decide many results while
  // both fields reach their top bits.
  function int unsigned random_priority();
    int unsigned shared[4] = '{'h0000, 'h7FFF, 'h8000, 'hFFFF};
    if ($urandom_range(0, 7) == 0) begin
      return $urandom_range(0, (1 << RULE_PRIORITY_W) - 1);
    end
    return shared[$urandom_range(0, 3)];
  endfunction

  function int unsigned random_rule_index();
    if ($urandom_range(0, 7) == 0) begin
      return $urandom_range(0, (1 << RULE_INDEX_W) - 1);
    end
    return (1 << (RULE_INDEX_W - 1)) - 4 + $urandom_range(0, 7);
  endfunction

  // Uniform over the field, with one draw in sixteen at zero or at the top value so that both
  // ends occur in every test.
  function int unsigned full_range(int unsigned width);
    int unsigned top = (1 << width) - 1;
    if ($urandom_range(0, 15) == 0) begin
      return ($urandom_range(0, 1) == 1) ? top : 0;
    end
    return $urandom_range(0, top);
  endfunction

  // Keeps the masked bits of a pool key and randomizes the rest, which the block must ignore.
  function key_t rule_key(key_t key, desc_t desc);
    logic [32*CMD_KEY_WORDS-1:0] noise;
    key_t mask = desc_mask(desc);
    for (int unsigned word = 0; word < CMD_KEY_WORDS; word++) begin
      noise[32*word+:32] = $urandom;
    end
    return (key & mask) | (key_t'(noise) & ~mask);
  endfunction
endclass
