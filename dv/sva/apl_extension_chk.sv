// Anchor probe and extension checker

module apl_extension_chk
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // The checker takes whole words and uses only the fields it checks.
    input apl_lookup_t lookup,
    input apl_token_t  token,

    input logic [AnchorWays-1:0] way_read,
    input logic [AnchorWays-1:0] way_commit,
    input logic                  stash_commit,
    input logic                  stash_staged,

    input logic [ExtStages-1:0]                   bank_read,
    input logic [ExtStages-1:0]                   bank_commit,
    input logic [ExtStages-1:0]                   bank_double,
    input logic [ExtStages-1:0][NodePtrWidth-1:0] bank_addr,

    input apl_ext_result_t ext
    // verilator lint_on UNUSEDSIGNAL
);

  default disable iff (!rst_n || $time == 0);

  localparam int unsigned StashCompareCycle = AnchorReadCycle + BankReadLatency;

  typedef struct packed {
    logic       recorded;
    logic       probe;
    apl_token_t token;
  } slot_t;

  slot_t slot_history[ResultReadCycle+1];

  function automatic logic token_for(input slot_t slot, input apl_table_t table_id);
    return slot.token.valid && slot.token.table_id == table_id;
  endfunction

  // Record every entry slot since reset
  always_comb begin
    slot_history[0].recorded = 1'b1;
    slot_history[0].probe = lookup.valid && !lookup.bad_vrf && lookup.family == FamilyIpv6;
    slot_history[0].token = token;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 1; age <= ResultReadCycle; age++) slot_history[age] <= '0;
    end else begin
      for (int age = 1; age <= ResultReadCycle; age++) slot_history[age] <= slot_history[age-1];
    end
  end

  // Read both anchor ways for exactly the IPv6 lookups with a good VRF, beside the root
  for (genvar way = 0; way < AnchorWays; way++) begin : gen_way
    localparam apl_table_t TableId = TableAnchorWay0 + apl_table_t'(way);

    assert property (@(posedge clk) way_read[way] == slot_history[AnchorReadCycle].probe)
    else $error("anchor way %0d: read does not follow the lookup", way);

    assert property (@(posedge clk) way_commit[way] == token_for(
        slot_history[AnchorReadCycle], TableId
    ))
    else $error("anchor way %0d: commit outside its token slot", way);

    assert property (@(posedge clk) !(way_read[way] && way_commit[way]))
    else $error("anchor way %0d: read and commit in one cycle", way);
  end

  // Commit the stash at the compare, over a staged entry only
  assert property (@(posedge clk) stash_commit == token_for(
      slot_history[StashCompareCycle], TableAnchorStash
  ))
  else $error("anchor stash: commit outside its token slot");

  assert property (@(posedge clk) stash_commit |-> stash_staged)
  else $error("anchor stash: token with no staged entry");

  // Read each extension bank only in its own cycle, and only down a live path
  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_bank
    localparam int unsigned Index = stage - ExtFirstStage;
    localparam int unsigned ReadCycle = ext_read_cycle(stage);

    assert property (@(posedge clk) bank_commit[Index] == token_for(
        slot_history[ReadCycle], ext_table(stage)
    ))
    else $error("extension bank %0d: commit outside its token slot", stage);

    assert property (@(posedge clk) !(bank_read[Index] && bank_commit[Index]))
    else $error("extension bank %0d: read and commit in one cycle", stage);

    assert property (@(posedge clk) bank_read[Index] |-> slot_history[ReadCycle].probe)
    else $error("extension bank %0d: read without an IPv6 lookup", stage);

    assert property (@(posedge clk) bank_read[Index] |-> 32'(bank_addr[Index]) < ExtDepth)
    else $error("extension bank %0d: read past its depth", stage);

    if (stage > ExtFirstStage) begin : gen_chain
      assert property (@(posedge clk) bank_read[Index] |-> $past(
          bank_read[Index-1], StepCycles
      ) && !bank_double[Index-1])
      else $error("extension bank %0d: read after the walk ended", stage);
    end else begin : gen_first
      assert property (@(posedge clk) bank_read[Index] |-> $past(way_read[0], ReadCycle))
      else $error("extension bank %0d: read with no anchor probe", stage);
    end
  end

  // Hand over an empty match for every slot the probe skipped
  assert property (@(posedge clk)
      slot_history[ResultReadCycle].recorded && !slot_history[ResultReadCycle].probe |->
      !ext.inline_hit && !ext.trie_hit && !ext.ecc_error)
  else $error("extension result for a lookup that was not probed");

  assert property (@(posedge clk)
      slot_history[ResultReadCycle].recorded |-> !(ext.inline_hit && ext.trie_hit))
  else $error("extension result with an inline and a trie match");

  assert property (@(posedge clk) slot_history[ResultReadCycle].recorded |-> !$isunknown(
      {ext.inline_hit, ext.trie_hit}
  ))
  else $error("extension result unknown");

endmodule
