// ACL engine checker

module apl_acl_engine_chk
  import apl_pkg::*;
#(
    parameter int unsigned PENDING_DEPTH   = 66,
    parameter int unsigned PENDING_INDEX_W = 7,
    parameter int unsigned PENDING_COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,

    input logic command_valid,
    input logic command_ready,
    input logic commit_req_valid,
    input logic commit_req_ready,
    input apl_table_t commit_req_table,
    input logic commit_req_unlinks,
    input apl_status_e commit_status,
    input logic commit_free_valid,
    input logic commit_free_ready,
    input logic staged,
    input logic slot_rsp_valid,
    input logic mover_busy,
    input logic mover_req_valid,
    input apl_maint_op_e mover_req_op,
    input logic mover_req_ready,
    input logic update_busy,
    input logic commit_waiting,
    input logic range_swapped,
    input logic range_write_valid,
    input logic range_swap,
    input logic commit_turn,

    // Pending rule IDs
    input logic                                        pending_push,
    input logic                                        pending_full,
    input logic                                        release_valid,
    input logic                                        release_ready,
    input logic [    RuleIdWidth-1:0]                  release_id,
    input logic [  PENDING_DEPTH-1:0][RuleIdWidth-1:0] pending,
    input logic [PENDING_INDEX_W-1:0]                  pending_head,
    input logic [PENDING_COUNT_W-1:0]                  pending_count
);

  logic write_open;

  // Take commands only between commits
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      command_valid && command_ready |-> !commit_req_valid)
  else $error("command taken while a commit is requested");

  // Request a commit only with its word staged
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) commit_req_valid |-> staged)
  else $error("commit requested before its word is staged");

  // Hold a commit request until granted
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      commit_req_valid && !commit_req_ready |=> commit_req_valid && $stable(
      commit_req_table
  ))
  else $error("commit request dropped or changed before its grant");

  // Commit nothing for a failed command
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      commit_req_valid && commit_status != StatusOk |-> commit_req_table == TableNone &&
      !commit_req_unlinks)
  else $error("failed command commits a table");

  // Take a range swap only while its commit is awaited
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      range_swapped |-> commit_waiting &&
      (commit_req_table == TableSrcRange || commit_req_table == TableDstRange))
  else $error("range table swapped while the engine awaits no range commit");

  // Land every shadow range write before the swap that follows it is requested
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      range_write_valid |-> !(range_swap && (commit_turn || commit_waiting)))
  else $error("shadow range write lands while a range swap is open");

  // File a rule ID only with room in the pending list
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) pending_push |-> !pending_full)
  else $error("pending list overflow");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      commit_free_valid && commit_free_ready |-> pending_push)
  else $error("rule ID filed without a pending entry");

  // Take rule IDs back in filing order
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      release_valid && release_ready |-> pending_count != '0 && pending[pending_head] == release_id)
  else $error("released rule ID %0d is not the oldest pending one", release_id);

  // Issue a mover write only once the previous one is acknowledged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (mover_req_valid && mover_req_ready && mover_req_op != MaintRead) begin
      write_open <= 1'b1;
    end else if (slot_rsp_valid) begin
      write_open <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      mover_req_valid && mover_req_op != MaintRead |-> !write_open)
  else $error("move written before the previous copy was acknowledged");

  // Request the commit only after every move and rule write is done
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      commit_req_valid |-> !mover_busy && !update_busy)
  else $error("commit requested with moves or rule writes open");

endmodule
