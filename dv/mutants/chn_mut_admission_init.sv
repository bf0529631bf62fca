// Header admission with the tuple tables that drive its init_done, as in the top.
/* verilator lint_off PINCONNECTEMPTY */
module chn_mut_admission_init
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES   = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    // header stream
    input  logic                                                         s_hdr_tvalid,
    output logic                                                         s_hdr_tready,
    input  logic          [HDR_DATA_W-1:0]                               s_hdr_tdata,
    input  logic          [HDR_USER_W-1:0]                               s_hdr_tuser,
    // engine and result queue
    input  logic                                                         eng_adm_gen,
    input  logic                                                         eng_adm_probe_waiting,
    input  logic                                                         res_adm_credit_return,
    output logic                                                         adm_ext_valid_s1,
    output logic                                                         adm_ext_gen_s1,
    output logic          [HDR_DATA_W-1:0]                               adm_ext_data_s1,
    output chn_hdr_user_t                                                adm_ext_user_s1,
    // table inputs
    input  chn_meta_t                                                    hash_tbl_meta_s19,
    input  logic          [NUM_TABLES-1:0][     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    input  logic                                                         hash_tbl_readback_way_s19,
    input  logic          [           1:0]                               hash_tbl_readback_slot_s19,
    input  chn_key_t                                                     hash_tbl_key_s19,
    input  chn_key_t      [NUM_TABLES-1:0]                               hash_tbl_mask,
    input  chn_tbl_wr_t                                                  eng_tbl_wr,
    input  logic          [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits,
    input  chn_entry_t                                                   fwd_tbl_entry_s20,
    input  logic          [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            fwd_tbl_sync_bits_s20
);

  logic                  init_done;
  logic [NUM_TABLES-1:0] tbl_init_done;

  assign init_done = &tbl_init_done;

  chn_admission u_admission (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_hdr_tvalid         (s_hdr_tvalid),
      .s_hdr_tready         (s_hdr_tready),
      .s_hdr_tdata          (s_hdr_tdata),
      .s_hdr_tuser          (s_hdr_tuser),
      .init_done            (init_done),
      .eng_adm_gen          (eng_adm_gen),
      .eng_adm_probe_waiting(eng_adm_probe_waiting),
      .res_adm_credit_return(res_adm_credit_return),
      .adm_ext_valid_s1     (adm_ext_valid_s1),
      .adm_ext_gen_s1       (adm_ext_gen_s1),
      .adm_ext_data_s1      (adm_ext_data_s1),
      .adm_ext_user_s1      (adm_ext_user_s1)
  );

  // TABLES
  // Only their initialization reaches admission; hits and probe answers are left open.
  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    chn_tuple_table #(
        .ROWS_PER_WAY(ROWS_PER_WAY),
        .TABLE_INDEX (table_index)
    ) u_tuple_table (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .hash_tbl_meta_s19         (hash_tbl_meta_s19),
        .hash_tbl_row_s19          (hash_tbl_row_s19[table_index]),
        .hash_tbl_readback_way_s19 (hash_tbl_readback_way_s19),
        .hash_tbl_readback_slot_s19(hash_tbl_readback_slot_s19),
        .hash_tbl_key_s19          (hash_tbl_key_s19),
        .hash_tbl_mask             (hash_tbl_mask[table_index]),
        .eng_tbl_wr                (eng_tbl_wr),
        .eng_tbl_sync_bits         (eng_tbl_sync_bits[table_index]),
        .fwd_tbl_entry_s20         (fwd_tbl_entry_s20),
        .fwd_tbl_sync_bits_s20     (fwd_tbl_sync_bits_s20[table_index]),
        .tbl_rsv_hit_s21           (),
        .tbl_eng_rsp_s21           (),
        .tbl_init_done             (tbl_init_done[table_index])
    );
  end

endmodule
