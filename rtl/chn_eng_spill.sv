// Tables that own a live overflow entry spilled from them.
module chn_eng_spill
  import chn_acl_pkg::*;
#(
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // overflow entry writes of the engine, one cycle ahead of the bus
    input  logic                                      entry_load,
    input  logic [     OVF_INDEX_W-1:0]               entry_index,
    input  logic                                      spill,
    input  logic [         TABLE_W-1:0]               table_index,
    input  logic [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid,
    output logic [      MAX_TABLES-1:0]               spill_held
);

  logic [OVERFLOW_ENTRIES-1:0]              spilled_q;
  logic [OVERFLOW_ENTRIES-1:0][TABLE_W-1:0] spill_table_q;

  // ENTRY OWNERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilled_q <= '0;
    end else if (entry_load) begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        if (entry_index == OVF_INDEX_W'(entry)) begin
          spilled_q[entry] <= spill;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_load) begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        if (entry_index == OVF_INDEX_W'(entry)) begin
          spill_table_q[entry] <= table_index;
        end
      end
    end
  end

  // HELD TABLES
  always_comb begin
    spill_held = '0;
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      if (spilled_q[entry] && ovf_eng_valid[entry] != '0) begin
        spill_held[spill_table_q[entry]] = 1'b1;
      end
    end
  end

endmodule
