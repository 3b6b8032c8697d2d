// ACL slot port decode

module apl_acl_slot_port
  import apl_pkg::*;
  import apl_acl_pkg::*;
(
    apl_acl_slot_if.bank slot,
    input apl_acl_answer_t answer,

    apl_maint_if.engine bucket_maint  [AclTables],
    apl_maint_if.engine overflow_maint
);

  localparam int unsigned BankIndexWidth = $clog2(AclBanks);
  localparam logic [BankIndexWidth-1:0] OverflowBank = BankIndexWidth'(AclTables);

  logic [AclTables-1:0] bucket_hit;
  logic [AclTables-1:0] bucket_ready;

  // Fan the request out to the bucket tables
  for (genvar bank = 0; bank < AclTables; bank++) begin : gen_bucket
    assign bucket_hit[bank] = 32'(slot.req_bank) == bank;
    assign bucket_maint[bank].req_valid = slot.req_valid && bucket_hit[bank];
    assign bucket_maint[bank].req_op = slot.req_op;
    assign bucket_maint[bank].req_addr = slot.req_addr[AclBucketAddrWidth-1:0];
    assign bucket_maint[bank].req_slice = slot.req_slice;
    assign bucket_maint[bank].req_data = slot.req_data;
    assign bucket_maint[bank].req_tag = slot.req_tag;
    assign bucket_ready[bank] = bucket_maint[bank].req_ready;
    assign slot.staged[bank] = bucket_maint[bank].staged;
    assign slot.commit_done[bank] = bucket_maint[bank].commit_done;
  end

  assign overflow_maint.req_valid = slot.req_valid && slot.req_bank == OverflowBank;
  assign overflow_maint.req_op = slot.req_op;
  assign overflow_maint.req_addr = slot.req_addr[AclOverflowAddrWidth-1:0];
  assign overflow_maint.req_data = slot.req_data;
  assign overflow_maint.req_tag = slot.req_tag;
  assign slot.staged[AclTables] = overflow_maint.staged;
  assign slot.commit_done[AclTables] = overflow_maint.commit_done;

  // Select the addressed bank's ready as an AND-OR, because the bank compares are exclusive and a
  // priority chain of them sits on the engine's longest path. An index past the overflow array
  // matches no bank and is never granted.
  assign slot.req_ready = |(bucket_hit & bucket_ready) ||
      (slot.req_bank == OverflowBank && overflow_maint.req_ready);

  // Return the chain's answer
  assign slot.rsp_valid = answer.valid;
  assign slot.rsp_op = answer.op;
  assign slot.rsp_tag = answer.tag;
  assign slot.rsp_data = answer.data;
  assign slot.rsp_ecc = answer.ecc;
  assign slot.rsp_lane_ecc = answer.lane_ecc;

endmodule
