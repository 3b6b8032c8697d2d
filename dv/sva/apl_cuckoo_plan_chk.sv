// Cuckoo planner checker

module apl_cuckoo_plan_chk #(
    parameter int unsigned BUCKET_W = 9,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned MAX_MOVES = 8
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              start_valid,
    input logic                                              start_ready,
    input logic                                              read_valid,
    input logic                                              read_ready,
    input logic                                              read_table,
    input logic                                              rsp_valid,
    input logic                                              done,
    input logic                                              plan_found,
    input logic                                              plan_error,
    input logic [$clog2(MAX_MOVES+1)-1:0]                    plan_moves,
    input logic [            MAX_MOVES:0]                    plan_table,
    input logic [            MAX_MOVES:0][     BUCKET_W-1:0] plan_bucket,
    input logic [            MAX_MOVES:0][$clog2(SLOTS)-1:0] plan_slot
);

  logic [2:0] outstanding;

  // Count reads that have not yet been answered
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + 3'(read_valid && read_ready) - 3'(rsp_valid);
  end

  // Answer only reads that were issued
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) rsp_valid |-> outstanding != '0)
  else $error("bucket contents without a read");

  // Keep at most the two probe reads open
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) outstanding <= 3'd2)
  else $error("%0d reads open", outstanding);

  // Read nothing while idle
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) start_ready |-> !read_valid)
  else $error("read issued while idle");

  // Report a plan with no read open
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) done |-> outstanding == '0)
  else $error("plan reported with reads open");

  // Be ready for the next request in the cycle a plan is reported
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) done |-> start_ready)
  else $error("plan reported while the planner is busy");

  // Keep the chain within its bound
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) done |-> plan_moves <= ($bits(
      plan_moves
  ))'(MAX_MOVES))
  else $error("chain of %0d moves", plan_moves);

  // Never report a plan both found and failed by an error
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) done |-> !(plan_found && plan_error))
  else $error("plan found and in error");

  // Alternate tables along a chain
  for (genvar index = 1; index <= MAX_MOVES; index++) begin : gen_alternate
    assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
        done && plan_found && plan_moves >= ($bits(
        plan_moves
    ))'(index) |-> plan_table[index] != plan_table[index-1])
    else $error("positions %0d and %0d in one table", index - 1, index);
  end

  // Keep every position of a chain distinct
  for (genvar first = 0; first < MAX_MOVES; first++) begin : gen_distinct
    for (genvar second = first + 1; second <= MAX_MOVES; second++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
          done && plan_found && plan_moves >= ($bits(
          plan_moves
      ))'(second) |-> {plan_table[first], plan_bucket[first], plan_slot[first]} !=
          {plan_table[second], plan_bucket[second], plan_slot[second]})
      else $error("positions %0d and %0d repeat", first, second);
    end
  end

  // Cover chains at their bound
  cover_chain_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0)
      done && plan_found && plan_moves == ($bits(
      plan_moves
  ))'(MAX_MOVES));

  cover_chain_failed :
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) done && !plan_found && !plan_error);

  logic unused_inputs;
  assign unused_inputs = ^{start_valid, read_table};

endmodule
