// Queue fill checker

module apl_queue_fill_chk #(
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter bit CAN_FILL = 1'b1,
    parameter int LIMIT = DEPTH
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   push_valid,
    input logic                   waiting
);

  logic full;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  assign full = count == COUNT_WIDTH'(DEPTH);

  // Offer a push only with room
  // The producer holds its entry itself while the queue is full, so the queue's own input valid
  // never rises then and its full-queue point is this checker's instead.
  assert property (full |-> !push_valid)
  else $error("push offered to a full queue");

  if (CAN_FILL) begin : gen_fill
    // Cover a full queue with an entry waiting
    cover_full_waiting :
    cover property (full && waiting);
  end else begin : gen_never_full
    // Never fill while an entry waits
    assert property (!(full && waiting))
    else $error("queue full with an entry waiting");
  end

  // Stay within the producers' bound
  if (LIMIT < DEPTH) begin : gen_limit
    assert property (count <= COUNT_WIDTH'(LIMIT))
    else $error("queue holds %0d entries, above its bound of %0d", count, LIMIT);
  end

endmodule
