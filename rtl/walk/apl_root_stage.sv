// VRF root stage

module apl_root_stage
  import apl_pkg::*;
  import apl_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    apl_entry_if.sink entry,

    apl_lookup_if.stage root_slot,
    apl_lookup_if.stage short_a_slot,
    apl_lookup_if.stage short_b_slot,

    output apl_walk_context_t                    context_out,
    output logic                                 node_valid,
    output logic              [NodePtrWidth-1:0] node_addr,
    output logic                                 node_reserve
);

  apl_walk_context_t entry_context;
  apl_walk_context_t context_a;
  apl_walk_context_t context_b;
  logic entry_read;
  logic read_a;
  logic read_b;
  logic [Stride-1:0] nibble0;
  logic [Stride-1:0] nibble1;
  apl_root_word_t root_word;
  apl_short_word_t short_a_word;
  apl_short_word_t short_b_word;
  logic double_error;
  logic words_usable;
  logic short_a_hit;
  logic short_b_hit;
  logic [InternalCountWidth-1:0] short_a_offset;
  logic [InternalCountWidth-1:0] short_b_offset;

  // Take the lookup from the intake register
  always_comb begin
    entry_context = '0;
    entry_context.valid = entry.lookup.valid;
    entry_context.epoch = entry.lookup.epoch;
    entry_context.tag = entry.lookup.tag;
    entry_context.family = entry.lookup.family;
    entry_context.key = entry.lookup.key[AddrWidth-1-:WalkKeyWidth];
    entry_context.flow_hash = entry.lookup.flow_hash;
    entry_context.bad_vrf = entry.lookup.bad_vrf;
    entry_context.token = entry.token;
  end

  assign entry_read = entry.lookup.valid && !entry.lookup.bad_vrf;
  assign nibble0 = key_nibble(entry_context.key, 0);
  assign nibble1 = key_nibble(entry_context.key, 1);

  // Drive the three bank slots in cycle 0
  assign root_slot.read = entry_read;
  assign root_slot.commit = entry.token.valid && entry.token.table_id == TableRoot;
  assign root_slot.addr = RootAddrWidth'({entry.lookup.vrf, entry.lookup.family, nibble0, nibble1});

  assign short_a_slot.read = entry_read;
  assign short_a_slot.commit = entry.token.valid && entry.token.table_id == TableShortA;
  assign short_a_slot.addr = ShortAAddrWidth'({entry.lookup.vrf, entry.lookup.family});

  assign short_b_slot.read = entry_read;
  assign short_b_slot.commit = entry.token.valid && entry.token.table_id == TableShortB;
  assign short_b_slot.addr = ShortBAddrWidth'({entry.lookup.vrf, entry.lookup.family, nibble0});

  // Reserve the stage-1 bank for every root read and for its token
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_reserve <= 1'b0;
    end else begin
      node_reserve <= entry_read || (entry.token.valid && entry.token.table_id == node_table(1));
    end
  end

  // Carry the lookup over the bank latency
  // Only the valid bits are reset. The payload is qualified by them and needs no reset.
  always_ff @(posedge clk) begin
    context_a <= entry_context;
    read_a <= entry_read;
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

  // Check the words read in cycle 0
  assign root_word = apl_root_word_t'(root_slot.data);
  assign short_a_word = apl_short_word_t'(short_a_slot.data);
  assign short_b_word = apl_short_word_t'(short_b_slot.data);
  assign double_error = read_b &&
      (root_slot.double_error || short_a_slot.double_error || short_b_slot.double_error);
  assign words_usable = read_b && !double_error;

  // Match /0 to /3 and /4 to /7
  apl_internal_match u_short_a_match (
      .internal(short_a_word.internal),
      .nibble  (key_nibble(context_b.key, 0)),
      .hit     (short_a_hit),
      .offset  (short_a_offset)
  );

  apl_internal_match u_short_b_match (
      .internal(short_b_word.internal),
      .nibble  (key_nibble(context_b.key, 1)),
      .hit     (short_b_hit),
      .offset  (short_b_offset)
  );

  // Form the best result and the stage-1 pointer in cycle 2
  always_comb begin
    context_out = context_b;
    context_out.best_valid = words_usable && (short_a_hit || short_b_hit);
    context_out.best_base = short_b_hit ? short_b_word.result_base : short_a_word.result_base;
    context_out.best_offset = OffsetWidth'(short_b_hit ? short_b_offset : short_a_offset);
    context_out.ecc_error = double_error;
  end

  assign node_valid = words_usable && root_word.valid;
  assign node_addr  = root_word.child;

endmodule
