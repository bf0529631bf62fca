// One step of the extension header walk, or the upper-layer read, in three stages.
module chn_ext_walk_step
  import chn_acl_pkg::*;
  import chn_ext_pkg::*;
#(
    parameter int unsigned FIRST_WORD = 0,  // lowest word an active offset can name
    parameter int unsigned LAST_WORD = 31,
    parameter bit LAST_STEP = 1'b0,  // an extension header here is the fourth
    localparam int unsigned FIRST_BYTE = chn_ext_first_byte(FIRST_WORD),
    localparam int unsigned LAST_BYTE = chn_ext_last_byte(LAST_WORD)
) (
    input  logic                                      clk,
    input  logic                                      select_valid,   // slot valid at the input
    input  logic                                      check_valid,    // same slot one cycle later
    input  logic                                      advance_valid,  // same slot two cycles later
    input  chn_ext_walk_t                             state_in,
    input  logic          [LAST_BYTE:FIRST_BYTE][7:0] beat_in,
    output chn_ext_walk_t                             state_out
);

  localparam int unsigned PAD_LAST_BYTE = chn_ext_first_byte(LAST_WORD) + WORD_BYTES - 1;

  typedef logic [WORD_BYTES-1:0][7:0] word_t;  // byte i is at offset + i

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  logic         [PAD_LAST_BYTE:FIRST_BYTE][7:0] padded_beat;
  word_t                                        read_word;
  chn_ext_hdr_e                                 hdr_kind;
  logic                                         needs_bytes;
  logic         [            OFFSET_W-1:0]      short_last_byte;  // offset + 1
  logic         [            OFFSET_W-1:0]      long_last_byte;  // offset + 3
  logic         [            OFFSET_W-1:0]      last_byte;

  // Bytes past the window read as zero
  always_comb begin
    padded_beat = '0;
    padded_beat[LAST_BYTE:FIRST_BYTE] = beat_in;
  end

  // Word mux, AND-OR over the words the offset can name
  // An offset outside the range belongs to a header that has already ended or
  // fails the window or datagram check, so its word is unused.
  always_comb begin
    read_word = '0;
    for (int unsigned word = FIRST_WORD; word <= LAST_WORD; word++) begin
      if (state_in.offset[WORD_PHASE+:WORD_INDEX_W] == WORD_INDEX_W'(word)) begin
        read_word |= padded_beat[chn_ext_first_byte(word)+:WORD_BYTES];
      end
    end
  end

  // Last byte the header needs
  assign hdr_kind = chn_ext_hdr_kind(state_in.family, state_in.next_header);

  // The offset is 2 modulo 4, so offset + 1 only sets the low bits and
  // offset + 3 only increments the word index.
  assign short_last_byte = {state_in.offset[OFFSET_W-1:WORD_PHASE], 2'b11};
  assign long_last_byte = {state_in.offset[OFFSET_W-1:WORD_PHASE] + 1'b1, 2'b01};

  always_comb begin
    needs_bytes = 1'b1;
    last_byte   = short_last_byte;
    unique case (hdr_kind)
      HDR_PORTS, HDR_FRAGMENT: last_byte = long_last_byte;
      HDR_ICMP, HDR_OPTIONS, HDR_AUTH: last_byte = short_last_byte;
      default: needs_bytes = 1'b0;
    endcase
  end

  chn_ext_walk_t                select_state_q;
  chn_ext_hdr_e                 select_kind_q;
  word_t                        select_word_q;
  logic                         select_needs_q;
  logic          [OFFSET_W-1:0] select_last_byte_q;

  always_ff @(posedge clk) begin
    if (select_valid) begin
      select_state_q <= state_in;
      select_kind_q <= hdr_kind;
      select_word_q <= read_word;
      select_needs_q <= needs_bytes;
      select_last_byte_q <= last_byte;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  logic [OFFSET_W-1:0] hdr_length;
  logic                over_end;
  logic                past_window;

  // The datagram end never lies past LEN once the IP header checks have
  // passed, so only the end is compared here.
  assign over_end = select_needs_q && (select_last_byte_q >= select_state_q.datagram_end);
  assign past_window = select_needs_q && (select_last_byte_q >= OFFSET_W'(HDR_BYTES));

  always_comb begin
    unique case (select_kind_q)
      HDR_FRAGMENT: hdr_length = OFFSET_W'(EXT_MIN_HDR_BYTES);
      HDR_AUTH: hdr_length = (OFFSET_W'(select_word_q[1]) + OFFSET_W'(2)) << 2;
      default: hdr_length = (OFFSET_W'(select_word_q[1]) + OFFSET_W'(1)) << 3;
    endcase
  end

  chn_ext_walk_t                check_state_q;
  chn_ext_hdr_e                 check_kind_q;
  word_t                        check_word_q;
  logic                         check_over_end_q;
  logic                         check_past_window_q;
  logic          [OFFSET_W-1:0] check_hdr_length_q;

  always_ff @(posedge clk) begin
    if (check_valid) begin
      check_state_q <= select_state_q;
      check_kind_q <= select_kind_q;
      check_word_q <= select_word_q;
      check_over_end_q <= over_end;
      check_past_window_q <= past_window;
      check_hdr_length_q <= hdr_length;
    end
  end

  // ---------------------------------------------------------------------------
  // ADVANCE
  // ---------------------------------------------------------------------------
  logic          later_fragment;
  chn_ext_walk_t advance_state;

  assign later_fragment = ({check_word_q[2], check_word_q[3][7:3]} != '0);

  always_comb begin
    advance_state = check_state_q;
    if ((check_state_q.exc_class == EXC_NONE) && !check_state_q.upper_done) begin
      unique case (check_kind_q)
        HDR_OPTIONS, HDR_FRAGMENT, HDR_AUTH: begin
          if (LAST_STEP) begin
            advance_state.exc_class = EXC_CHAIN_PAST;
            advance_state.keep = KEEP_ADDR;
          end else if (check_over_end_q) begin
            advance_state.exc_class = EXC_TRUNCATED;
            advance_state.keep = KEEP_ADDR;
          end else if (check_past_window_q) begin
            advance_state.exc_class = EXC_CHAIN_PAST;
            advance_state.keep = KEEP_ADDR;
          end else begin
            advance_state.next_header = check_word_q[0];
            advance_state.offset = check_state_q.offset + check_hdr_length_q;
            if ((check_kind_q == HDR_FRAGMENT) && later_fragment) begin
              advance_state.exc_class = EXC_FRAGMENT;
              advance_state.keep = KEEP_PROTOCOL;
            end
          end
        end
        default: begin
          advance_state.upper_done = 1'b1;
          if (check_over_end_q) begin
            advance_state.exc_class = EXC_TRUNCATED;
          end else if (check_past_window_q) begin
            advance_state.exc_class = EXC_CHAIN_PAST;
          end else if (check_kind_q == HDR_PORTS) begin
            advance_state.src_l4 = {check_word_q[0], check_word_q[1]};
            advance_state.dst_l4 = {check_word_q[2], check_word_q[3]};
          end else if (check_kind_q == HDR_ICMP) begin
            advance_state.src_l4 = L4_W'(check_word_q[0]);
            advance_state.dst_l4 = L4_W'(check_word_q[1]);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (advance_valid) begin
      state_out <= advance_state;
    end
  end

endmodule
