// Result stage checker

module apl_result_chk
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lookup_in,
    input apl_token_t                   token,
    input logic                         result_read,
    input logic                         result_commit,
    input logic                         group_read,
    input logic                         group_commit,
    input logic                         bucket_read,
    input logic                         bucket_commit,
    input logic                         next_hop_read,
    input logic                         next_hop_commit,
    input logic                         retire,
    input logic                         push,
    input logic                         push_ready,
    input logic                         release_credit,
    input logic                         tvalid,
    input logic                         tready,
    input logic       [ResultWidth-1:0] tdata
);

  default disable iff (!rst_n || $time == 0);

  localparam int unsigned PushDelay = OutputCycle - ResultReadCycle;
  localparam int unsigned RetireDelay = LastReadCycle - ResultReadCycle;
  localparam int unsigned CountWidth = $clog2(PushDelay + 2);

  logic       [ PushDelay-1:0] lookup_history;
  apl_token_t                  token_history  [RetireDelay];
  logic       [CountWidth-1:0] in_flight;
  logic                        reset_done;

  // Track lookups and tokens since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_history <= '0;
      in_flight <= '0;
      reset_done <= 1'b0;
      for (int i = 0; i < RetireDelay; i++) token_history[i] <= '0;
    end else begin
      lookup_history <= {lookup_history[PushDelay-2:0], lookup_in};
      in_flight <= in_flight + CountWidth'(lookup_in) - CountWidth'(push);
      reset_done <= 1'b1;
      token_history[0] <= token;
      for (int i = 1; i < RetireDelay; i++) token_history[i] <= token_history[i-1];
    end
  end

  // Keep tokens out of lookup slots
  assert property (@(posedge clk) !(lookup_in && token.valid))
  else $error("lookup and commit token in one slot");

  // Commit exactly in token slots
  assert property (@(posedge clk) result_commit == commits(token, TableResult))
  else $error("result table commit outside its token slot");

  assert property (@(posedge clk) group_commit == commits(
      token_history[GroupReadCycle-ResultReadCycle-1], TableGroup
  ))
  else $error("group descriptor commit outside its token slot");

  assert property (@(posedge clk) bucket_commit == commits(
      token_history[BucketReadCycle-ResultReadCycle-1], TableBucket
  ))
  else $error("bucket pool commit outside its token slot");

  assert property (@(posedge clk) next_hop_commit == commits(
      token_history[NextHopReadCycle-ResultReadCycle-1], TableNextHop
  ))
  else $error("next-hop commit outside its token slot");

  // Never read and commit together
  assert property (@(posedge clk)
      !(result_read && result_commit) && !(group_read && group_commit) &&
      !(bucket_read && bucket_commit) && !(next_hop_read && next_hop_commit))
  else $error("lookup read and commit in one slot");

  // Retire every lookup after its last read
  assert property (@(posedge clk) retire == lookup_history[RetireDelay-1])
  else $error("epoch retire out of step with the lookups");

  // Push exactly one result per lookup
  assert property (@(posedge clk) push == lookup_history[PushDelay-1])
  else $error("result pushed out of step with the lookups");

  assert property (@(posedge clk) !(push && in_flight == '0) && in_flight <= CountWidth'(PushDelay))
  else $error("%0d lookups in flight", in_flight);

  // Never push a full FIFO
  assert property (@(posedge clk) push |-> push_ready)
  else $error("output FIFO overflow");

  // Follow AXI4-Stream rules
  assert property (@(posedge clk) tvalid && !tready |=> tvalid)
  else $error("m_axis_res tvalid dropped before tready");

  assert property (@(posedge clk) tvalid && !tready |=> $stable(tdata))
  else $error("m_axis_res tdata changed while stalled");

  assert property (@(posedge clk) !reset_done |-> !tvalid)
  else $error("m_axis_res tvalid in the first cycle after reset");

  assert property (@(posedge clk) disable iff ($time == 0) !rst_n |-> !tvalid)
  else $error("m_axis_res tvalid high in reset");

  assert property (@(posedge clk) !$isunknown(tvalid))
  else $error("m_axis_res tvalid unknown");

  // Return one credit per result that leaves, in the cycle it leaves
  assert property (@(posedge clk) release_credit == (tvalid && tready))
  else $error("credit release out of step with m_axis_res");

endmodule
