// ECC injection fan-out

module apl_inject_fanout #(
    parameter int unsigned TARGETS = 2,
    // Set only where no other unit can own the request, at the register block's side.
    parameter bit ANSWER_UNOWNED = 1'b0
) (
    apl_inject_if.target upstream,
    apl_inject_if.source downstream[TARGETS]
);

  logic [TARGETS-1:0] owned;
  logic [TARGETS-1:0] done;
  logic [TARGETS-1:0] skipped;
  logic               any_owned;

  // Broadcast the request
  for (genvar index = 0; index < TARGETS; index++) begin : gen_target
    assign downstream[index].valid = upstream.valid;
    assign downstream[index].flip_count = upstream.flip_count;
    assign downstream[index].lane = upstream.lane;
    assign downstream[index].table_id = upstream.table_id;
    assign downstream[index].allocator = upstream.allocator;
    assign downstream[index].addr = upstream.addr;

    assign owned[index] = downstream[index].owned;
    assign done[index] = downstream[index].done;
    assign skipped[index] = downstream[index].skipped;
  end

  // Gather the answers
  assign any_owned = |owned;
  assign upstream.owned = any_owned;

  // Complete a request that no table owns at once, so the register block never waits on it
  if (ANSWER_UNOWNED) begin : gen_answer_unowned
    assign upstream.done = |done || (upstream.valid && !any_owned);
    assign upstream.skipped = |skipped || (upstream.valid && !any_owned);
  end else begin : gen_pass_answer
    assign upstream.done = |done;
    assign upstream.skipped = |skipped;
  end

endmodule
