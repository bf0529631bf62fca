// Command register, opcode decode, table descriptors and the status register of the engine.
module chn_eng_command
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        gen,
    // command in
    input  logic                        cmd_accept,
    input  chn_cmd_t                    csr_eng_cmd,
    output logic       [     TAG_W-1:0] cmd_tag,
    output logic       [   TABLE_W-1:0] cmd_table_id,
    output chn_desc_t                   cmd_desc,
    // decode
    output logic                        is_table_insert,
    output logic                        is_table_delete,
    output logic                        is_ovf_insert,
    output logic                        is_set_tuple,
    output logic                        is_commit,
    output logic                        uses_table,
    output logic                        cmd_invalid,
    output logic       [   TABLE_W-1:0] table_index,
    output chn_desc_t                   table_desc,
    output chn_desc_t                   probe_desc,
    output chn_key_t                    masked_key,
    // new rule, valid in the shadow generation only
    input  logic                        new_entry_load,
    output chn_entry_t                  new_entry,
    // descriptors
    input  logic                        desc_load,
    output chn_desc_t  [NUM_TABLES-1:0] desc,
    // status
    input  logic                        sts_load,
    input  chn_sts_t                    sts_d,
    output chn_sts_t                    sts
);

  chn_cmd_t                    cmd_q;
  chn_entry_t                  new_entry_q;
  chn_desc_t  [NUM_TABLES-1:0] desc_q;
  chn_sts_t                    sts_q;

  // COMMAND
  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      cmd_q <= csr_eng_cmd;
    end
  end

  assign cmd_tag = cmd_q.tag;
  assign cmd_table_id = cmd_q.table_id;
  assign cmd_desc = cmd_q.desc;

  // DECODE
  logic is_ovf_delete;
  logic table_ok;
  logic desc_ok;

  assign is_table_insert = cmd_q.opcode == OP_TABLE_INSERT;
  assign is_table_delete = cmd_q.opcode == OP_TABLE_DELETE;
  assign is_ovf_insert = cmd_q.opcode == OP_OVF_INSERT;
  assign is_ovf_delete = cmd_q.opcode == OP_OVF_DELETE;
  assign is_set_tuple = cmd_q.opcode == OP_SET_TUPLE;
  assign is_commit = cmd_q.opcode == OP_COMMIT;

  assign uses_table = is_table_insert || is_table_delete || is_set_tuple;
  assign table_ok = 32'(cmd_q.table_id) < NUM_TABLES;
  assign desc_ok = chn_desc_legal(cmd_q.desc);
  assign cmd_invalid = !(uses_table || is_ovf_insert || is_ovf_delete || is_commit)
      || (uses_table && !table_ok) || ((is_ovf_insert || is_ovf_delete || is_set_tuple) && !desc_ok);

  assign table_index = table_ok ? cmd_q.table_id : '0;
  assign table_desc = desc_q[table_index];
  assign probe_desc = (is_table_insert || is_table_delete) ? table_desc : cmd_q.desc;
  assign masked_key = cmd_q.key & chn_desc_mask(probe_desc);

  // NEW RULE
  always_ff @(posedge clk) begin
    if (new_entry_load) begin
      new_entry_q.key <= masked_key;
      new_entry_q.prio <= cmd_q.prio;
      new_entry_q.rule <= cmd_q.rule;
      new_entry_q.valid[!gen] <= 1'b1;
      new_entry_q.valid[gen] <= 1'b0;
    end
  end

  assign new_entry = new_entry_q;

  // DESCRIPTORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (desc_load) begin
      desc_q[table_index] <= cmd_q.desc;
    end
  end

  assign desc = desc_q;

  // STATUS
  always_ff @(posedge clk) begin
    if (sts_load) begin
      sts_q <= sts_d;
    end
  end

  assign sts = sts_q;

endmodule
