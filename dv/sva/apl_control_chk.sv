// Commit sequencer checker

module apl_control_chk
  import apl_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                order_valid,
    input logic                                order_ready,
    input logic            [EngineIdWidth-1:0] order_engine,
    input logic            [     SeqWidth-1:0] order_seq,
    input logic            [      Engines-1:0] req_valid,
    input logic            [      Engines-1:0] req_ready,
    input apl_completion_t [      Engines-1:0] req_completion,
    input logic            [      Engines-1:0] free_valid,
    input logic            [      Engines-1:0] free_ready,
    input logic                                token_request,
    input logic                                token_taken,
    input apl_token_t                          token,
    input logic            [     SeqWidth-1:0] token_seq,
    input logic                                post_valid,
    input logic                                post_ready,
    input logic            [     SeqWidth-1:0] post_seq
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic [SeqWidth-1:0] expected_seq;

  // Post completions in queue order, one sequence number after another
  always_ff @(posedge clk) begin
    if (!rst_n) expected_seq <= '0;
    else if (post_valid && post_ready) expected_seq <= expected_seq + SeqWidth'(1);
  end

  assert property (post_valid |-> post_ready)
  else $error("completion posted into a full queue");

  assert property (post_valid |-> post_seq == expected_seq
      && order_valid && order_seq == expected_seq && order_ready)
  else $error("completion %0d posted out of order, expected %0d", post_seq, expected_seq);

  // Grant the turn, the frees and the token only to the head command
  for (genvar engine = 0; engine < Engines; engine++) begin : gen_engine
    assert property (req_ready[engine] |-> order_valid && order_engine == EngineIdWidth'(engine))
    else $error("commit of engine %0d granted out of turn", engine);

    assert property (req_ready[engine] |-> req_valid[engine]
        && req_completion[engine].seq == order_seq)
    else $error("engine %0d commit carries the wrong sequence number", engine);

    assert property (free_ready[engine] |-> order_valid && order_engine == EngineIdWidth'(engine))
    else $error("free of engine %0d accepted out of turn", engine);

    assert property (req_valid[engine] && !req_ready[engine] |=> req_valid[engine])
    else $error("engine %0d dropped its commit request", engine);

    assert property (free_valid[engine] && !free_ready[engine] |=> free_valid[engine])
    else $error("engine %0d dropped a free", engine);
  end

  assert property (token_request |-> order_valid && token_seq == order_seq)
  else $error("token requested for a command that is not the head");

  assert property (token_request && !token_taken |=> token_request && $stable(token))
  else $error("token changed before it was taken");

  assert property (token_taken |-> token_request)
  else $error("token taken while none was requested");

  // Cover commits of two engines meeting at the sequencer
  cover_commits_meet :
  cover property ($countones(req_valid) > 1);

  // Cover a reset with a command at the head
  logic head_q;

  always_ff @(posedge clk) head_q <= rst_n && order_valid;

  cover_reset_with_command :
  cover property (@(posedge clk) disable iff ($time == 0) head_q && !rst_n);

endmodule
