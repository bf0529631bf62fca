// Five-tuple access-control classifier, tuple space search over cuckoo tables.
module chn_acl_top
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // header stream
    input  logic                  s_hdr_tvalid,
    output logic                  s_hdr_tready,
    input  logic [HDR_DATA_W-1:0] s_hdr_tdata,
    input  logic [HDR_USER_W-1:0] s_hdr_tuser,
    // result stream
    output logic                  m_res_tvalid,
    input  logic                  m_res_tready,
    output logic [  RESULT_W-1:0] m_res_tdata,
    // control
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  irq
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  chn_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // INTERCONNECT
  // ---------------------------------------------------------------------------
  logic                                                                init_done;
  logic           [      NUM_TABLES-1:0]                               tbl_init_done;

  // admission to extractor
  logic                                                                adm_ext_valid_s1;
  logic                                                                adm_ext_gen_s1;
  logic           [      HDR_DATA_W-1:0]                               adm_ext_data_s1;
  chn_hdr_user_t                                                       adm_ext_user_s1;

  // extractor to mask and hash
  chn_meta_t                                                           ext_hash_meta_s16;
  chn_key_t                                                            ext_hash_key_s16;

  // mask and hash to overflow and tables
  chn_meta_t                                                           hash_ovf_meta_s16;
  chn_key_t                                                            hash_ovf_key_s16;
  chn_desc_t                                                           hash_ovf_desc_s16;
  chn_meta_t                                                           hash_tbl_meta_s19;
  logic           [      NUM_TABLES-1:0][     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19;
  logic                                                                hash_tbl_readback_way_s19;
  logic           [                 1:0]                               hash_tbl_readback_slot_s19;
  chn_key_t                                                            hash_tbl_key_s19;
  chn_key_t       [      NUM_TABLES-1:0]                               hash_tbl_mask;

  // write forwarding to tables
  chn_entry_t                                                          fwd_tbl_entry_s20;
  logic           [      NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            fwd_tbl_sync_bits_s20;

  // tables and overflow to resolver and engine
  chn_meta_t                                                           meta_s21;
  chn_hit_t       [      NUM_TABLES-1:0]                               tbl_rsv_hit_s21;
  chn_probe_rsp_t [      NUM_TABLES-1:0]                               tbl_eng_rsp_s21;
  chn_hit_t                                                            ovf_rsv_hit_s21;
  logic           [OVERFLOW_ENTRIES-1:0]                               ovf_eng_match_s21;
  logic           [OVERFLOW_ENTRIES-1:0][     NUM_GENS-1:0]            ovf_eng_valid;

  // resolver to result
  chn_meta_t                                                           rsv_res_meta_s26;
  chn_winner_t                                                         rsv_res_winner_s26;
  logic                                                                res_adm_credit_return;

  // engine
  logic                                                                eng_gen;
  logic                                                                eng_adm_probe_waiting;
  logic                                                                eng_hash_probe_valid;
  logic                                                                hash_eng_probe_ready;
  chn_probe_t                                                          eng_hash_probe;
  chn_desc_t      [      NUM_TABLES-1:0]                               eng_tbl_desc;
  chn_tbl_wr_t                                                         eng_tbl_wr;
  logic           [      NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits;
  chn_ovf_wr_t                                                         eng_ovf_wr;
  chn_eng_state_e                                                      eng_csr_state;

  // command and status
  logic                                                                csr_eng_cmd_valid;
  logic                                                                eng_csr_cmd_ready;
  chn_cmd_t                                                            csr_eng_cmd;
  logic                                                                eng_csr_sts_valid;
  logic                                                                csr_eng_sts_ready;
  chn_sts_t                                                            eng_csr_sts;
  logic           [    KICK_BOUND_W-1:0]                               csr_eng_kick_bound;
  logic           [       2*NUM_EXC-1:0]                               csr_res_exc_action;
  logic           [      NUM_TABLES-1:0][        OCC_W-1:0]            eng_csr_occupancy;

  // The AND of the table flags spans the table area and gates the header
  // accept, so it is registered once here for every unit that reads it.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_done <= &tbl_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  chn_admission u_admission (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_hdr_tvalid         (s_hdr_tvalid),
      .s_hdr_tready         (s_hdr_tready),
      .s_hdr_tdata          (s_hdr_tdata),
      .s_hdr_tuser          (s_hdr_tuser),
      .init_done            (init_done),
      .eng_adm_gen          (eng_gen),
      .eng_adm_probe_waiting(eng_adm_probe_waiting),
      .res_adm_credit_return(res_adm_credit_return),
      .adm_ext_valid_s1     (adm_ext_valid_s1),
      .adm_ext_gen_s1       (adm_ext_gen_s1),
      .adm_ext_data_s1      (adm_ext_data_s1),
      .adm_ext_user_s1      (adm_ext_user_s1)
  );

  // ---------------------------------------------------------------------------
  // KEY EXTRACTOR
  // ---------------------------------------------------------------------------
  chn_key_extract u_key_extract (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .adm_ext_valid_s1 (adm_ext_valid_s1),
      .adm_ext_gen_s1   (adm_ext_gen_s1),
      .adm_ext_data_s1  (adm_ext_data_s1),
      .adm_ext_user_s1  (adm_ext_user_s1),
      .ext_hash_meta_s16(ext_hash_meta_s16),
      .ext_hash_key_s16 (ext_hash_key_s16)
  );

  // ---------------------------------------------------------------------------
  // MASK AND HASH
  // ---------------------------------------------------------------------------
  chn_mask_hash #(
      .NUM_TABLES  (NUM_TABLES),
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_mask_hash (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ext_hash_meta_s16         (ext_hash_meta_s16),
      .ext_hash_key_s16          (ext_hash_key_s16),
      .eng_hash_probe_valid      (eng_hash_probe_valid),
      .hash_eng_probe_ready      (hash_eng_probe_ready),
      .eng_hash_probe            (eng_hash_probe),
      .eng_hash_tbl_desc         (eng_tbl_desc),
      .hash_ovf_meta_s16         (hash_ovf_meta_s16),
      .hash_ovf_key_s16          (hash_ovf_key_s16),
      .hash_ovf_desc_s16         (hash_ovf_desc_s16),
      .hash_tbl_meta_s19         (hash_tbl_meta_s19),
      .hash_tbl_row_s19          (hash_tbl_row_s19),
      .hash_tbl_readback_way_s19 (hash_tbl_readback_way_s19),
      .hash_tbl_readback_slot_s19(hash_tbl_readback_slot_s19),
      .hash_tbl_key_s19          (hash_tbl_key_s19),
      .hash_tbl_mask             (hash_tbl_mask)
  );

  // ---------------------------------------------------------------------------
  // WRITE FORWARDING
  // ---------------------------------------------------------------------------
  chn_write_forward #(
      .NUM_TABLES(NUM_TABLES)
  ) u_write_forward (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .eng_tbl_wr           (eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .fwd_tbl_entry_s20    (fwd_tbl_entry_s20),
      .fwd_tbl_sync_bits_s20(fwd_tbl_sync_bits_s20)
  );

  // ---------------------------------------------------------------------------
  // TUPLE TABLES
  // ---------------------------------------------------------------------------
  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    chn_tuple_table #(
        .ROWS_PER_WAY(ROWS_PER_WAY),
        .TABLE_INDEX (table_index)
    ) u_tuple_table (
        .clk                       (clk),
        .rst_n                     (rst_sync_n),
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
        .tbl_rsv_hit_s21           (tbl_rsv_hit_s21[table_index]),
        .tbl_eng_rsp_s21           (tbl_eng_rsp_s21[table_index]),
        .tbl_init_done             (tbl_init_done[table_index])
    );
  end

  chn_pipe_delay #(
      .WIDTH($bits(chn_meta_t)),
      .DEPTH(TABLE_LAT)
  ) u_meta_delay (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .data_in (hash_tbl_meta_s19),
      .data_out(meta_s21)
  );

  // ---------------------------------------------------------------------------
  // OVERFLOW ARRAY
  // ---------------------------------------------------------------------------
  chn_overflow #(
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_overflow (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .hash_ovf_meta_s16(hash_ovf_meta_s16),
      .hash_ovf_key_s16 (hash_ovf_key_s16),
      .hash_ovf_desc_s16(hash_ovf_desc_s16),
      .eng_ovf_wr       (eng_ovf_wr),
      .ovf_rsv_hit_s21  (ovf_rsv_hit_s21),
      .ovf_eng_match_s21(ovf_eng_match_s21),
      .ovf_eng_valid    (ovf_eng_valid)
  );

  // ---------------------------------------------------------------------------
  // PRIORITY RESOLVER AND RESULT
  // ---------------------------------------------------------------------------
  chn_resolver #(
      .NUM_TABLES(NUM_TABLES)
  ) u_resolver (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .meta_s21          (meta_s21),
      .tbl_rsv_hit_s21   (tbl_rsv_hit_s21),
      .ovf_rsv_hit_s21   (ovf_rsv_hit_s21),
      .rsv_res_meta_s26  (rsv_res_meta_s26),
      .rsv_res_winner_s26(rsv_res_winner_s26)
  );

  chn_result u_result (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .rsv_res_meta_s26     (rsv_res_meta_s26),
      .rsv_res_winner_s26   (rsv_res_winner_s26),
      .csr_res_exc_action   (csr_res_exc_action),
      .m_res_tvalid         (m_res_tvalid),
      .m_res_tready         (m_res_tready),
      .m_res_tdata          (m_res_tdata),
      .res_adm_credit_return(res_adm_credit_return)
  );

  // ---------------------------------------------------------------------------
  // UPDATE ENGINE
  // ---------------------------------------------------------------------------
  chn_update_engine #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_update_engine (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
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
      .probe_rsp_valid_s21  (meta_s21.probe),
      .tbl_eng_rsp_s21      (tbl_eng_rsp_s21),
      .ovf_eng_match_s21    (ovf_eng_match_s21),
      .ovf_eng_valid        (ovf_eng_valid),
      .eng_tbl_wr           (eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .eng_ovf_wr           (eng_ovf_wr),
      .eng_gen              (eng_gen),
      .eng_tbl_desc         (eng_tbl_desc),
      .eng_state            (eng_csr_state)
  );

  // ---------------------------------------------------------------------------
  // COMMAND AND STATUS
  // ---------------------------------------------------------------------------
  chn_csr #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .csr_eng_cmd_valid (csr_eng_cmd_valid),
      .eng_csr_cmd_ready (eng_csr_cmd_ready),
      .csr_eng_cmd       (csr_eng_cmd),
      .eng_csr_sts_valid (eng_csr_sts_valid),
      .csr_eng_sts_ready (csr_eng_sts_ready),
      .eng_csr_sts       (eng_csr_sts),
      .csr_eng_kick_bound(csr_eng_kick_bound),
      .csr_res_exc_action(csr_res_exc_action),
      .eng_csr_gen       (eng_gen),
      .eng_csr_state     (eng_csr_state),
      .eng_csr_tbl_desc  (eng_tbl_desc),
      .init_done         (init_done),
      .irq               (irq),
      .m_res_tvalid      (m_res_tvalid),
      .m_res_tready      (m_res_tready),
      .m_res_tdata       (m_res_tdata),
      .ovf_csr_valid     (ovf_eng_valid),
      .eng_csr_occupancy (eng_csr_occupancy)
  );

endmodule
