// Key extractor: parses a header beat into the lookup key and its exception class.
module chn_key_extract
  import chn_acl_pkg::*;
  import chn_ext_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           adm_ext_valid_s1,
    input  logic                           adm_ext_gen_s1,
    input  logic          [HDR_DATA_W-1:0] adm_ext_data_s1,
    input  chn_hdr_user_t                  adm_ext_user_s1,
    output chn_meta_t                      ext_hash_meta_s16,
    output chn_key_t                       ext_hash_key_s16
);

  localparam int unsigned INPUT_STAGE = ADMIT_LAT;
  localparam int unsigned OUTPUT_STAGE = INPUT_STAGE + IP_HEADER_LAT + WALK_STEPS * WALK_STEP_LAT;

  localparam int unsigned WALK1_FIRST_WORD = chn_ext_word_of(WALK1_FIRST_OFFSET);
  localparam int unsigned WALK1_LAST_WORD = chn_ext_word_of(WALK1_LAST_OFFSET);
  localparam int unsigned WALK2_FIRST_WORD = chn_ext_word_of(WALK2_FIRST_OFFSET);
  localparam int unsigned WALK3_FIRST_WORD = chn_ext_word_of(WALK3_FIRST_OFFSET);
  localparam int unsigned WALK4_FIRST_WORD = chn_ext_word_of(WALK4_FIRST_OFFSET);
  localparam int unsigned WALK_LAST_WORD = chn_ext_word_of(WALK_LAST_OFFSET);

  localparam int unsigned WALK1_FIRST_BYTE = chn_ext_first_byte(WALK1_FIRST_WORD);
  localparam int unsigned WALK1_LAST_BYTE = chn_ext_last_byte(WALK1_LAST_WORD);
  localparam int unsigned WALK2_FIRST_BYTE = chn_ext_first_byte(WALK2_FIRST_WORD);
  localparam int unsigned WALK3_FIRST_BYTE = chn_ext_first_byte(WALK3_FIRST_WORD);
  localparam int unsigned WALK4_FIRST_BYTE = chn_ext_first_byte(WALK4_FIRST_WORD);

  if (INPUT_STAGE + EXTRACT_LAT != OUTPUT_STAGE) begin : g_latency_check
    $error("chn_key_extract is built for %0d stages", OUTPUT_STAGE - INPUT_STAGE);
  end

  // ---------------------------------------------------------------------------
  // VALID PIPELINE
  // ---------------------------------------------------------------------------
  logic [OUTPUT_STAGE:INPUT_STAGE] stage_valid;  // bit n: header in cycle n

  assign stage_valid[INPUT_STAGE] = adm_ext_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[OUTPUT_STAGE:INPUT_STAGE+1] <= '0;
    end else begin
      stage_valid[OUTPUT_STAGE:INPUT_STAGE+1] <= stage_valid[OUTPUT_STAGE-1:INPUT_STAGE];
    end
  end

  // ---------------------------------------------------------------------------
  // ETHERNET AND IP HEADER (s1 to s4)
  // ---------------------------------------------------------------------------
  logic          [HDR_BYTES-1:WALK1_FIRST_BYTE][7:0] beat_s4;
  chn_ext_walk_t                                     walk_state_s4;

  chn_ext_ip_header u_ip_header (
      .clk          (clk),
      .valid_s1     (stage_valid[1]),
      .valid_s2     (stage_valid[2]),
      .valid_s3     (stage_valid[3]),
      .gen_s1       (adm_ext_gen_s1),
      .data_s1      (adm_ext_data_s1),
      .user_s1      (adm_ext_user_s1),
      .beat_s4      (beat_s4),
      .walk_state_s4(walk_state_s4)
  );

  // ---------------------------------------------------------------------------
  // EXTENSION WALK AND UPPER LAYER (s4 to s16)
  // ---------------------------------------------------------------------------
  // Every stage keeps the bytes from step 2 on; bytes a later step cannot
  // read have no load and are removed in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [13:5][HDR_BYTES-1:WALK2_FIRST_BYTE][7:0] beat;  // entry n: beat in cycle n
  /* verilator lint_on UNUSEDSIGNAL */
  chn_ext_walk_t                                           walk_state_s7;
  chn_ext_walk_t                                           walk_state_s10;
  chn_ext_walk_t                                           walk_state_s13;
  // offsets and the walk flag end with the walk
  /* verilator lint_off UNUSEDSIGNAL */
  chn_ext_walk_t                                           walk_state_s16;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat bytes for the later steps
  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      beat[5] <= beat_s4[HDR_BYTES-1:WALK2_FIRST_BYTE];
    end
    for (int unsigned stage = 6; stage <= 13; stage++) begin
      if (stage_valid[stage-1]) begin
        beat[stage] <= beat[stage-1];
      end
    end
  end

  chn_ext_walk_step #(
      .FIRST_WORD(WALK1_FIRST_WORD),
      .LAST_WORD (WALK1_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step1 (
      .clk          (clk),
      .select_valid (stage_valid[4]),
      .check_valid  (stage_valid[5]),
      .advance_valid(stage_valid[6]),
      .state_in     (walk_state_s4),
      .beat_in      (beat_s4[WALK1_LAST_BYTE:WALK1_FIRST_BYTE]),
      .state_out    (walk_state_s7)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK2_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step2 (
      .clk          (clk),
      .select_valid (stage_valid[7]),
      .check_valid  (stage_valid[8]),
      .advance_valid(stage_valid[9]),
      .state_in     (walk_state_s7),
      .beat_in      (beat[7]),
      .state_out    (walk_state_s10)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK3_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step3 (
      .clk          (clk),
      .select_valid (stage_valid[10]),
      .check_valid  (stage_valid[11]),
      .advance_valid(stage_valid[12]),
      .state_in     (walk_state_s10),
      .beat_in      (beat[10][HDR_BYTES-1:WALK3_FIRST_BYTE]),
      .state_out    (walk_state_s13)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK4_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b1)
  ) u_walk_step4 (
      .clk          (clk),
      .select_valid (stage_valid[13]),
      .check_valid  (stage_valid[14]),
      .advance_valid(stage_valid[15]),
      .state_in     (walk_state_s13),
      .beat_in      (beat[13][HDR_BYTES-1:WALK4_FIRST_BYTE]),
      .state_out    (walk_state_s16)
  );

  // ---------------------------------------------------------------------------
  // KEY ASSEMBLY (s16)
  // ---------------------------------------------------------------------------
  // Fields not kept after an exception are zero
  always_comb begin
    ext_hash_key_s16 = '0;
    ext_hash_key_s16.in_port = walk_state_s16.in_port;
    ext_hash_key_s16.src_l4 = walk_state_s16.src_l4;
    ext_hash_key_s16.dst_l4 = walk_state_s16.dst_l4;
    if (walk_state_s16.keep >= KEEP_FAMILY) begin
      ext_hash_key_s16.family = walk_state_s16.family;
    end
    if (walk_state_s16.keep >= KEEP_ADDR) begin
      ext_hash_key_s16.src_addr = walk_state_s16.src_addr;
      ext_hash_key_s16.dst_addr = walk_state_s16.dst_addr;
    end
    if (walk_state_s16.keep >= KEEP_PROTOCOL) begin
      ext_hash_key_s16.protocol = walk_state_s16.next_header;
    end
  end

  always_comb begin
    ext_hash_meta_s16 = '0;
    ext_hash_meta_s16.valid = stage_valid[OUTPUT_STAGE];
    ext_hash_meta_s16.gen = walk_state_s16.gen;
    ext_hash_meta_s16.exc_class = walk_state_s16.exc_class;
  end

endmodule
