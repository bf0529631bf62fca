// Header admission under result credits and the probe bubble.
module chn_admission
  import chn_acl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           s_hdr_tvalid,
    output logic                           s_hdr_tready,
    input  logic          [HDR_DATA_W-1:0] s_hdr_tdata,
    input  logic          [HDR_USER_W-1:0] s_hdr_tuser,
    input  logic                           init_done,
    input  logic                           eng_adm_gen,
    input  logic                           eng_adm_probe_waiting,
    input  logic                           res_adm_credit_return,
    output logic                           adm_ext_valid_s1,
    output logic                           adm_ext_gen_s1,
    output logic          [HDR_DATA_W-1:0] adm_ext_data_s1,
    output chn_hdr_user_t                  adm_ext_user_s1
);

  logic                    hdr_accept_s0;
  logic                    bubble_block_s0;
  logic [BUBBLE_CNT_W-1:0] bubble_count_q;
  logic [    CREDIT_W-1:0] credit_count_q;
  logic [    CREDIT_W-1:0] credit_count_next;
  logic                    credit_count_en;
  logic                    credit_available_q;

  // ---------------------------------------------------------------------------
  // READY
  // ---------------------------------------------------------------------------
  // The credit flag resets low, so tready stays low in reset whatever
  // init_done does.
  assign bubble_block_s0 = (bubble_count_q == '0) && eng_adm_probe_waiting;
  assign s_hdr_tready = init_done && credit_available_q && !bubble_block_s0;
  assign hdr_accept_s0 = s_hdr_tvalid && s_hdr_tready;

  // ---------------------------------------------------------------------------
  // BUBBLE COUNTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_count_q <= '0;
    end else begin
      bubble_count_q <= bubble_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  // A return pulse lowers the count seen in the next cycle, which is the one
  // cycle of return latency that CREDIT_LIMIT allows for.
  assign credit_count_en = hdr_accept_s0 != res_adm_credit_return;

  always_comb begin
    credit_count_next = credit_count_q;
    if (credit_count_en) begin
      credit_count_next = hdr_accept_s0 ? credit_count_q + 1'b1 : credit_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
      credit_available_q <= 1'b0;
    end else begin
      if (credit_count_en) begin
        credit_count_q <= credit_count_next;
      end
      credit_available_q <= credit_count_next < CREDIT_W'(CREDIT_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ext_valid_s1 <= 1'b0;
    end else begin
      adm_ext_valid_s1 <= hdr_accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_accept_s0) begin
      adm_ext_gen_s1  <= eng_adm_gen;
      adm_ext_data_s1 <= s_hdr_tdata;
      adm_ext_user_s1 <= s_hdr_tuser;
    end
  end

endmodule
