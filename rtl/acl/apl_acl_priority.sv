// ACL priority resolution

module apl_acl_priority
  import apl_pkg::*;
  import apl_acl_pkg::*;
#(
    parameter int unsigned CANDIDATES = AclCandidates,
    parameter int unsigned STAGES = AclPriorityCycles
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  apl_acl_candidate_t [ CANDIDATES-1:0] candidates,
    output logic                                 winner_valid,
    output logic               [RuleIdWidth-1:0] winner_rule_id
);

  // Each stage keeps the best of every four, two compare levels in one cycle
  localparam int unsigned Radix = 4;

  function automatic int unsigned level_count(input int unsigned level);
    int unsigned count = CANDIDATES;
    for (int unsigned step = 0; step < level; step++) count = (count + Radix - 1) / Radix;
    return count;
  endfunction

  if (level_count(STAGES) != 1) begin : gen_stage_check
    $error("apl_acl_priority cannot reduce %0d candidates in %0d stages", CANDIDATES, STAGES);
  end

  for (genvar level = 0; level <= STAGES; level++) begin : gen_level
    localparam int unsigned Count = level_count(level);

    apl_acl_candidate_t [Count-1:0] best;

    if (level == 0) begin : gen_inputs
      assign best = candidates;
    end else begin : gen_reduce
      localparam int unsigned Below = level_count(level - 1);

      for (genvar index = 0; index < Count; index++) begin : gen_node
        apl_acl_candidate_t [Radix-1:0] group;
        apl_acl_candidate_t             pick;
        apl_acl_candidate_t             held;

        // Pad the last group with empty candidates
        for (genvar offset = 0; offset < Radix; offset++) begin : gen_member
          if (Radix * index + offset < Below) begin : gen_used
            assign group[offset] = gen_level[level-1].best[Radix*index+offset];
          end else begin : gen_empty
            assign group[offset] = '0;
          end
        end

        assign pick = better(better(group[0], group[1]), better(group[2], group[3]));

        always_ff @(posedge clk) begin
          held <= pick;
          if (!rst_n) held.valid <= 1'b0;
        end

        assign best[index] = held;
      end
    end
  end

  // Hand on the rule ID alone, because the priority has done its work
  assign winner_valid   = gen_level[STAGES].best[0].valid;
  assign winner_rule_id = gen_level[STAGES].best[0].rule_id;

endmodule
