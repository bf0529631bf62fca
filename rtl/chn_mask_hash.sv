// Per-table key masking and H3 row hashing, with the probe injection point.
module chn_mask_hash
  import chn_acl_pkg::*;
  import chn_h3_pkg::*;
#(
    parameter int unsigned NUM_TABLES   = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // header from the extractor
    input  chn_meta_t                                            ext_hash_meta_s16,
    input  chn_key_t                                             ext_hash_key_s16,
    // probe from the engine
    input  logic                                                 eng_hash_probe_valid,
    output logic                                                 hash_eng_probe_ready,
    input  chn_probe_t                                           eng_hash_probe,
    input  chn_desc_t  [NUM_TABLES-1:0]                          eng_hash_tbl_desc,
    // to the overflow array
    output chn_meta_t                                            hash_ovf_meta_s16,
    output chn_key_t                                             hash_ovf_key_s16,
    output chn_desc_t                                            hash_ovf_desc_s16,
    // to the tables
    output chn_meta_t                                            hash_tbl_meta_s19,
    output logic       [NUM_TABLES-1:0][NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    output logic                                                 hash_tbl_readback_way_s19,
    output logic       [           1:0]                          hash_tbl_readback_slot_s19,
    output chn_key_t                                             hash_tbl_key_s19,
    output chn_key_t   [NUM_TABLES-1:0]                          hash_tbl_mask
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);

  // The XOR trees are cut after 44-bit key groups, about 22 XOR inputs per
  // group, and the seven group parities are combined in the next stage.
  localparam int unsigned HASH_GROUPS = 7;
  localparam int unsigned GROUP_W = KEY_W / HASH_GROUPS;

  if (GROUP_W * HASH_GROUPS != KEY_W || H3_KEY_W != KEY_W || H3_TABLES < NUM_TABLES
      || H3_OUT_W < ROW_BITS) begin : g_bad_config
    $error("chn_mask_hash: H3 matrices do not fit the key, tables or rows");
  end

  typedef logic [ROW_BITS-1:0] row_t;

  // ---------------------------------------------------------------------------
  // TABLE MASKS
  // ---------------------------------------------------------------------------
  // A mask register reloads only when its descriptor changes (set-tuple). The
  // key leaves for the tables unmasked, and each table registers its own
  // masked copy in s19. The engine changes a descriptor only while its table
  // is empty, so a key in flight never meets a new mask in a table that could
  // hit.
  chn_desc_t [NUM_TABLES-1:0] desc_q;
  chn_key_t  [NUM_TABLES-1:0] mask_q;

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_mask
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_q[table_index] <= '0;
        mask_q[table_index] <= '0;
      end else if (eng_hash_tbl_desc[table_index] != desc_q[table_index]) begin
        desc_q[table_index] <= eng_hash_tbl_desc[table_index];
        mask_q[table_index] <= chn_desc_mask(eng_hash_tbl_desc[table_index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S16 INPUT MUX
  // ---------------------------------------------------------------------------
  logic            header_s16;
  logic            probe_take_s16;
  chn_meta_t       meta_s16;
  chn_key_t        key_s16;
  chn_desc_t       desc_s16;
  chn_meta_t       meta_s17;
  chn_key_t        key_s17;
  logic            row_mode_s17;
  row_t            probe_row_s17;
  logic            readback_way_s17;
  logic      [1:0] readback_slot_s17;

  assign header_s16 = ext_hash_meta_s16.valid;
  assign hash_eng_probe_ready = !header_s16;
  assign probe_take_s16 = eng_hash_probe_valid && !header_s16;

  always_comb begin
    if (header_s16) begin
      meta_s16       = ext_hash_meta_s16;
      meta_s16.probe = 1'b0;
    end else begin
      meta_s16 = '{valid: 1'b0, probe: probe_take_s16, gen: 1'b0, exc_class: EXC_NONE};
    end
  end

  assign key_s16 = header_s16 ? ext_hash_key_s16 : eng_hash_probe.key;
  assign desc_s16 = header_s16 ? '0 : eng_hash_probe.desc;

  // The overflow array registers its own s17 copy, so the key register below
  // drives only the H3 trees and the s18 key.
  assign hash_ovf_meta_s16 = meta_s16;
  assign hash_ovf_key_s16 = key_s16;
  assign hash_ovf_desc_s16 = desc_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s17 <= '0;
    end else begin
      meta_s17 <= meta_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (header_s16 || probe_take_s16) begin
      key_s17 <= key_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (header_s16) begin
      row_mode_s17      <= 1'b0;
      probe_row_s17     <= '0;
      readback_way_s17  <= 1'b0;
      readback_slot_s17 <= '0;
    end else if (probe_take_s16) begin
      row_mode_s17      <= eng_hash_probe.row_mode;
      probe_row_s17     <= eng_hash_probe.row[ROW_BITS-1:0];
      readback_way_s17  <= eng_hash_probe.readback_way;
      readback_slot_s17 <= eng_hash_probe.readback_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // S17 MASK AND GROUP PARITIES
  // ---------------------------------------------------------------------------
  chn_meta_t                                                               meta_s18;
  chn_key_t                                                                key_s18;
  logic                                                                    row_mode_s18;
  row_t                                                                    probe_row_s18;
  logic                                                                    readback_way_s18;
  logic      [           1:0]                                              readback_slot_s18;
  logic      [NUM_TABLES-1:0][NUM_WAYS-1:0][HASH_GROUPS-1:0][ROW_BITS-1:0] parity_s18;
  logic                                                                    load_s18;

  assign load_s18 = meta_s17.valid || meta_s17.probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s18 <= '0;
    end else begin
      meta_s18 <= meta_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s18) begin
      key_s18           <= key_s17;
      row_mode_s18      <= row_mode_s17;
      probe_row_s18     <= probe_row_s17;
      readback_way_s18  <= readback_way_s17;
      readback_slot_s18 <= readback_slot_s17;
    end
  end

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    logic [KEY_W-1:0] masked_key_s17;

    assign masked_key_s17 = key_s17 & mask_q[table_index];

    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      for (genvar group = 0; group < HASH_GROUPS; group++) begin : g_group
        for (genvar row_bit = 0; row_bit < ROW_BITS; row_bit++) begin : g_bit
          always_ff @(posedge clk) begin
            if (load_s18) begin
              parity_s18[table_index][way][group][row_bit] <= ^(
                  masked_key_s17[group*GROUP_W+:GROUP_W]
                  & H3_COLUMN[table_index][way][row_bit][group*GROUP_W+:GROUP_W]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S18 ROW REGISTERS
  // ---------------------------------------------------------------------------
  chn_meta_t                                meta_s19;
  chn_key_t                                 key_s19;
  logic                                     readback_way_s19;
  logic      [           1:0]               readback_slot_s19;
  row_t      [NUM_TABLES-1:0][NUM_WAYS-1:0] row_s19;
  logic                                     load_s19;

  assign load_s19 = meta_s18.valid || meta_s18.probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s19 <= '0;
    end else begin
      meta_s19 <= meta_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s19) begin
      key_s19           <= key_s18;
      readback_way_s19  <= readback_way_s18;
      readback_slot_s19 <= readback_slot_s18;
    end
  end

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_row
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      row_t hash_s18;

      always_comb begin
        hash_s18 = '0;
        for (int unsigned group = 0; group < HASH_GROUPS; group++) begin
          hash_s18 ^= parity_s18[table_index][way][group];
        end
      end

      always_ff @(posedge clk) begin
        if (load_s19) begin
          row_s19[table_index][way] <= row_mode_s18 ? probe_row_s18 : hash_s18;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign hash_tbl_meta_s19 = meta_s19;
  assign hash_tbl_readback_way_s19 = readback_way_s19;
  assign hash_tbl_readback_slot_s19 = readback_slot_s19;
  assign hash_tbl_key_s19 = key_s19;
  assign hash_tbl_mask = mask_q;

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_out
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      assign hash_tbl_row_s19[table_index][way] = ROW_W'(row_s19[table_index][way]);
    end
  end

endmodule
