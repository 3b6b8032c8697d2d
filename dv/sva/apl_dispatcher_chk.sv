// Dispatcher checker

module apl_dispatcher_chk
  import apl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                init_done,
    input logic                fire,
    input logic [SeqWidth-1:0] fire_seq,
    input logic                fence_request,
    input logic [SeqWidth-1:0] fence_seq,
    input logic [SeqWidth-1:0] head_seq,
    input logic                frees_pending
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic [SeqWidth-1:0] expected_seq;

  // Dispatch nothing before init and everything in queue order
  always_ff @(posedge clk) begin
    if (!rst_n) expected_seq <= '0;
    else if (fire) expected_seq <= expected_seq + SeqWidth'(1);
  end

  assert property (fire |-> init_done)
  else $error("command dispatched before init is done");

  assert property (fire |-> fire_seq == expected_seq)
  else $error("command %0d dispatched out of order, expected %0d", fire_seq, expected_seq);

  // Request a fence only at its turn with no free pending
  assert property (fence_request |-> fence_seq == head_seq && !frees_pending)
  else $error("fence requested early");

endmodule
