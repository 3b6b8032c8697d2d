// ACL moved rule checker

module apl_acl_move_chk
  import apl_pkg::*;
#(
    parameter int unsigned MAX_MOVES = 8,
    parameter int unsigned BANK_W = 3,
    parameter int unsigned ADDR_W = 9,
    localparam int unsigned BucketWidth = width_of(AclBuckets),
    localparam int unsigned SlotWidth = $clog2(AclSlots),
    localparam int unsigned MoveWidth = $clog2(MAX_MOVES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    // Moves of the current insert and the slots they leave
    input logic                   move_start,
    input logic                   moved_valid,
    input logic [RuleIdWidth-1:0] moved_rule_id,
    input logic [            2:0] group,
    input logic                   left_table,
    input logic [BucketWidth-1:0] left_bucket,
    input logic [  SlotWidth-1:0] left_slot,

    // Bucket port and the commit of the staged word
    input logic                          slot_req_valid,
    input logic                          slot_req_ready,
    input apl_maint_op_e                 slot_req_op,
    input logic          [   BANK_W-1:0] slot_req_bank,
    input logic          [   ADDR_W-1:0] slot_req_addr,
    input logic          [SlotWidth-1:0] slot_req_slice,
    input apl_acl_slot_t                 slot_req_data,
    input logic                          commit_done
);

  logic [MAX_MOVES-1:0] left_valid;
  logic [MAX_MOVES-1:0][BANK_W-1:0] left_banks;
  logic [MAX_MOVES-1:0][BucketWidth-1:0] left_buckets;
  logic [MAX_MOVES-1:0][SlotWidth-1:0] left_slots;
  logic [MAX_MOVES-1:0][RuleIdWidth-1:0] left_rules;
  logic [MoveWidth-1:0] left_count;
  logic staged_valid;
  logic [BANK_W-1:0] staged_bank;
  logic [BucketWidth-1:0] staged_bucket;
  apl_acl_bucket_word_t staged_word;
  logic [AclSlots-1:0] staged_slots;
  logic write_fire;
  logic [BANK_W-1:0] left_bank;

  assign write_fire = slot_req_valid && slot_req_ready && slot_req_op == MaintWrite;
  assign left_bank  = BANK_W'({group, left_table});

  // Record the staged word until its commit lands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else if (slot_req_valid && slot_req_ready && slot_req_op == MaintStage) begin
      staged_valid <= 1'b1;
      staged_bank <= slot_req_bank;
      staged_bucket <= BucketWidth'(slot_req_addr);
      staged_word[slot_req_slice] <= slot_req_data;
      staged_slots <= (staged_valid ? staged_slots : '0) | AclSlots'(1) << slot_req_slice;
    end else if (commit_done) begin
      staged_valid <= 1'b0;
    end
  end

  // Track every slot a move leaves until a write or commit puts something else there
  always_ff @(posedge clk) begin
    if (!rst_n || move_start) begin
      left_valid <= '0;
      left_count <= '0;
    end else begin
      for (int index = 0; index < MAX_MOVES; index++) begin
        if (write_fire && slot_req_bank == left_banks[index] &&
            BucketWidth'(slot_req_addr) == left_buckets[index] &&
            slot_req_slice == left_slots[index] &&
            !(slot_req_data.valid && slot_req_data.rule_id == left_rules[index])) begin
          left_valid[index] <= 1'b0;
        end
        if (commit_done && staged_valid && staged_bank == left_banks[index] &&
            staged_bucket == left_buckets[index] && staged_slots[left_slots[index]] &&
            !(staged_word[left_slots[index]].valid &&
              staged_word[left_slots[index]].rule_id == left_rules[index])) begin
          left_valid[index] <= 1'b0;
        end
      end
      if (moved_valid) begin
        left_valid[left_count]   <= 1'b1;
        left_banks[left_count]   <= left_bank;
        left_buckets[left_count] <= left_bucket;
        left_slots[left_count]   <= left_slot;
        left_rules[left_count]   <= moved_rule_id;
        left_count               <= left_count + 1'b1;
      end
    end
  end

  // Hold no more moves than a chain has
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
      moved_valid |-> 32'(left_count) < MAX_MOVES)
  else $error("more moves than a chain has");

  // Hold every moved rule in one slot once the insert is done
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) idle |-> left_valid == '0)
  else $error("a moved rule still holds the slot it left after the insert completed");

endmodule
