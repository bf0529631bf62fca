// One step of the extension header walk, or the upper-layer read, in two stages.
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
    input  logic                                      read_valid,    // slot valid at the input
    input  logic                                      decode_valid,  // same slot one cycle later
    input  chn_ext_walk_t                             state_in,
    input  logic          [LAST_BYTE:FIRST_BYTE][7:0] beat_in,
    output chn_ext_walk_t                             state_out
);

  localparam int unsigned PAD_LAST_BYTE = chn_ext_first_byte(LAST_WORD) + WORD_BYTES - 1;

  typedef logic [WORD_BYTES-1:0][7:0] word_t;  // byte i is at offset + i

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  logic         [PAD_LAST_BYTE:FIRST_BYTE][7:0] padded_beat;
  word_t                                        read_word;
  chn_ext_hdr_e                                 hdr_kind;
  logic                                         needs_bytes;
  logic         [            OFFSET_W-1:0]      short_last_byte;  // offset + 1
  logic         [            OFFSET_W-1:0]      long_last_byte;  // offset + 3
  logic         [            OFFSET_W-1:0]      last_byte;
  logic                                         over_end;
  logic                                         past_window;

  // Bytes past the window read as zero
  always_comb begin
    padded_beat = '0;
    padded_beat[LAST_BYTE:FIRST_BYTE] = beat_in;
  end

  // Word mux, AND-OR over the words the offset can name
  // An offset outside the range belongs to a header that stops at the window
  // check, so its word is never used.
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
  // offset + 3 only increments the word index. This keeps a full adder out of
  // the path to the end compare.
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

  // The datagram end never lies past LEN once the IP header checks have
  // passed, so only the end is compared here.
  assign over_end = needs_bytes && (last_byte >= state_in.datagram_end);
  assign past_window = needs_bytes && (last_byte >= OFFSET_W'(HDR_BYTES));

  chn_ext_walk_t read_state_q;
  chn_ext_hdr_e  read_kind_q;
  word_t         read_word_q;
  logic          read_over_end_q;
  logic          read_past_window_q;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_state_q <= state_in;
      read_kind_q <= hdr_kind;
      read_word_q <= read_word;
      read_over_end_q <= over_end;
      read_past_window_q <= past_window;
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic          [OFFSET_W-1:0] hdr_length;
  logic                         later_fragment;
  chn_ext_walk_t                decode_state;

  always_comb begin
    unique case (read_kind_q)
      HDR_FRAGMENT: hdr_length = OFFSET_W'(EXT_MIN_HDR_BYTES);
      HDR_AUTH: hdr_length = (OFFSET_W'(read_word_q[1]) + OFFSET_W'(2)) << 2;
      default: hdr_length = (OFFSET_W'(read_word_q[1]) + OFFSET_W'(1)) << 3;
    endcase
  end

  assign later_fragment = ({read_word_q[2], read_word_q[3][7:3]} != '0);

  always_comb begin
    decode_state = read_state_q;
    if ((read_state_q.exc_class == EXC_NONE) && !read_state_q.upper_done) begin
      unique case (read_kind_q)
        HDR_OPTIONS, HDR_FRAGMENT, HDR_AUTH: begin
          if (LAST_STEP) begin
            decode_state.exc_class = EXC_CHAIN_PAST;
            decode_state.keep = KEEP_ADDR;
          end else if (read_over_end_q) begin
            decode_state.exc_class = EXC_TRUNCATED;
            decode_state.keep = KEEP_ADDR;
          end else if (read_past_window_q) begin
            decode_state.exc_class = EXC_CHAIN_PAST;
            decode_state.keep = KEEP_ADDR;
          end else begin
            decode_state.next_header = read_word_q[0];
            decode_state.offset = read_state_q.offset + hdr_length;
            if ((read_kind_q == HDR_FRAGMENT) && later_fragment) begin
              decode_state.exc_class = EXC_FRAGMENT;
              decode_state.keep = KEEP_PROTOCOL;
            end
          end
        end
        default: begin
          decode_state.upper_done = 1'b1;
          if (read_over_end_q) begin
            decode_state.exc_class = EXC_TRUNCATED;
          end else if (read_past_window_q) begin
            decode_state.exc_class = EXC_CHAIN_PAST;
          end else if (read_kind_q == HDR_PORTS) begin
            decode_state.src_l4 = {read_word_q[0], read_word_q[1]};
            decode_state.dst_l4 = {read_word_q[2], read_word_q[3]};
          end else if (read_kind_q == HDR_ICMP) begin
            decode_state.src_l4 = {8'd0, read_word_q[0]};
            decode_state.dst_l4 = {8'd0, read_word_q[1]};
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      state_out <= decode_state;
    end
  end

endmodule
