// ACL answer chain checker

module apl_acl_answer_chk
  import apl_acl_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input apl_acl_answer_t               answer_in,
    input logic            [SOURCES-1:0] source_valid
);

  default disable iff (!rst_n || $time == 0);

  // Answer from at most one bank per cycle
  // The chain carries every earlier source in answer_in, so two answers anywhere in the chain
  // meet at the later one's merge.
  assert property (@(posedge clk) $onehot0({answer_in.valid, source_valid}))
  else $error("two ACL banks answer in one cycle");

  // Clear the chain's fields while nothing in it answers
  assert property (@(posedge clk) !answer_in.valid |-> answer_in == '0)
  else $error("ACL answer chain carries fields without an answer");

endmodule
