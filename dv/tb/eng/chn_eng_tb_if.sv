interface chn_eng_tb_if
  import chn_acl_pkg::*;
(
    input logic clk
);

  logic                                                     rst_n;
  logic                                                     init_done;

  // COMMANDS AND STATUSES
  logic                                                     csr_eng_cmd_valid;
  logic                                                     eng_csr_cmd_ready;
  chn_cmd_t                                                 csr_eng_cmd;
  logic                                                     eng_csr_sts_valid;
  logic                                                     csr_eng_sts_ready;
  chn_sts_t                                                 eng_csr_sts;
  logic           [        KICK_BOUND_W-1:0]                csr_eng_kick_bound;
  logic           [          MAX_TABLES-1:0][OCC_W-1:0]     eng_csr_occupancy;

  // PROBES
  logic                                                     eng_hash_probe_valid;
  logic                                                     hash_eng_probe_ready;
  chn_probe_t                                               eng_hash_probe;
  logic                                                     eng_adm_probe_waiting;
  logic                                                     probe_rsp_valid_s21;
  chn_probe_rsp_t [          MAX_TABLES-1:0]                tbl_eng_rsp_s21;
  logic           [MAX_OVERFLOW_ENTRIES-1:0]                ovf_eng_match_s21;
  logic           [MAX_OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0]  ovf_eng_valid;

  // WRITES
  chn_tbl_wr_t                                              eng_tbl_wr;
  logic           [          MAX_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits;
  chn_ovf_wr_t                                              eng_ovf_wr;

  // GENERATION, DESCRIPTORS AND STATE
  logic                                                     eng_gen;
  chn_desc_t      [          MAX_TABLES-1:0]                eng_tbl_desc;
  chn_eng_state_e                                           eng_state;

endinterface
