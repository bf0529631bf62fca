module chn_pcap_dump;

  import chn_ref_parse_pkg::*;
  import chn_pcap_pkg::chn_pcap_packet;
  import chn_pcap_pkg::chn_pcap_read;

  // Tags as the Ethernet checks take them. The key does not carry the count, so it is worked out
  // here for the comparison with tshark.
  function automatic int unsigned tag_count(input logic [DATA_WIDTH-1:0] data, input logic [LEN_WIDTH-1:0] pkt_len);
    int unsigned tags;
    tags = 0;
    while (tags < MAX_TAGS && longint'(pkt_len) >= ETHERTYPE_AT + TAG_BYTES * tags + 2 &&
           (frame_word(data, ETHERTYPE_AT + TAG_BYTES * tags) == TPID_CTAG ||
            frame_word(data, ETHERTYPE_AT + TAG_BYTES * tags) == TPID_STAG)) begin
      tags++;
    end
    return tags;
  endfunction

  initial begin
    string path;
    string out_path;
    string reason;
    int out;
    chn_pcap_packet packets[$];
    ref_parse_t parsed;
    ref_key_t key;

    if (!$value$plusargs("PCAP=%s", path) || !$value$plusargs("OUT=%s", out_path)) begin
      $fatal(1, "pcap_dump: +PCAP=capture and +OUT=file are required");
    end
    reason = chn_pcap_read(path, packets);
    if (reason != "") begin
      $fatal(1, "pcap_dump: %s", reason);
    end
    out = $fopen(out_path, "w");
    if (out == 0) begin
      $fatal(1, "pcap_dump: cannot write %s", out_path);
    end

    foreach (packets[index]) begin
      parsed = ref_parse(packets[index].data, packets[index].pkt_len, '0);
      key = parsed.key;
      $fdisplay(out, "packet %0d len %0d tags %0d class %0d family %0d protocol %0d src_l4 %0d dst_l4 %0d src %032h dst %032h",
                packets[index].number, packets[index].pkt_len, tag_count(packets[index].data, packets[index].pkt_len),
                parsed.exc_class, key.family, key.protocol, key.src_l4, key.dst_l4, key.src_addr, key.dst_addr);
    end
    $fdisplay(out, "packets %0d", packets.size());
    $fclose(out);
    $finish;
  end

endmodule
