// Kick path store: slot locations of a cuckoo walk with a registered membership check.
module chn_eng_kick_path
  import chn_acl_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(KICK_BOUND_MAX)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // append at the current length, or empty the path
    input  logic                    clear,
    input  logic                    push,
    input  logic                    push_way,
    input  logic [       ROW_W-1:0] push_row,
    input  logic [             1:0] push_slot,
    output logic [KICK_BOUND_W-1:0] length,
    // a slot already on the path, one cycle after the query
    input  logic                    query_en,
    input  logic                    query_way,
    input  logic [       ROW_W-1:0] query_row,
    input  logic [             1:0] query_slot,
    output logic                    query_hit_q,
    // location of one path entry
    input  logic [     INDEX_W-1:0] read_index,
    output logic                    read_way,
    output logic [       ROW_W-1:0] read_row,
    output logic [             1:0] read_slot
);

  typedef struct packed {
    logic             way;
    logic [ROW_W-1:0] row;
    logic [1:0]       slot;
  } path_entry_t;

  path_entry_t [KICK_BOUND_MAX-1:0] entry_q;
  logic        [KICK_BOUND_MAX-1:0] live_q;
  logic        [  KICK_BOUND_W-1:0] length_q;

  // LENGTH AND LIVE ENTRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
      live_q   <= '0;
    end else if (clear) begin
      length_q <= '0;
      live_q   <= '0;
    end else if (push && (length_q < KICK_BOUND_W'(KICK_BOUND_MAX))) begin
      length_q                      <= length_q + 1'b1;
      live_q[length_q[INDEX_W-1:0]] <= 1'b1;
    end
  end

  assign length = length_q;

  // ENTRIES
  always_ff @(posedge clk) begin
    if (push && !clear && (length_q < KICK_BOUND_W'(KICK_BOUND_MAX))) begin
      entry_q[length_q[INDEX_W-1:0]] <= '{way: push_way, row: push_row, slot: push_slot};
    end
  end

  // MEMBERSHIP
  path_entry_t                      query_entry;
  logic        [KICK_BOUND_MAX-1:0] query_match;

  assign query_entry = '{way: query_way, row: query_row, slot: query_slot};

  for (genvar index = 0; index < KICK_BOUND_MAX; index++) begin : g_match
    assign query_match[index] = live_q[index] && (entry_q[index] == query_entry);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_hit_q <= 1'b0;
    end else if (query_en) begin
      query_hit_q <= |query_match;
    end
  end

  // READ PORT
  assign read_way  = entry_q[read_index].way;
  assign read_row  = entry_q[read_index].row;
  assign read_slot = entry_q[read_index].slot;

endmodule
