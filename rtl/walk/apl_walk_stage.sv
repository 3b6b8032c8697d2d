// Tree-bitmap walk stage

module apl_walk_stage
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    parameter apl_table_t TABLE_ID = TableNode1,
    parameter apl_table_t NEXT_TABLE_ID = TableNone,
    parameter int unsigned DEPTH = 64,
    // Index of the key nibble that the stage's node consumes
    parameter int unsigned NIBBLE = 2,
    // Set where every walk ends, or where IPv4 walks end
    parameter bit LAST = 1'b0,
    parameter bit IPV4_LAST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input apl_walk_context_t                    context_in,
    input logic                                 node_valid_in,
    // verilator lint_off UNUSEDSIGNAL
    // Child pointers stay below the bank depth, so the bits above the bank address are zero.
    input logic              [NodePtrWidth-1:0] node_addr_in,
    // verilator lint_on UNUSEDSIGNAL

    apl_lookup_if.stage slot,

    output apl_walk_context_t                    context_out,
    output logic                                 node_valid_out,
    output logic              [NodePtrWidth-1:0] node_addr_out,

    // Reservation of the next stage's slot, one cycle ahead of its read or commit
    output logic next_reserve
);

  localparam int unsigned BankAddrWidth = width_of(DEPTH);

  apl_walk_context_t context_a;
  apl_walk_context_t context_b;
  logic read_a;
  logic read_b;
  logic last_in;
  apl_node_word_t node;
  logic [Stride-1:0] nibble;
  logic double_error;
  logic node_usable;
  logic last;
  logic node_match;
  logic [ResultPtrWidth-1:0] result_base;
  logic [OffsetWidth-1:0] result_offset;
  logic child_valid;

  // Drive the bank slot
  // A token travels in a slot without a lookup, so read and commit never meet.
  assign slot.read = node_valid_in;
  assign slot.commit = context_in.token.valid && context_in.token.table_id == TABLE_ID;
  assign slot.addr = node_addr_in[BankAddrWidth-1:0];

  // Reserve the next bank for a walk that can go on, or for its token
  // Whether the walk goes on is known only from the node word, so every read of a family that
  // has a next stage reserves it.
  assign last_in = LAST || (IPV4_LAST && context_in.family == FamilyIpv4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_reserve <= 1'b0;
    end else begin
      next_reserve <= (node_valid_in && !last_in)
          || (context_in.token.valid && context_in.token.table_id == NEXT_TABLE_ID);
    end
  end

  // Carry the lookup over the bank latency
  // Only the valid bits are reset. The payload is qualified by them and needs no reset.
  always_ff @(posedge clk) begin
    context_a <= context_in;
    read_a <= node_valid_in;
    context_b <= context_a;
    read_b <= read_a;
    if (!rst_n) begin
      context_a.valid <= 1'b0;
      context_a.token.valid <= 1'b0;
      read_a <= 1'b0;
      context_b.valid <= 1'b0;
      context_b.token.valid <= 1'b0;
      read_b <= 1'b0;
    end
  end

  // Check the node word
  assign node = apl_node_word_t'(slot.data);
  assign nibble = key_nibble(context_b.key, NIBBLE);
  assign double_error = read_b && slot.double_error;
  assign node_usable = read_b && !slot.double_error;
  assign last = LAST || (IPV4_LAST && context_b.family == FamilyIpv4);

  // Step through the node
  apl_node_step u_node_step (
      .node         (node),
      .nibble       (nibble),
      .last         (last),
      .match        (node_match),
      .result_base  (result_base),
      .result_offset(result_offset),
      .child_valid  (child_valid),
      .child_addr   (node_addr_out)
  );

  // Update the best match two cycles after the read
  always_comb begin
    context_out = context_b;
    if (node_usable && node_match) begin
      context_out.best_valid  = 1'b1;
      context_out.best_base   = result_base;
      context_out.best_offset = result_offset;
    end
    context_out.ecc_error = context_b.ecc_error || double_error;
  end

  assign node_valid_out = node_usable && child_valid;

endmodule
