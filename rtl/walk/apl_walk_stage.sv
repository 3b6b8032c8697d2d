// Tree-bitmap walk stage

module apl_walk_stage
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    parameter int unsigned STAGE = 1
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
    output logic              [NodePtrWidth-1:0] node_addr_out
);

  localparam int unsigned BankAddrWidth = bank_address_width(STAGE);
  localparam apl_table_t TableId = node_table(STAGE);

  apl_walk_context_t context_a;
  apl_walk_context_t context_b;
  logic read_a;
  logic read_b;
  apl_node_word_t node;
  logic [Stride-1:0] nibble;
  logic double_error;
  logic node_usable;
  logic last;
  logic internal_hit;
  logic [InternalCountWidth-1:0] internal_offset;
  logic [InternalCountWidth-1:0] internal_total;
  logic [ExternalBits-1:0] external_below;
  logic [ExternalCountWidth-1:0] external_offset;
  logic external_hit;
  logic leaf_hit;
  logic [OffsetWidth-1:0] result_offset;
  logic [ResultPtrWidth-1:0] result_ptr;

  // Drive the bank slot in cycle 2s
  // A token travels in a slot without a lookup, so read and commit never meet.
  assign slot.read   = node_valid_in;
  assign slot.commit = context_in.token.valid && context_in.token.table_id == TableId;
  assign slot.addr   = node_addr_in[BankAddrWidth-1:0];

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
  assign nibble = key_nibble(context_b.key, STAGE + 1);
  assign double_error = read_b && slot.double_error;
  assign node_usable = read_b && !slot.double_error;
  // A lookup at or past its family's last stage is at a leaf, so stage 14 never points further.
  assign last = STAGE >= last_stage(context_b.family);

  // Match the internal bitmap
  apl_internal_match u_internal_match (
      .internal(node.internal),
      .nibble  (nibble),
      .hit     (internal_hit),
      .offset  (internal_offset)
  );

  apl_popcount #(
      .WIDTH(InternalBits)
  ) u_internal_total (
      .bits (node.internal),
      .count(internal_total)
  );

  // Count external bits below the nibble
  always_comb begin
    for (int index = 0; index < ExternalBits; index++) begin
      external_below[index] = node.external[index] && (index < int'(nibble));
    end
  end

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_external_offset (
      .bits (external_below),
      .count(external_offset)
  );

  assign external_hit = node.external[nibble];
  assign leaf_hit = last && external_hit;

  // Index the node's result array
  assign result_offset = leaf_hit ? OffsetWidth'(internal_total) + external_offset :
      OffsetWidth'(internal_offset);
  assign result_ptr = node.result_base + ResultPtrWidth'(result_offset);

  // Update the best match in cycle 2s+2
  always_comb begin
    context_out = context_b;
    if (node_usable && (leaf_hit || internal_hit)) begin
      context_out.best_valid = 1'b1;
      context_out.best_ptr   = result_ptr;
    end
    context_out.ecc_error = context_b.ecc_error || double_error;
  end

  // Point at the child in the next bank
  assign node_valid_out = node_usable && external_hit && !last;
  assign node_addr_out  = node.child_base + NodePtrWidth'(external_offset);

endmodule
