// The std package is imported by name, because once Verilator 5.052 has compiled a covergroup
// it no longer finds mailbox in the packages that follow.
interface chn_tb_if
  import std::*;
  import chn_tb_defs_pkg::*;
(
    input logic clk
);

  logic rst_n;
  longint unsigned cycle = 0;  // posedges since time zero

  // HEADER STREAM
  logic s_hdr_tvalid;
  logic s_hdr_tready;
  logic [HDR_DATA_W-1:0] s_hdr_tdata;
  logic [HDR_USER_W-1:0] s_hdr_tuser;

  // RESULT STREAM
  logic m_res_tvalid;
  logic m_res_tready;
  logic [RESULT_W-1:0] m_res_tdata;

  // CONTROL
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [CSR_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [CSR_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [CSR_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // TEST-PLAN COVER POINTS
  // Tests and scoreboards count each event, and a cover property takes every change of a count.
  int unsigned generation_switch_count = 0;  // result of the other generation than the last
  int unsigned empty_queue_count = 0;
  int unsigned sink_ready_count = 0;
  int unsigned kick_under_traffic_count = 0;
  int unsigned moved_rule_delete_count = 0;
  int unsigned bound_failure_count = 0;
  int unsigned elephant_move_count = 0;
  int unsigned second_spill_table_count = 0;
  int unsigned spill_read_at_push_count = 0;
  int unsigned spill_read_after_push_count = 0;
  int unsigned reset_in_kick_count = 0;
  int unsigned reset_in_flight_count = 0;
  int unsigned tready_rise_offered_count = 0;

  c_generation_switch :
  cover property (@(posedge clk) $changed(generation_switch_count));

  c_empty_queue_latency :
  cover property (@(posedge clk) $changed(empty_queue_count));

  c_sink_ready_latency :
  cover property (@(posedge clk) $changed(sink_ready_count));

  c_kick_under_traffic :
  cover property (@(posedge clk) $changed(kick_under_traffic_count));

  c_moved_rule_delete :
  cover property (@(posedge clk) $changed(moved_rule_delete_count));

  c_bound_failure :
  cover property (@(posedge clk) $changed(bound_failure_count));

  c_elephant_move :
  cover property (@(posedge clk) $changed(elephant_move_count));

  c_second_spill_table :
  cover property (@(posedge clk) $changed(second_spill_table_count));

  c_spill_read_at_push :
  cover property (@(posedge clk) $changed(spill_read_at_push_count));

  c_spill_read_after_push :
  cover property (@(posedge clk) $changed(spill_read_after_push_count));

  c_reset_in_kick :
  cover property (@(posedge clk) $changed(reset_in_kick_count));

  c_reset_in_flight :
  cover property (@(posedge clk) $changed(reset_in_flight_count));

  c_tready_rise_offered :
  cover property (@(posedge clk) $changed(tready_rise_offered_count));

  // Exception classes and actions of the results
  covergroup cg_exc_action with function sample (int unsigned exc_class, int unsigned action);
    cp_class: coverpoint exc_class {
      bins truncated = {1};
      bins bad_version = {2};
      bins bad_ihl = {3};
      bins length_mismatch = {4};
      bins past_window = {5};
      bins fragment = {6};
      bins not_ip = {7};
    }
    cp_action: coverpoint action {
      bins classify = {ACTION_CLASSIFY};
      bins permit = {ACTION_PERMIT};
      bins drop = {ACTION_DROP};
      bins trap = {ACTION_TRAP};
    }
    x_class_action: cross cp_class, cp_action;
  endgroup

  // Classify hits on the exact key of a header of each class
  covergroup cg_exact_hit with function sample (int unsigned exc_class);
    cp_class: coverpoint exc_class {
      bins well_formed = {0};
      bins truncated = {1};
      bins bad_version = {2};
      bins bad_ihl = {3};
      bins length_mismatch = {4};
      bins past_window = {5};
      bins fragment = {6};
      bins not_ip = {7};
    }
  endgroup

  // Mutation operators and the classes of the mutated headers
  covergroup cg_mutation with function sample (int unsigned operator);
    cp_operator: coverpoint operator {
      bins bit_flip = {chn_frame_pkg::MUT_BIT_FLIP};
      bins byte_overwrite = {chn_frame_pkg::MUT_BYTE_OVERWRITE};
      bins ipv4_total_len = {chn_frame_pkg::MUT_IPV4_TOTAL_LEN};
      bins ipv4_ihl = {chn_frame_pkg::MUT_IPV4_IHL};
      bins ipv6_payload_len = {chn_frame_pkg::MUT_IPV6_PAYLOAD_LEN};
      bins ext_len = {chn_frame_pkg::MUT_EXT_LEN};
      bins next_header = {chn_frame_pkg::MUT_NEXT_HEADER};
      bins frag_offset = {chn_frame_pkg::MUT_FRAG_OFFSET};
      bins ether_type = {chn_frame_pkg::MUT_ETHER_TYPE};
      bins tpid = {chn_frame_pkg::MUT_TPID};
      bins truncate = {chn_frame_pkg::MUT_TRUNCATE};
      bins garbage = {chn_frame_pkg::MUT_GARBAGE};
    }
  endgroup

  covergroup cg_campaign_class with function sample (int unsigned exc_class);
    cp_class: coverpoint exc_class {
      bins well_formed = {0};
      bins truncated = {1};
      bins bad_version = {2};
      bins bad_ihl = {3};
      bins length_mismatch = {4};
      bins past_window = {5};
      bins fragment = {6};
      bins not_ip = {7};
    }
  endgroup

  // Classes of the capture packets
  covergroup cg_capture_class with function sample (int unsigned exc_class);
    cp_class: coverpoint exc_class {
      bins well_formed = {0};
      bins truncated = {1};
      bins bad_version = {2};
      bins bad_ihl = {3};
      bins length_mismatch = {4};
      bins past_window = {5};
      bins fragment = {6};
      bins not_ip = {7};
    }
  endgroup

  // PKT_COUNT reads 0, 1 and 2 cycles after the result that crossed a power of two
  covergroup cg_count_carry with function sample (int unsigned width, int unsigned delay);
    cp_width: coverpoint width {
      bins carry_24 = {24}; bins carry_32 = {32}; bins carry_40 = {40}; bins carry_48 = {48};
    }
    cp_delay: coverpoint delay {bins same_cycle = {0}; bins one_cycle = {1}; bins two_cycles = {2};}
    x_width_delay: cross cp_width, cp_delay;
  endgroup

  // COUNT_HI read after the crossing for a counter word read before it
  covergroup cg_count_hi_carry with function sample (int unsigned width);
    cp_width: coverpoint width {bins carry_32 = {32}; bins carry_40 = {40}; bins carry_48 = {48};}
  endgroup

  cg_exc_action exc_action_cover = new();
  cg_exact_hit exact_hit_cover = new();
  cg_mutation mutation_cover = new();
  cg_campaign_class campaign_class_cover = new();
  cg_capture_class capture_class_cover = new();
  cg_count_carry count_carry_cover = new();
  cg_count_hi_carry count_hi_carry_cover = new();

  function automatic void cover_exc_action(int unsigned seen_class, int unsigned seen_action);
    exc_action_cover.sample(seen_class, seen_action);
  endfunction

  function automatic void cover_exact_hit(int unsigned seen_class);
    exact_hit_cover.sample(seen_class);
  endfunction

  function automatic void cover_mutation(int unsigned applied);
    mutation_cover.sample(applied);
  endfunction

  function automatic void cover_campaign_class(int unsigned seen_class);
    campaign_class_cover.sample(seen_class);
  endfunction

  function automatic void cover_capture_class(int unsigned seen_class);
    capture_class_cover.sample(seen_class);
  endfunction

  function automatic void cover_count_carry(int unsigned carry_width, int unsigned read_delay);
    count_carry_cover.sample(carry_width, read_delay);
  endfunction

  function automatic void cover_count_hi_carry(int unsigned carry_width);
    count_hi_carry_cover.sample(carry_width);
  endfunction

endinterface
