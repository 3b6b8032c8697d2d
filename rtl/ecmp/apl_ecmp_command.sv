// ECMP command decode

module apl_ecmp_command
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,

    // Accepted command
    input logic                            accept,
    input apl_ecmp_fields_t                fields,
    input logic             [SeqWidth-1:0] command_seq,

    // Fields
    output logic               [               7:0]                   opcode,
    output logic               [      SeqWidth-1:0]                   seq,
    output logic               [              15:0]                   target_field,
    output logic                                                      flag_field,
    output logic               [               7:0]                   count_field,
    output logic               [              31:0]                   word_field,
    output logic               [ CreateMembers-1:0][NextHopWidth-1:0] create_members,
    output logic               [  NextHopWidth-1:0]                   member,
    output logic               [  NextHopWidth-1:0]                   replacement,
    output apl_next_hop_word_t                                        next_hop_word,
    output logic               [StageDataWidth-1:0]                   audit_data,

    // Decoded opcode and checks
    output logic           is_next_hop,
    output logic           is_create,
    output logic           is_delete,
    output logic           is_add,
    output logic           is_remove,
    output logic           is_audit_read,
    output logic           is_audit_write,
    output logic           is_audit,
    output logic           is_member,
    output apl_ecmp_port_e audit_port,
    output logic           command_bad
);

  localparam int unsigned NextHopActions = 3;

  logic                     is_swap;
  logic                     is_audit_repair;
  logic                     group_bad;
  logic                     next_hop_bad;
  logic                     member_bad;
  logic                     replacement_bad;
  logic [CreateMembers-1:0] create_member_bad;
  logic                     create_bad;
  logic                     audit_table_bad;
  logic [             31:0] audit_depth;
  logic                     audit_bad;

  // Latch the fields
  always_ff @(posedge clk) begin
    if (accept) begin
      opcode <= fields.opcode;
      seq <= command_seq;
      target_field <= fields.target;
      flag_field <= fields.flag;
      count_field <= fields.count;
      word_field <= fields.word;
      create_members <= fields.members;
    end
  end

  assign audit_data  = create_members[StageDataWidth/NextHopWidth-1:0];
  assign member      = word_field[15:0];
  assign replacement = word_field[31:16];

  always_comb begin
    next_hop_word.valid  = flag_field;
    next_hop_word.action = apl_action_e'(count_field[1:0]);
    next_hop_word.data   = word_field;
  end

  // Decode the opcode
  assign is_next_hop = opcode == 8'(OpNextHopWrite);
  assign is_create = opcode == 8'(OpGroupCreate);
  assign is_delete = opcode == 8'(OpGroupDelete);
  assign is_add = opcode == 8'(OpMemberAdd);
  assign is_remove = opcode == 8'(OpMemberRemove);
  assign is_swap = opcode == 8'(OpMemberSwap);
  assign is_audit_read = opcode == 8'(OpAuditRead);
  assign is_audit_write = opcode == 8'(OpAuditWrite);
  assign is_audit_repair = opcode == 8'(OpAuditRepair);
  assign is_audit = is_audit_read || is_audit_write || is_audit_repair;
  assign is_member = is_add || is_remove || is_swap;

  // Check the fields
  assign group_bad = 32'(target_field) >= EcmpGroups;
  assign next_hop_bad = 32'(target_field) >= NextHopDepth || 32'(count_field) >= NextHopActions;
  assign member_bad = 32'(member) >= NextHopDepth;
  assign replacement_bad = 32'(replacement) >= NextHopDepth;

  for (genvar index = 0; index < CreateMembers; index++) begin : gen_create_member
    assign create_member_bad[index] = 32'(count_field) > index &&
        32'(create_members[index]) >= NextHopDepth;
  end

  // Duplicate members are found later, by the member table
  assign create_bad = group_bad || (flag_field && !WideGroups) || count_field == '0 ||
      32'(count_field) > CreateMembers || |create_member_bad;

  always_comb begin
    audit_port = PortGroup;
    audit_table_bad = 1'b0;
    audit_depth = EcmpGroups;
    case (target_field[7:0])
      8'(TableGroup): ;
      8'(TableBucket): begin
        audit_port  = PortBucket;
        audit_depth = PoolWords;
      end
      8'(TableNextHop): begin
        audit_port  = PortNextHop;
        audit_depth = NextHopDepth;
      end
      default: audit_table_bad = 1'b1;
    endcase
  end

  assign audit_bad = audit_table_bad || target_field[15:8] != '0 || word_field >= audit_depth;

  always_comb begin
    command_bad = 1'b1;
    if (is_next_hop) command_bad = next_hop_bad;
    if (is_create) command_bad = create_bad;
    if (is_delete) command_bad = group_bad;
    if (is_add || is_remove) command_bad = group_bad || member_bad;
    if (is_swap) command_bad = group_bad || member_bad || replacement_bad;
    if (is_audit) command_bad = audit_bad;
  end

endmodule
