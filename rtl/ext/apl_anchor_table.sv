// Anchor table and probe

module apl_anchor_table
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    localparam int unsigned IndexWidth = width_of(AnchorBuckets),
    localparam int unsigned BucketWordWidth = $bits(apl_anchor_bucket_word_t),
    localparam int unsigned Candidates = AnchorWays * AnchorSlots + AnchorStashEntries
) (
    input logic clk,
    input logic rst_n,

    // Lookup from the intake register, in cycle 0
    apl_entry_if.sink entry,

    // First extension step, in the read cycle of extension stage 2
    output apl_walk_context_t                    context_out,
    output logic                                 node_valid_out,
    output logic              [NodePtrWidth-1:0] node_addr_out,
    output logic                                 node_reserve,
    output logic                                 inline_hit,
    output apl_route_word_t                      inline_route,

    // Table maintenance
           apl_maint_if.bank                             way_maint     [AnchorWays],
           apl_maint_if.bank                             stash_maint,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         init_done,
    output apl_bank_error_t     [        AnchorWays-1:0] error
);

  localparam int unsigned ExtKeyWidth = AddrWidth - AnchorKeyWidth;
  localparam int unsigned CandidateIndexWidth = $clog2(Candidates);
  localparam int unsigned LengthSumWidth = LongLengthWidth + 1;

  // Lookup state carried through the way read
  typedef struct packed {
    logic                      read;
    logic                      reserve;
    apl_walk_context_t         lookup;
    logic [VrfFieldWidth-1:0]  vrf;
    logic [AnchorKeyWidth-1:0] upper;
  } probe_t;

  function automatic probe_t probe_control();
    probe_t bits = '0;
    bits.read = 1'b1;
    bits.reserve = 1'b1;
    bits.lookup.valid = 1'b1;
    bits.lookup.token.valid = 1'b1;
    return bits;
  endfunction

  localparam probe_t ProbeControl = probe_control();

  // Matching entry, as the probe's last cycle needs it
  typedef struct packed {
    apl_anchor_form_e              form;
    logic [AnchorPayloadWidth-1:0] payload;
  } found_t;

  apl_lookup_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_slot[AnchorWays] ();

  apl_inject_if way_inject[AnchorWays] ();

  logic                    [         AnchorWays-1:0][IndexWidth-1:0] hash_index;
  probe_t                                                            probe_in;
  probe_t                                                            probe;
  apl_anchor_entry_t       [ AnchorStashEntries-1:0]                 stash_entries;
  logic                    [         AnchorWays-1:0]                 way_init_done;
  logic                                                              stash_commit;

  apl_anchor_bucket_word_t [         AnchorWays-1:0]                 way_word;
  apl_anchor_entry_t       [         Candidates-1:0]                 candidate;
  logic                    [         Candidates-1:0]                 match;
  logic                                                              match_found;
  logic                    [CandidateIndexWidth-1:0]                 match_index;
  logic                                                              way_double;

  apl_walk_context_t                                                 context_q;
  logic                                                              hit_q;
  logic                                                              ecc_error_q;
  found_t                                                            found_q;
  apl_anchor_inline_t                                                inline_word;
  logic                    [       LongLowWidth-1:0]                 inline_care;
  logic                                                              inline_match;
  logic                                                              trie_usable;
  logic                                                              node_match;
  logic                    [     ResultPtrWidth-1:0]                 node_result_base;
  logic                    [        OffsetWidth-1:0]                 node_result_offset;
  logic                                                              node_child_valid;

  // Hash {vrf, upper 64 address bits} for both ways
  apl_host_hash #(
      .KEY_W  (AnchorKeyWidth),
      .BUCKETS(AnchorBuckets)
  ) u_hash (
      .vrf  (VrfFieldWidth'(entry.lookup.vrf)),
      .addr (entry.lookup.key[AddrWidth-1-:AnchorKeyWidth]),
      .home0(hash_index[0]),
      .home1(hash_index[1])
  );

  // Probe for IPv6 lookups with a good VRF
  // The extension hands only its match to the result stage, so the lookup's tag, epoch and flow
  // hash stay with the walk.
  always_comb begin
    probe_in = '0;
    probe_in.read = entry.lookup.valid && !entry.lookup.bad_vrf &&
        entry.lookup.family == FamilyIpv6;
    probe_in.reserve = probe_in.read ||
        (entry.token.valid && entry.token.table_id == ext_table(ExtFirstStage));
    probe_in.lookup.valid = entry.lookup.valid;
    probe_in.lookup.family = entry.lookup.family;
    probe_in.lookup.bad_vrf = entry.lookup.bad_vrf;
    probe_in.lookup.key = entry.lookup.key[ExtKeyWidth-1:0];
    probe_in.lookup.token = entry.token;
    probe_in.vrf = VrfFieldWidth'(entry.lookup.vrf);
    probe_in.upper = entry.lookup.key[AddrWidth-1-:AnchorKeyWidth];
  end

  // Drive the way slots in cycle 0, beside the root read
  // The intake register is loaded only in the cycle before, so no flop can reserve these slots
  // and the way banks buffer their requests instead.
  for (genvar way = 0; way < AnchorWays; way++) begin : gen_way_slot
    localparam apl_table_t TableId = TableAnchorWay0 + apl_table_t'(way);

    assign way_slot[way].read    = probe_in.read;
    assign way_slot[way].commit  = entry.token.valid && entry.token.table_id == TableId;
    assign way_slot[way].reserve = 1'b0;
    assign way_slot[way].addr    = hash_index[way];
    assign way_word[way]         = way_slot[way].data;
  end

  apl_step_delay #(
      .state_t(probe_t),
      .CYCLES (BankReadLatency),
      .CONTROL(ProbeControl)
  ) u_probe_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (probe_in),
      .out_state(probe)
  );

  // Compare the eight way entries and the stash with {vrf, upper}
  assign stash_commit = probe.lookup.token.valid && probe.lookup.token.table_id == TableAnchorStash;

  always_comb begin
    for (int way = 0; way < AnchorWays; way++) begin
      for (int slot = 0; slot < AnchorSlots; slot++) begin
        candidate[way*AnchorSlots+slot] = way_word[way][slot];
      end
    end
    for (int index = 0; index < AnchorStashEntries; index++) begin
      candidate[AnchorWays*AnchorSlots+index] = stash_entries[index];
    end
    for (int index = 0; index < Candidates; index++) begin
      match[index] = probe.read && candidate[index].valid && candidate[index].vrf == probe.vrf &&
          candidate[index].upper == probe.upper;
    end
  end

  assign way_double = probe.read && (way_slot[0].double_error || way_slot[1].double_error);

  // Select the hit
  // A /64 sits in two places only while a cuckoo move copies it, and both copies are equal, so
  // the lowest match is taken.
  apl_prio_enc #(
      .WIDTH       (Candidates),
      .LOWEST_FIRST(1'b1)
  ) u_match_select (
      .request(match),
      .found  (match_found),
      .index  (match_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
      ecc_error_q <= 1'b0;
    end else begin
      hit_q <= match_found && !way_double;
      ecc_error_q <= way_double;
    end
  end

  always_ff @(posedge clk) begin
    found_q   <= '{form: candidate[match_index].form, payload: candidate[match_index].payload};
    context_q <= probe.lookup;
    if (!rst_n) begin
      context_q.valid <= 1'b0;
      context_q.token.valid <= 1'b0;
    end
  end

  // Compare the inline prefix on its length
  // Low bit i holds address bit i + 1, which the prefix covers when i + length reaches 127.
  assign inline_word = anchor_inline(found_q.payload);

  always_comb begin
    for (int index = 0; index < LongLowWidth; index++) begin
      inline_care[index] = LengthSumWidth'(inline_word.length) + LengthSumWidth'(index) >=
          LengthSumWidth'(LongLengthMax);
    end
  end

  assign inline_match = ((context_q.key[ExtKeyWidth-1:1] ^ inline_word.low) & inline_care) == '0;
  assign inline_hit   = hit_q && found_q.form == AnchorInline && inline_match;
  assign inline_route = inline_word.route;

  // Step through the first extension node on nibble 16
  assign trie_usable  = hit_q && found_q.form == AnchorTrie;

  apl_node_step u_node_step (
      .node         (anchor_node(found_q.payload)),
      .nibble       (key_nibble(context_q.key, 0)),
      .last         (1'b0),
      .match        (node_match),
      .result_base  (node_result_base),
      .result_offset(node_result_offset),
      .child_valid  (node_child_valid),
      .child_addr   (node_addr_out)
  );

  always_comb begin
    context_out = context_q;
    context_out.best_valid = trie_usable && node_match;
    context_out.best_base = node_result_base;
    context_out.best_offset = node_result_offset;
    context_out.ecc_error = ecc_error_q;
  end

  assign node_valid_out = trie_usable && node_child_valid;

  // Reserve the first extension bank for every probe and for its token
  // The probe's own flop is a cycle ahead of the extension read, before the match is known.
  assign node_reserve   = probe.reserve;

  // Way banks and stash
  apl_inject_fanout #(
      .TARGETS(AnchorWays)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(way_inject)
  );

  for (genvar way = 0; way < AnchorWays; way++) begin : gen_way
    apl_table_bank #(
        .TABLE_ID      (TableAnchorWay0 + apl_table_t'(way)),
        .DEPTH         (AnchorBuckets),
        .DATA_W        (BucketWordWidth),
        .MAINT_REGISTER(1'b1)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot          (way_slot[way]),
        .maint         (way_maint[way]),
        .inject        (way_inject[way]),
        .scrub_interval(scrub_interval),
        .init_done     (way_init_done[way]),
        .error         (error[way])
    );
  end

  // Keep the stash in flops without check bits
  // Every IPv6 lookup compares the whole stash, so one uncorrectable entry would trap them all.
  apl_host_stash #(
      .entry_t(apl_anchor_entry_t),
      .ENTRIES(AnchorStashEntries)
  ) u_stash (
      .clk    (clk),
      .rst_n  (rst_n),
      .maint  (stash_maint),
      .commit (stash_commit),
      .entries(stash_entries)
  );

  // Gather init in a register, so that no unit passes it on through logic
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= &way_init_done;
  end

endmodule
