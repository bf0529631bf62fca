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
    output chn_meta_t                      ext_hash_meta_s13,
    output chn_key_t                       ext_hash_key_s13
);

  localparam int unsigned INPUT_STAGE = ADMIT_LAT;
  localparam int unsigned OUTPUT_STAGE = 13;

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

  // Stage split assumes EXTRACT_LAT of 12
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
  // ETHERNET AND IP HEADER (s1 to s3)
  // ---------------------------------------------------------------------------
  logic          [HDR_BYTES-1:WALK1_FIRST_BYTE][7:0] beat_s3;
  chn_ext_walk_t                                     walk_state_s3;

  chn_ext_ip_header u_ip_header (
      .clk          (clk),
      .valid_s1     (stage_valid[1]),
      .valid_s2     (stage_valid[2]),
      .gen_s1       (adm_ext_gen_s1),
      .data_s1      (adm_ext_data_s1),
      .user_s1      (adm_ext_user_s1),
      .beat_s3      (beat_s3),
      .walk_state_s3(walk_state_s3)
  );

  // ---------------------------------------------------------------------------
  // EXTENSION WALK AND UPPER LAYER (s3 to s11)
  // ---------------------------------------------------------------------------
  logic          [HDR_BYTES-1:WALK2_FIRST_BYTE][7:0] beat_s4;
  logic          [HDR_BYTES-1:WALK2_FIRST_BYTE][7:0] beat_s5;
  logic          [HDR_BYTES-1:WALK3_FIRST_BYTE][7:0] beat_s6;
  logic          [HDR_BYTES-1:WALK3_FIRST_BYTE][7:0] beat_s7;
  logic          [HDR_BYTES-1:WALK4_FIRST_BYTE][7:0] beat_s8;
  logic          [HDR_BYTES-1:WALK4_FIRST_BYTE][7:0] beat_s9;
  chn_ext_walk_t                                     walk_state_s5;
  chn_ext_walk_t                                     walk_state_s7;
  chn_ext_walk_t                                     walk_state_s9;
  // offsets and the walk flag end with the walk
  /* verilator lint_off UNUSEDSIGNAL */
  chn_ext_walk_t                                     walk_state_s11;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat bytes for the later steps
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      beat_s4 <= beat_s3[HDR_BYTES-1:WALK2_FIRST_BYTE];
    end
    if (stage_valid[4]) begin
      beat_s5 <= beat_s4;
    end
    if (stage_valid[5]) begin
      beat_s6 <= beat_s5[HDR_BYTES-1:WALK3_FIRST_BYTE];
    end
    if (stage_valid[6]) begin
      beat_s7 <= beat_s6;
    end
    if (stage_valid[7]) begin
      beat_s8 <= beat_s7[HDR_BYTES-1:WALK4_FIRST_BYTE];
    end
    if (stage_valid[8]) begin
      beat_s9 <= beat_s8;
    end
  end

  chn_ext_walk_step #(
      .FIRST_WORD(WALK1_FIRST_WORD),
      .LAST_WORD (WALK1_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step1 (
      .clk         (clk),
      .read_valid  (stage_valid[3]),
      .decode_valid(stage_valid[4]),
      .state_in    (walk_state_s3),
      .beat_in     (beat_s3[WALK1_LAST_BYTE:WALK1_FIRST_BYTE]),
      .state_out   (walk_state_s5)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK2_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step2 (
      .clk         (clk),
      .read_valid  (stage_valid[5]),
      .decode_valid(stage_valid[6]),
      .state_in    (walk_state_s5),
      .beat_in     (beat_s5),
      .state_out   (walk_state_s7)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK3_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b0)
  ) u_walk_step3 (
      .clk         (clk),
      .read_valid  (stage_valid[7]),
      .decode_valid(stage_valid[8]),
      .state_in    (walk_state_s7),
      .beat_in     (beat_s7),
      .state_out   (walk_state_s9)
  );

  chn_ext_walk_step #(
      .FIRST_WORD(WALK4_FIRST_WORD),
      .LAST_WORD (WALK_LAST_WORD),
      .LAST_STEP (1'b1)
  ) u_walk_step4 (
      .clk         (clk),
      .read_valid  (stage_valid[9]),
      .decode_valid(stage_valid[10]),
      .state_in    (walk_state_s9),
      .beat_in     (beat_s9),
      .state_out   (walk_state_s11)
  );

  // ---------------------------------------------------------------------------
  // KEY ASSEMBLY (s11)
  // ---------------------------------------------------------------------------
  chn_key_t key_s11;
  chn_key_t key_s12;
  logic     gen_s12;
  chn_exc_e exc_class_s12;
  logic     gen_s13;
  chn_exc_e exc_class_s13;

  // Fields not kept after an exception are zero
  always_comb begin
    key_s11 = '0;
    key_s11.in_port = walk_state_s11.in_port;
    key_s11.src_l4 = walk_state_s11.src_l4;
    key_s11.dst_l4 = walk_state_s11.dst_l4;
    if (walk_state_s11.keep >= KEEP_FAMILY) begin
      key_s11.family = walk_state_s11.family;
    end
    if (walk_state_s11.keep >= KEEP_ADDR) begin
      key_s11.src_addr = walk_state_s11.src_addr;
      key_s11.dst_addr = walk_state_s11.dst_addr;
    end
    if (walk_state_s11.keep >= KEEP_PROTOCOL) begin
      key_s11.protocol = walk_state_s11.next_header;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      key_s12 <= key_s11;
      gen_s12 <= walk_state_s11.gen;
      exc_class_s12 <= walk_state_s11.exc_class;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT (s13)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (stage_valid[12]) begin
      ext_hash_key_s13 <= key_s12;
      gen_s13 <= gen_s12;
      exc_class_s13 <= exc_class_s12;
    end
  end

  always_comb begin
    ext_hash_meta_s13 = '0;
    ext_hash_meta_s13.valid = stage_valid[OUTPUT_STAGE];
    ext_hash_meta_s13.gen = gen_s13;
    ext_hash_meta_s13.exc_class = exc_class_s13;
  end

endmodule
