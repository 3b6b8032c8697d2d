// ECMP member table checker

module apl_ecmp_members_chk
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
#(
    localparam int unsigned Entries = EcmpMaxBuckets,
    localparam int unsigned EntryWidth = $clog2(Entries)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [   Entries-1:0]                       valid,
    input logic [   Entries-1:0][    NextHopWidth-1:0] keys,
    input logic [   Entries-1:0][MemberCountWidth-1:0] counts,
    input logic                                        key_valid,
    input logic                                        append,
    input logic                                        pick_busy,
    input logic                                        pick_fire,
    input logic                                        raise,
    input logic [EntryWidth-1:0]                       pick_index
);

  logic [Entries-1:0] ordered;

  // Keep valid entries at the bottom, in ascending key order
  assign ordered[0] = 1'b1;
  for (genvar entry = 1; entry < Entries; entry++) begin : gen_ordered
    assign ordered[entry] = !valid[entry] || (valid[entry-1] && keys[entry-1] < keys[entry]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) &ordered)
  else $error("member table out of order");

  assert property (@(posedge clk) disable iff (!rst_n) append |-> !valid[Entries-1])
  else $error("member inserted into a full table");

  // Keep key operations and picks apart
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> !pick_busy)
  else $error("key operation while picking");

  // Change counts only by a key operation or a pick
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      !key_valid && !pick_fire |=> $stable(
      counts
  ))
  else $error("member counts changed with no operation");

  // Never take an add's donor down to no bucket
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire |-> valid[pick_index] && (raise || counts[pick_index] > MemberCountWidth'(1)))
  else $error("pick of an empty or single-bucket entry");

endmodule
