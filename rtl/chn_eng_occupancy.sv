// Per-table count of slots that hold a rule in either generation.
module chn_eng_occupancy
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   gen,
    // insert into a free slot, or a delete that leaves its slot free
    input  logic                                                   fill,
    input  logic                                                   free,
    input  logic [   TABLE_W-1:0]                                  table_id,
    // sync row probe answered: slots whose shadow bit is about to clear
    input  logic                                                   sync_load,
    input  logic [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0][NUM_GENS-1:0] sync_valid_s21,
    output logic [NUM_TABLES-1:0][        OCC_W-1:0]               count,
    output logic [NUM_TABLES-1:0]                                  occupied
);

  logic                                     fill_q;
  logic                                     free_q;
  logic [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] freed_q;

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= 1'b0;
      free_q  <= 1'b0;
      freed_q <= '0;
    end else begin
      fill_q <= fill;
      free_q <= free;
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_ROW; slot++) begin
          freed_q[table_index][slot] <= sync_load && sync_valid_s21[table_index][slot][!gen]
              && !sync_valid_s21[table_index][slot][gen];
        end
      end
    end
  end

  // table of the last event
  logic [TABLE_W-1:0] table_id_q;

  always_ff @(posedge clk) begin
    if (fill || free) begin
      table_id_q <= table_id;
    end
  end

  // COUNTERS
  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    logic             selected;
    logic             change;
    logic [OCC_W-1:0] freed_count;
    logic [OCC_W-1:0] count_q;

    assign selected = table_id_q == TABLE_W'(table_index);
    assign change   = (selected && (fill_q || free_q)) || (freed_q[table_index] != '0);

    always_comb begin
      freed_count = '0;
      for (int unsigned slot = 0; slot < SLOTS_PER_ROW; slot++) begin
        freed_count = freed_count + OCC_W'(freed_q[table_index][slot]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (change) begin
        count_q <= count_q - freed_count + OCC_W'(selected && fill_q) - OCC_W'(selected && free_q);
      end
    end

    assign count[table_index] = count_q;
    assign occupied[table_index] = count_q != '0;
  end

endmodule
