// ACL group directory

module apl_acl_directory
  import apl_pkg::*;
#(
    localparam int unsigned GroupSelWidth = width_of(AclGroups),
    localparam int unsigned OverflowIndexWidth = width_of(AclOverflow),
    localparam int unsigned RuleCountWidth = $clog2(AclRules + 1),
    localparam int unsigned OverflowCountWidth = $clog2(AclOverflow + 1)
) (
    input logic clk,
    input logic rst_n,

    // Group patterns
    input  logic                                      pattern_write,
    input  logic [GroupSelWidth-1:0]                  pattern_group,
    input  logic [  AclKeyWidth-1:0]                  pattern_value,
    output logic [    AclGroups-1:0][AclKeyWidth-1:0] patterns,

    // Rule counts per group
    input  logic                     group_add,
    input  logic                     group_remove,
    input  logic [GroupSelWidth-1:0] count_group,
    output logic [    AclGroups-1:0] group_empty,

    // Overflow entries in use
    input  logic                          overflow_set,
    input  logic                          overflow_clear,
    input  logic [OverflowIndexWidth-1:0] overflow_index,
    output logic                          overflow_free,
    output logic [OverflowIndexWidth-1:0] overflow_lowest,

    // Rule IDs in deferred free, in filing order
    input  logic                   pending_push,
    input  logic [RuleIdWidth-1:0] pending_id,
    input  logic                   release_valid,
    output logic                   release_ready,
    input  logic [RuleIdWidth-1:0] release_id,
    input  logic [RuleIdWidth-1:0] lookup_id,
    output logic                   lookup_pending,
    output logic                   pending_full,

    // Use counts for software
    input  logic                          rule_added,
    output logic [    RuleCountWidth-1:0] rules_used,
    output logic [OverflowCountWidth-1:0] overflow_used
);

  // Released IDs leave in filing order, one per deferred-free entry, plus the release register
  localparam int unsigned PendingDepth = DeferredFreeDepth + 2;
  localparam int unsigned PendingIndexWidth = $clog2(PendingDepth);
  localparam int unsigned PendingCountWidth = $clog2(PendingDepth + 1);

  logic [AclGroups-1:0][RuleCountWidth-1:0] rule_count;
  logic [AclOverflow-1:0] overflow_busy;
  logic [PendingDepth-1:0][RuleIdWidth-1:0] pending;
  logic [PendingDepth-1:0] pending_valid;
  logic [PendingIndexWidth-1:0] pending_head;
  logic [PendingIndexWidth-1:0] pending_tail;
  logic [PendingCountWidth-1:0] pending_count;
  logic release_fire;

  // verilator lint_off UNUSEDSIGNAL
  // Only the head ID is checked against the release, by the engine's checker.
  logic [RuleIdWidth-1:0] unused_release_id;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_release_id = release_id;

  // Keep the patterns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patterns <= '0;
    end else if (pattern_write) begin
      patterns[pattern_group] <= pattern_value;
    end
  end

  // Count the rules of each group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_count <= '0;
    end else if (group_add) begin
      rule_count[count_group] <= rule_count[count_group] + 1'b1;
    end else if (group_remove) begin
      rule_count[count_group] <= rule_count[count_group] - 1'b1;
    end
  end

  for (genvar group = 0; group < AclGroups; group++) begin : gen_empty
    assign group_empty[group] = rule_count[group] == '0;
  end

  // Mark overflow entries in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_busy <= '0;
      overflow_used <= '0;
    end else if (overflow_set) begin
      overflow_busy[overflow_index] <= 1'b1;
      overflow_used <= overflow_used + 1'b1;
    end else if (overflow_clear) begin
      overflow_busy[overflow_index] <= 1'b0;
      overflow_used <= overflow_used - 1'b1;
    end
  end

  assign overflow_free = !(&overflow_busy);

  always_comb begin
    overflow_lowest = '0;
    for (int index = AclOverflow - 1; index >= 0; index--) begin
      if (!overflow_busy[index]) overflow_lowest = OverflowIndexWidth'(index);
    end
  end

  // Queue deleted IDs until they come back from deferred free
  assign release_ready = 1'b1;
  assign release_fire  = release_valid && release_ready && pending_count != '0;
  assign pending_full  = pending_count == PendingCountWidth'(PendingDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
      pending_head  <= '0;
      pending_tail  <= '0;
      pending_count <= '0;
    end else begin
      if (pending_push) begin
        pending_valid[pending_tail] <= 1'b1;
        pending_tail <= pending_tail == PendingIndexWidth'(PendingDepth - 1) ? '0 :
            pending_tail + 1'b1;
      end
      if (release_fire) begin
        pending_valid[pending_head] <= 1'b0;
        pending_head <= pending_head == PendingIndexWidth'(PendingDepth - 1) ? '0 :
            pending_head + 1'b1;
      end
      pending_count <= pending_count + PendingCountWidth'(pending_push) -
          PendingCountWidth'(release_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) pending[pending_tail] <= pending_id;
  end

  // Compare an ID with every pending one, which sit in flops
  always_comb begin
    lookup_pending = 1'b0;
    for (int index = 0; index < PendingDepth; index++) begin
      if (pending_valid[index] && pending[index] == lookup_id) lookup_pending = 1'b1;
    end
  end

  // Count rule IDs held, present or pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rules_used <= '0;
    end else begin
      rules_used <= rules_used + RuleCountWidth'(rule_added) - RuleCountWidth'(release_fire);
    end
  end

endmodule
