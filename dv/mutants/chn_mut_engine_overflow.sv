// Update engine and overflow array joined as in the top, for the mutant equivalence proofs.
module chn_mut_engine_overflow
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES       = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY     = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 init_done,
    // commands and statuses
    input  logic                                                 csr_eng_cmd_valid,
    output logic                                                 eng_csr_cmd_ready,
    input  chn_cmd_t                                             csr_eng_cmd,
    output logic                                                 eng_csr_sts_valid,
    input  logic                                                 csr_eng_sts_ready,
    output chn_sts_t                                             eng_csr_sts,
    input  logic           [KICK_BOUND_W-1:0]                    csr_eng_kick_bound,
    output logic           [  NUM_TABLES-1:0][        OCC_W-1:0] eng_csr_occupancy,
    // probes and table answers
    output logic                                                 eng_hash_probe_valid,
    input  logic                                                 hash_eng_probe_ready,
    output chn_probe_t                                           eng_hash_probe,
    output logic                                                 eng_adm_probe_waiting,
    input  logic                                                 probe_rsp_valid_s21,
    input  chn_probe_rsp_t [  NUM_TABLES-1:0]                    tbl_eng_rsp_s21,
    // overflow lookup
    input  chn_meta_t                                            hash_ovf_meta_s16,
    input  chn_key_t                                             hash_ovf_key_s16,
    input  chn_desc_t                                            hash_ovf_desc_s16,
    output chn_hit_t                                             ovf_rsv_hit_s21,
    // table writes and state
    output chn_tbl_wr_t                                          eng_tbl_wr,
    output logic           [  NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits,
    output logic                                                 eng_gen,
    output chn_desc_t      [  NUM_TABLES-1:0]                    eng_tbl_desc,
    output chn_eng_state_e                                       eng_state
);

  chn_ovf_wr_t                                      eng_ovf_wr;
  logic        [OVERFLOW_ENTRIES-1:0]               ovf_eng_match_s21;
  logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid;

  chn_update_engine #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_update_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_eng_cmd_valid    (csr_eng_cmd_valid),
      .eng_csr_cmd_ready    (eng_csr_cmd_ready),
      .csr_eng_cmd          (csr_eng_cmd),
      .eng_csr_sts_valid    (eng_csr_sts_valid),
      .csr_eng_sts_ready    (csr_eng_sts_ready),
      .eng_csr_sts          (eng_csr_sts),
      .csr_eng_kick_bound   (csr_eng_kick_bound),
      .eng_csr_occupancy    (eng_csr_occupancy),
      .eng_hash_probe_valid (eng_hash_probe_valid),
      .hash_eng_probe_ready (hash_eng_probe_ready),
      .eng_hash_probe       (eng_hash_probe),
      .eng_adm_probe_waiting(eng_adm_probe_waiting),
      .probe_rsp_valid_s21  (probe_rsp_valid_s21),
      .tbl_eng_rsp_s21      (tbl_eng_rsp_s21),
      .ovf_eng_match_s21    (ovf_eng_match_s21),
      .ovf_eng_valid        (ovf_eng_valid),
      .eng_tbl_wr           (eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .eng_ovf_wr           (eng_ovf_wr),
      .eng_gen              (eng_gen),
      .eng_tbl_desc         (eng_tbl_desc),
      .eng_state            (eng_state)
  );

  chn_overflow #(
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_overflow (
      .clk              (clk),
      .rst_n            (rst_n),
      .hash_ovf_meta_s16(hash_ovf_meta_s16),
      .hash_ovf_key_s16 (hash_ovf_key_s16),
      .hash_ovf_desc_s16(hash_ovf_desc_s16),
      .eng_ovf_wr       (eng_ovf_wr),
      .ovf_rsv_hit_s21  (ovf_rsv_hit_s21),
      .ovf_eng_match_s21(ovf_eng_match_s21),
      .ovf_eng_valid    (ovf_eng_valid)
  );

endmodule
