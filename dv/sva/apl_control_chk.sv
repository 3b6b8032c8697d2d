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
    input apl_table_t      [      Engines-1:0] req_table,
    input logic            [      Engines-1:0] req_unlinks,
    input logic            [      Engines-1:0] req_last,
    input logic            [      Engines-1:0] free_valid,
    input logic            [      Engines-1:0] free_ready,
    input logic                                stage_valid,
    input logic            [   EpochWidth-1:0] stage_epoch,
    input logic            [   EpochWidth-1:0] epoch_current,
    input logic                                grant_valid,
    input logic                                epoch_can_advance,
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

  assert property (post_valid |-> post_seq == expected_seq)
  else $error("completion %0d posted out of order, expected %0d", post_seq, expected_seq);

  // Post in the cycle after the turn ends
  assert property (order_ready |-> order_valid)
  else $error("order entry taken while none was waiting");

  assert property (order_ready |=> post_valid && post_seq == $past(order_seq))
  else $error("turn ended without its completion in the next cycle");

  assert property (post_valid |-> $past(order_ready))
  else $error("completion posted without the end of a turn");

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

    // Hold the request fields while the grant is a cycle away
    assert property (req_valid[engine] && !req_ready[engine] |=> $stable(
        {req_table[engine], req_unlinks[engine], req_last[engine]}
    ))
    else $error("engine %0d changed its commit request before the grant", engine);

    // Send the last free before the request
    assert property (req_valid[engine] |-> !free_valid[engine])
    else $error("engine %0d offered a free with its commit request", engine);
  end

  // Grant only with the free stage empty
  assert property (req_ready != '0 |-> !stage_valid)
  else $error("commit granted while a free waits in the stage");

  // Advance the epoch only while it can advance
  // The grant was decided from this input a cycle or more before the token, so it must not have
  // fallen since.
  assert property (token_request && token_taken && token.epoch_advance |-> epoch_can_advance)
  else $error("epoch advanced by a token after epoch_can_advance fell");

  // Keep the stamp of a staged free current until its token
  assert property (stage_valid && !grant_valid |-> stage_epoch == epoch_current)
  else $error("staged free stamped %0d, epoch now %0d", stage_epoch, epoch_current);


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
