// Host table checker

module apl_host_table_chk
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] way_read,
    input logic [1:0] way_commit,
    input logic       compare_read,
    input logic       stash_commit,
    input logic       stash_staged,
    input logic       host_hit,
    input logic       host_ecc_error
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  // Read both ways for a lookup, and never in a token's slot
  assert property (way_read[0] == way_read[1])
  else $error("host table: a lookup read one way only");

  assert property (!(|(way_read & way_commit)))
  else $error("host table: lookup read and commit in one way slot");

  assert property ($onehot0(way_commit))
  else $error("host table: one token committed to both ways");

  // Commit the stash only over a staged entry
  assert property (stash_commit |-> stash_staged)
  else $error("host table: stash token with no staged entry");

  // Answer only lookups that compared
  assert property (host_hit || host_ecc_error |-> $past(compare_read, 2))
  else $error("host table: host result with no lookup");

  assert property (!$isunknown({host_hit, host_ecc_error}))
  else $error("host table: host result unknown");

endmodule
