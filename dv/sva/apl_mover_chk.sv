// Cuckoo mover checker

module apl_mover_chk
  import apl_pkg::*;
#(
    parameter type         ENTRY_T = logic [7:0],
    parameter int unsigned SLOTS   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic                      req_valid,
    input logic                      req_ready,
    input apl_maint_op_e             req_op,
    input logic                      rsp_valid,
    input logic          [SLOTS-1:0] write_slot,
    input ENTRY_T        [SLOTS-1:0] target_word,
    input ENTRY_T        [SLOTS-1:0] write_word
);

  logic   write_fire;
  logic   write_open;
  logic   copy_valid;
  ENTRY_T copy;
  ENTRY_T old_entry;
  ENTRY_T new_entry;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  assign write_fire = req_valid && req_ready && req_op != MaintRead;

  always_comb begin
    old_entry = '0;
    new_entry = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (write_slot[slot]) begin
        old_entry = target_word[slot];
        new_entry = write_word[slot];
      end
    end
  end

  // Track the last copy written and whether the bank has acknowledged it
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      write_open <= 1'b0;
      copy_valid <= 1'b0;
    end else if (write_fire) begin
      write_open <= 1'b1;
      copy_valid <= 1'b1;
      copy <= new_entry;
    end else if (rsp_valid && write_open) begin
      write_open <= 1'b0;
    end
  end

  // Touch one slot per write
  assert property (write_fire |-> $onehot(write_slot))
  else $error("mover: write names no single slot");

  // Issue nothing while a write waits for its acknowledgement
  assert property (req_valid |-> !write_open)
  else $error("mover: request issued before the last write was acknowledged");

  // Fill a free slot first, then overwrite only the old copy of the entry just moved
  // Every entry type keeps its valid bit on top.
  assert property (write_fire && !copy_valid |-> !old_entry[$bits(ENTRY_T)-1])
  else $error("mover: first write overwrites a valid entry");

  assert property (write_fire && copy_valid |-> old_entry == copy)
  else $error("mover: write overwrites an entry with no second copy");

  // Leave every other slot of the word as it was read
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    assert property (write_fire && !write_slot[slot] |-> write_word[slot] == target_word[slot])
    else $error("mover: write changes slot %0d, which it does not move", slot);
  end

endmodule
