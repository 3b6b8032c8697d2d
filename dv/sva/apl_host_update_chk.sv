// Host update checker

module apl_host_update_chk
  import apl_pkg::*;
#(
    parameter apl_table_t TABLE_WAY0  = TableHostWay0,
    parameter apl_table_t TABLE_WAY1  = TableHostWay1,
    parameter apl_table_t TABLE_STASH = TableHostStash
) (
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic                busy,
    input logic                done,
    input logic                finish_valid,
    input apl_table_t          finish_table,
    input logic                finish_fire,
    input logic                stash_req_fire,
    input apl_maint_op_e       stash_req_op,
    input logic                stash_staged,
    input logic                stash_commit_done,
    input logic          [1:0] way_staged,

    input logic        commit_state,
    input logic        report_state,
    input logic        hold_state,
    input logic        finish_state,
    input logic        client,
    input apl_table_t  target_table,
    input apl_status_e finish_status,
    input logic        held,
    input logic        staged_valid,
    input apl_table_t  staged_table
);

  logic [1:0] stash_open;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Count stash words staged and not yet committed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_open <= '0;
    end else begin
      stash_open <= stash_open + 2'(stash_req_fire && stash_req_op == MaintStage) -
          2'(stash_commit_done);
    end
  end

  assert property (stash_open <= 2'd1)
  else $error("host update: two stash commits in flight");

  // Change the stash only by a staged word and its token
  assert property (stash_req_fire |-> stash_req_op != MaintWrite)
  else $error("host update: plain write to the stash");

  // Start only when idle, and finish each command once
  assert property (start |-> !busy)
  else $error("host update: command started while busy");

  assert property (done |-> !busy && $past(busy))
  else $error("host update: done not in the cycle after the command ended");

  // Request a commit only over a staged word of the named table
  assert property (finish_valid && finish_table == TABLE_STASH |-> stash_staged)
  else $error("host update: stash commit requested with no staged entry");

  assert property (finish_valid && finish_table == TABLE_WAY0 |-> way_staged[0])
  else $error("host update: way 0 commit requested with no staged word");

  assert property (finish_valid && finish_table == TABLE_WAY1 |-> way_staged[1])
  else $error("host update: way 1 commit requested with no staged word");

  assert property (finish_fire && finish_table != TableNone |=> busy)
  else $error("host update: commit requested but the command ended before its token");

  // Match the registered handshake outputs to the state they stand for
  assert property (finish_valid == (commit_state || report_state))
  else $error("host update: finish valid out of step with the state");

  assert property (finish_valid |-> finish_table == (report_state ? TableNone : target_table))
  else $error("host update: finish table differs from the staged bank");

  assert property (commit_state |-> finish_status == StatusOk)
  else $error("host update: commit requested without an OK status");

  assert property (held == hold_state)
  else $error("host update: held out of step with the state");

  assert property (staged_valid == (finish_state && client))
  else $error("host update: staged valid out of step with the state");

  // Both target registers are loaded at the start, and hold random values before the first command
  assert property (busy |-> staged_table == target_table)
  else $error("host update: staged table differs from the staged bank");

endmodule
