// RAM queue checker

module apl_ram_queue_chk #(
    parameter int COUNT_WIDTH = 6,
    parameter bit WRITE_REGISTER = 1'b0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_valid,
    input logic                   write_valid,
    input logic                   load,
    input logic [COUNT_WIDTH-1:0] unread,
    input logic [COUNT_WIDTH-1:0] count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic registered_write;

  assign registered_write = WRITE_REGISTER && write_valid;

  // Count every entry once: the head, the written entries and the one in the write register
  assert property (count == COUNT_WIDTH'(out_valid) + unread + COUNT_WIDTH'(registered_write))
  else $error("count %0d differs from head, unread %0d and write", count, unread);

  // Load only an entry whose write has reached the RAM
  assert property (load |-> unread != '0)
  else $error("head loaded with no written entry");

  // Cover a push into an empty queue, and a load behind a write in the same cycle
  cover_push_empty :
  cover property (count == '0 ##1 write_valid);

  cover_load_behind_write :
  cover property (load && write_valid && unread == COUNT_WIDTH'(1));

endmodule
