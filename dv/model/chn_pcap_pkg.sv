package chn_pcap_pkg;

  localparam int unsigned WINDOW_BYTES = 128;
  localparam int unsigned DATA_WIDTH = 8 * WINDOW_BYTES;
  localparam int unsigned LEN_WIDTH = 16;
  localparam int unsigned MAX_FRAME_BYTES = 65535;
  localparam int unsigned GLOBAL_HEADER_BYTES = 24;
  localparam int unsigned RECORD_HEADER_BYTES = 16;
  localparam int unsigned LINKTYPE_ETHERNET = 1;
  localparam string INDEX_FILE = "cases.txt";

  class chn_pcap_packet;
    string capture;
    int unsigned number;  // from 1, as tshark counts
    string name;  // case name from the index
    int unsigned exc_class;  // class the case was written for
    int unsigned captured_len;
    int unsigned wire_len;
    logic [DATA_WIDTH-1:0] data;  // window, zero past the captured bytes
    logic [LEN_WIDTH-1:0] pkt_len;
  endclass

  // HEADER FIELDS
  function automatic logic [31:0] word_at(input logic [7:0] bytes[GLOBAL_HEADER_BYTES], input int unsigned at,
                                          input bit swapped);
    logic [31:0] value;
    for (int unsigned index = 0; index < 4; index++) begin
      value[8*index+:8] = swapped ? bytes[at+3-index] : bytes[at+index];
    end
    return value;
  endfunction

  // CAPTURE
  // Reads a classic pcap file of Ethernet frames. Returns an empty string, or the reason it failed.
  function automatic string chn_pcap_read(input string path, ref chn_pcap_packet packets[$]);
    logic [7:0] header[GLOBAL_HEADER_BYTES];
    logic [7:0] body[MAX_FRAME_BYTES];
    logic [31:0] magic;
    bit swapped;
    int fd;
    int unsigned number;
    chn_pcap_packet packet;

    fd = $fopen(path, "rb");
    if (fd == 0) begin
      return $sformatf("%s: cannot open", path);
    end
    if ($fread(header, fd) != GLOBAL_HEADER_BYTES) begin
      $fclose(fd);
      return $sformatf("%s: global header cut short", path);
    end
    magic = {header[0], header[1], header[2], header[3]};
    case (magic)
      32'hD4C3B2A1, 32'h4D3CB2A1: swapped = 1'b0;
      32'hA1B2C3D4, 32'hA1B23C4D: swapped = 1'b1;
      default: begin
        $fclose(fd);
        return $sformatf("%s: magic %08h is not a classic pcap file", path, magic);
      end
    endcase
    if (word_at(header, 20, swapped) != LINKTYPE_ETHERNET) begin
      $fclose(fd);
      return $sformatf("%s: link type %0d is not Ethernet", path, word_at(header, 20, swapped));
    end

    // RECORDS
    number = 0;
    forever begin
      header = '{default: 8'h00};
      case ($fread(header, fd, 0, RECORD_HEADER_BYTES))
        0: break;
        RECORD_HEADER_BYTES: ;
        default: begin
          $fclose(fd);
          return $sformatf("%s: record header after packet %0d cut short", path, number);
        end
      endcase
      number++;
      packet = new();
      packet.capture = path;
      packet.number = number;
      packet.captured_len = word_at(header, 8, swapped);
      packet.wire_len = word_at(header, 12, swapped);
      if (packet.wire_len > MAX_FRAME_BYTES || packet.captured_len > packet.wire_len) begin
        $fclose(fd);
        return $sformatf("%s: packet %0d has %0d bytes captured of %0d", path, number,
                         packet.captured_len, packet.wire_len);
      end

      // A snapped capture would hide window bytes that the block sees.
      if (packet.captured_len < packet.wire_len && packet.captured_len < WINDOW_BYTES) begin
        $fclose(fd);
        return $sformatf("%s: packet %0d is cut to %0d bytes inside the window", path, number,
                         packet.captured_len);
      end

      // A count of zero would read to the end of the file.
      if (packet.captured_len != 0 &&
          $fread(body, fd, 0, packet.captured_len) != int'(packet.captured_len)) begin
        $fclose(fd);
        return $sformatf("%s: data of packet %0d cut short", path, number);
      end
      packet.data = '0;
      for (int unsigned index = 0; index < WINDOW_BYTES && index < packet.captured_len; index++) begin
        packet.data[8*index+:8] = body[index];
      end
      packet.pkt_len = LEN_WIDTH'(packet.wire_len);
      packets.push_back(packet);
    end
    $fclose(fd);
    return "";
  endfunction

  // CASE INDEX
  // Reads the index of a case folder, one line a packet (capture, number, class, name), and every
  // capture it names. Every packet of a capture must have exactly one line.
  function automatic string chn_pcap_load(input string folder, ref chn_pcap_packet packets[$]);
    string line;
    string capture;
    string current;
    string name;
    string reason;
    int unsigned number;
    int unsigned exc_class;
    int unsigned line_number;
    int fd;
    chn_pcap_packet unnamed[$];

    fd = $fopen({folder, "/", INDEX_FILE}, "r");
    if (fd == 0) begin
      return $sformatf("%s/%s: cannot open", folder, INDEX_FILE);
    end
    current = "";
    reason = "";
    line_number = 0;
    while ($fgets(line, fd) != 0) begin
      line_number++;
      if ($sscanf(line, "%s %d %d %s", capture, number, exc_class, name) != 4) begin
        reason = $sformatf("%s/%s line %0d: cannot parse '%s'", folder, INDEX_FILE, line_number, line);
        break;
      end
      if (capture != current) begin
        if (unnamed.size() != 0) begin
          reason = $sformatf("%s: %0d packets have no case", current, unnamed.size());
          break;
        end
        current = capture;
        reason = chn_pcap_read({folder, "/", capture}, unnamed);
        if (reason != "") begin
          break;
        end
      end
      if (unnamed.size() == 0 || unnamed[0].number != number) begin
        reason = $sformatf("%s/%s line %0d: %s packet %0d is not the next packet", folder, INDEX_FILE,
                           line_number, capture, number);
        break;
      end
      unnamed[0].name = name;
      unnamed[0].exc_class = exc_class;
      packets.push_back(unnamed.pop_front());
    end
    $fclose(fd);
    if (reason == "" && unnamed.size() != 0) begin
      reason = $sformatf("%s: %0d packets have no case", current, unnamed.size());
    end
    if (reason == "" && line_number == 0) begin
      reason = $sformatf("%s/%s: no cases", folder, INDEX_FILE);
    end
    return reason;
  endfunction

endpackage
