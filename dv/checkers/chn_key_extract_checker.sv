// Assertions on the key extractor ports and walk offsets.
module chn_key_extract_checker
  import chn_acl_pkg::*;
  import chn_ext_pkg::*;
#(
    localparam int unsigned WALK_READS = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           adm_ext_valid_s1,
    input logic                           adm_ext_gen_s1,
    input logic          [ IN_PORT_W-1:0] adm_ext_in_port_s1,
    input logic          [ PKT_LEN_W-1:0] adm_ext_pkt_len_s1,
    input chn_meta_t                      ext_hash_meta_s16,
    input chn_key_t                       ext_hash_key_s16,
    // walk state at the input of each read stage, step 1 in entry 0
    input logic          [WALK_READS-1:0] walk_read_valid,
    input chn_ext_walk_t [WALK_READS-1:0] walk_read_state
);

  localparam int unsigned IPV4_ADDR_W = 32;
  localparam logic [ADDR_W-IPV4_ADDR_W-1:0] IPV4_ADDR_LOW_ZERO = '0;

  typedef struct packed {
    logic                 valid;
    logic                 gen;
    logic [IN_PORT_W-1:0] in_port;
    logic [PKT_LEN_W-1:0] pkt_len;
  } history_t;

  // ---------------------------------------------------------------------------
  // INPUT HISTORY
  // ---------------------------------------------------------------------------
  // Reset with the extractor, so headers dropped by a reset leave no trace.
  // Entry n holds the header now in s(n+2).
  history_t [EXTRACT_LAT-1:0] history;
  history_t                   history_in;
  /* verilator lint_off UNUSEDSIGNAL */  // packet length
  history_t                   history_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign history_in = '{
          valid: adm_ext_valid_s1,
          gen: adm_ext_gen_s1,
          in_port: adm_ext_in_port_s1,
          pkt_len: adm_ext_pkt_len_s1
      };
  assign history_out = history[EXTRACT_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= {history[EXTRACT_LAT-2:0], history_in};
    end
  end

  // ---------------------------------------------------------------------------
  // KEY DECODE
  // ---------------------------------------------------------------------------
  logic     out_valid;
  chn_exc_e out_class;
  logic     addr_zero;
  logic     l4_zero;
  logic     family_ip;
  logic     protocol_ports;
  logic     protocol_icmp;

  assign out_valid = ext_hash_meta_s16.valid;
  assign out_class = ext_hash_meta_s16.exc_class;
  assign addr_zero = (ext_hash_key_s16.src_addr == '0) && (ext_hash_key_s16.dst_addr == '0);
  assign l4_zero = (ext_hash_key_s16.src_l4 == '0) && (ext_hash_key_s16.dst_l4 == '0);
  assign family_ip = (ext_hash_key_s16.family == FAMILY_IPV4)
      || (ext_hash_key_s16.family == FAMILY_IPV6);
  assign protocol_ports = (ext_hash_key_s16.protocol == 8'd6)
      || (ext_hash_key_s16.protocol == 8'd17);
  assign protocol_icmp = ((ext_hash_key_s16.family == FAMILY_IPV4)
      && (ext_hash_key_s16.protocol == 8'd1)) || ((ext_hash_key_s16.family == FAMILY_IPV6)
      && (ext_hash_key_s16.protocol == 8'd58));

  default clocking cb @(posedge clk);
  endclocking

  // The disable reads the asynchronous reset as data, which lint reports on
  // the reset net.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // TIMING AND METADATA
  // ---------------------------------------------------------------------------
  a_latency_forward :
  assert property (adm_ext_valid_s1 |-> ##EXTRACT_LAT ext_hash_meta_s16.valid);

  a_latency_backward :
  assert property (out_valid |-> history_out.valid);

  a_gen_carried :
  assert property (out_valid |-> ext_hash_meta_s16.gen == history_out.gen);

  a_in_port_carried :
  assert property (out_valid |-> ext_hash_key_s16.in_port == history_out.in_port);

  a_probe_clear :
  assert property (!ext_hash_meta_s16.probe);

  // ---------------------------------------------------------------------------
  // KEY FIELDS
  // ---------------------------------------------------------------------------
  a_family_legal :
  assert property (out_valid |-> ext_hash_key_s16.family != 2'd3);

  a_clean_is_ip :
  assert property (out_valid && (out_class == EXC_NONE) |-> family_ip);

  a_exception_l4_zero :
  assert property (out_valid && (out_class != EXC_NONE) |-> l4_zero);

  a_no_family_fields_zero :
  assert property (out_valid && (ext_hash_key_s16.family == FAMILY_NONE)
                   |-> addr_zero && (ext_hash_key_s16.protocol == '0) && l4_zero);

  a_not_ip_fields :
  assert property (out_valid && (out_class == EXC_NOT_IP)
                   |-> ext_hash_key_s16.family == FAMILY_NONE);

  a_ip_header_fields :
  assert property (out_valid && ((out_class == EXC_BAD_VER) || (out_class == EXC_BAD_IHL)
                   || (out_class == EXC_LEN_MISM))
                   |-> family_ip && addr_zero && (ext_hash_key_s16.protocol == '0));

  a_bad_ihl_ipv4 :
  assert property (out_valid && (out_class == EXC_BAD_IHL)
                   |-> ext_hash_key_s16.family == FAMILY_IPV4);

  a_fragment_family :
  assert property (out_valid && (out_class == EXC_FRAGMENT) |-> family_ip);

  // An IPv4 upper layer ends by byte 85, so only IPv6 reaches the window end.
  a_chain_past_ipv6 :
  assert property (out_valid && (out_class == EXC_CHAIN_PAST)
                   |-> ext_hash_key_s16.family == FAMILY_IPV6);

  a_ipv4_addr_low_zero :
  assert property (out_valid && (ext_hash_key_s16.family == FAMILY_IPV4)
                   |-> (ext_hash_key_s16.src_addr[ADDR_W-IPV4_ADDR_W-1:0] == IPV4_ADDR_LOW_ZERO)
                   && (ext_hash_key_s16.dst_addr[ADDR_W-IPV4_ADDR_W-1:0] == IPV4_ADDR_LOW_ZERO));

  a_icmp_high_zero :
  assert property (out_valid && (out_class == EXC_NONE) && protocol_icmp
                   |-> (ext_hash_key_s16.src_l4[L4_W-1:8] == '0)
                   && (ext_hash_key_s16.dst_l4[L4_W-1:8] == '0));

  a_other_protocol_l4_zero :
  assert property (out_valid && (out_class == EXC_NONE) && !protocol_ports && !protocol_icmp
                   |-> l4_zero);

  // ---------------------------------------------------------------------------
  // WALK OFFSETS
  // ---------------------------------------------------------------------------
  // The word muxes rely on these: every active offset is 2 modulo 4 and lies
  // at or above the first word its step can read.
  localparam int unsigned WALK_FIRST_OFFSET[WALK_READS] = '{
      WALK1_FIRST_OFFSET,
      WALK2_FIRST_OFFSET,
      WALK3_FIRST_OFFSET,
      WALK4_FIRST_OFFSET
  };

  for (genvar step = 0; step < WALK_READS; step++) begin : g_walk
    logic walk_active;

    assign walk_active = walk_read_valid[step] && (walk_read_state[step].exc_class == EXC_NONE)
        && !walk_read_state[step].upper_done;

    a_offset_phase :
    assert property (walk_active |-> walk_read_state[step].offset[1:0] == 2'(WORD_PHASE));

    a_offset_floor :
    assert property (walk_active
                     |-> walk_read_state[step].offset >= OFFSET_W'(WALK_FIRST_OFFSET[step]));

    // The walk state already obeys the key rules between the steps.
    a_stage_family :
    assert property (walk_read_valid[step] |-> walk_read_state[step].family != 2'd3);

    a_stage_clean_keep :
    assert property (walk_read_valid[step] && (walk_read_state[step].exc_class == EXC_NONE)
                     |-> walk_read_state[step].keep == KEEP_PROTOCOL);

    a_stage_l4_late :
    assert property (walk_read_valid[step] && ((walk_read_state[step].exc_class != EXC_NONE)
                     || !walk_read_state[step].upper_done)
                     |-> (walk_read_state[step].src_l4 == '0)
                     && (walk_read_state[step].dst_l4 == '0));
  end

  // The walk's end checks compare only with the datagram end, so the IP
  // header checks must leave it inside the frame.
  for (genvar step = 0; step < WALK_READS; step++) begin : g_walk_bounds
    logic                clean;
    logic [OFFSET_W-1:0] frame_length;

    assign clean = walk_read_valid[step] && (walk_read_state[step].exc_class == EXC_NONE);
    assign frame_length = OFFSET_W'(history[3*step+2].pkt_len);

    a_end_within_frame :
    assert property (clean |-> walk_read_state[step].datagram_end <= frame_length)
    else
      $error(
          "walk read %0d: datagram end %0d past the frame length %0d",
          step + 1,
          walk_read_state[step].datagram_end,
          frame_length
      );

  end

  a_walk1_offset_ceiling :
  assert property (walk_read_valid[0] && (walk_read_state[0].exc_class == EXC_NONE)
                   |-> walk_read_state[0].offset <= OFFSET_W'(WALK1_LAST_OFFSET));

endmodule

bind chn_key_extract chn_key_extract_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .adm_ext_valid_s1  (adm_ext_valid_s1),
    .adm_ext_gen_s1    (adm_ext_gen_s1),
    .adm_ext_in_port_s1(adm_ext_user_s1.in_port),
    .adm_ext_pkt_len_s1(adm_ext_user_s1.pkt_len),
    .ext_hash_meta_s16 (ext_hash_meta_s16),
    .ext_hash_key_s16  (ext_hash_key_s16),
    .walk_read_valid   ({stage_valid[13], stage_valid[10], stage_valid[7], stage_valid[4]}),
    .walk_read_state   ({walk_state_s13, walk_state_s10, walk_state_s7, walk_state_s4})
);
