// Dispatcher checker

module apl_dispatcher_chk
  import apl_pkg::*;
#(
    parameter int COUNT_WIDTH = $clog2(CommandQueueDepth + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       take,
    input logic [DescriptorWidth-1:0] take_descriptor,
    input logic                       staged_valid,
    input logic                       skid_valid,
    input logic                       busy,
    input logic                       fire,
    input logic [       SeqWidth-1:0] fire_seq,
    input logic                       dispatched,
    input logic                       fence_request,
    input logic [       SeqWidth-1:0] fence_seq,
    input logic [       SeqWidth-1:0] head_seq,
    input logic                       frees_pending,
    input logic [    COUNT_WIDTH-1:0] command_count,
    input logic [    COUNT_WIDTH-1:0] queue_count,
    input logic                       push_ready,
    input logic                       queue_ready
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic [SeqWidth-1:0] take_seq;
  logic [SeqWidth-1:0] expected_take_seq;
  logic [COUNT_WIDTH-1:0] staged_count;
  logic [SeqWidth-1:0] expected_seq;

  // Take every command from the queue in sequence order
  assign take_seq = take_descriptor[DescriptorSeqLsb+:SeqWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) expected_take_seq <= '0;
    else if (take) expected_take_seq <= expected_take_seq + SeqWidth'(1);
  end

  assert property (take |-> take_seq == expected_take_seq)
  else $error("command %0d taken out of order, expected %0d", take_seq, expected_take_seq);

  // Dispatch nothing before init and everything in queue order
  always_ff @(posedge clk) begin
    if (!rst_n) expected_seq <= '0;
    else if (fire) expected_seq <= expected_seq + SeqWidth'(1);
  end

  assert property (fire |-> init_done)
  else $error("command dispatched before init is done");

  assert property (fire |-> fire_seq == expected_seq)
  else $error("command %0d dispatched out of order, expected %0d", fire_seq, expected_seq);

  // Stay busy while a taken command waits for dispatch
  assert property (staged_valid |-> busy)
  else $error("dispatcher not busy with a command in its skid buffer");

  // Count every command from its push until the cycle after its dispatch
  assign staged_count = COUNT_WIDTH'(staged_valid) + COUNT_WIDTH'(skid_valid);

  assert property (command_count == queue_count + staged_count + COUNT_WIDTH'(dispatched))
  else
    $error(
        "command count %0d differs from RAM queue %0d, skid %0d and dispatch %0d",
        command_count,
        queue_count,
        staged_count,
        dispatched
    );

  // Push only with room in the RAM queue
  assert property (push_ready |-> queue_ready)
  else $error("push ready with the RAM queue full");

  // Request a fence only at its turn with no free pending
  assert property (fence_request |-> fence_seq == head_seq && !frees_pending)
  else $error("fence requested early");

endmodule
