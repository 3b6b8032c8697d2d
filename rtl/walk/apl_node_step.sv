// Tree-bitmap node step

module apl_node_step
  import apl_pkg::*;
  import apl_walk_pkg::*;
(
    input apl_node_word_t              node,
    input logic           [Stride-1:0] nibble,
    // At the last stage of a walk the external bitmap marks full-length prefixes, not children.
    input logic                        last,

    output logic                      match,
    output logic [ResultPtrWidth-1:0] result_base,
    output logic [   OffsetWidth-1:0] result_offset,
    output logic                      child_valid,
    output logic [  NodePtrWidth-1:0] child_addr
);

  logic internal_hit;
  logic [InternalCountWidth-1:0] internal_offset;
  logic [InternalCountWidth-1:0] internal_total;
  logic [ExternalBits-1:0] external_below;
  logic [ExternalCountWidth-1:0] external_offset;
  logic external_hit;
  logic leaf_hit;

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
  assign result_base = node.result_base;
  assign result_offset = leaf_hit ? OffsetWidth'(internal_total) + external_offset :
      OffsetWidth'(internal_offset);
  assign match = leaf_hit || internal_hit;

  // Point at the child in the next bank
  assign child_valid = external_hit && !last;
  assign child_addr = node.child_base + NodePtrWidth'(external_offset);

endmodule
