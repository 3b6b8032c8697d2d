// Host stash checker

module apl_host_stash_chk
  import apl_pkg::*;
#(
    parameter int unsigned ADDR_W  = 3,
    parameter int unsigned DATA_W  = 156,
    parameter int unsigned ENTRIES = HostStashEntries
) (
    input logic clk,
    input logic rst_n,

    input logic                                    req_valid,
    input logic                                    req_ready,
    input apl_maint_op_e                           req_op,
    input logic          [ ADDR_W-1:0]             req_addr,
    input logic          [ DATA_W-1:0]             req_data,
    input logic                                    rsp_valid,
    input logic                                    staged,
    input logic                                    commit,
    input logic                                    commit_done,
    input logic          [ENTRIES-1:0][DATA_W-1:0] entries
);

  logic grant;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  assign grant = req_valid && req_ready;

  // Answer every request after the bank read latency
  assert property (grant |-> ##BankReadLatency rsp_valid)
  else $error("host stash: request not answered after the read latency");

  assert property (rsp_valid |-> $past(grant, BankReadLatency))
  else $error("host stash: response with no request");

  // Hold one staged entry until its token
  assert property (grant && req_op == MaintStage |-> !staged)
  else $error("host stash: second entry staged");

  assert property (commit_done |-> commit && staged)
  else $error("host stash: commit done with no token or staged entry");

  // Change entries only by a commit or a granted write
  for (genvar index = 0; index < ENTRIES; index++) begin : gen_entry
    assert property (!$stable(
        entries[index]
    ) |-> $past(
        commit_done
    ) || $past(
        grant && req_op == MaintWrite && req_addr == ADDR_W'(index)
    ))
    else $error("host stash: entry %0d changed with no write or commit", index);
  end

  // Cover a full stash
  logic [ENTRIES-1:0] stash_valid;

  for (genvar index = 0; index < ENTRIES; index++) begin : gen_valid
    assign stash_valid[index] = entries[index][DATA_W-1];
  end

  cover_stash_full :
  cover property (stash_valid == '1);

endmodule
