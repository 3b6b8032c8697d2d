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
    input logic          [1:0] way_staged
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

  assert property (done |-> busy)
  else $error("host update: done while idle");

  // Request a commit only over a staged word of the named table
  assert property (finish_valid && finish_table == TABLE_STASH |-> stash_staged)
  else $error("host update: stash commit requested with no staged entry");

  assert property (finish_valid && finish_table == TABLE_WAY0 |-> way_staged[0])
  else $error("host update: way 0 commit requested with no staged word");

  assert property (finish_valid && finish_table == TABLE_WAY1 |-> way_staged[1])
  else $error("host update: way 1 commit requested with no staged word");

  assert property (finish_fire && finish_table != TableNone |=> busy)
  else $error("host update: commit requested but the command ended before its token");

endmodule
