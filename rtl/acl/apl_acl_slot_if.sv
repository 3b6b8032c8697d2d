// ACL slot port

interface apl_acl_slot_if;

  import apl_pkg::*;
  import apl_acl_pkg::*;

  localparam int unsigned BankIndexWidth = $clog2(AclBanks);
  localparam int unsigned SlotAddrWidth = AclBucketAddrWidth > AclOverflowAddrWidth ?
      AclBucketAddrWidth : AclOverflowAddrWidth;
  localparam int unsigned SliceWidth = $clog2(AclSlots);

  // Request to one bank, the bucket tables in table order and then the overflow array
  logic                               req_valid;
  logic                               req_ready;
  logic          [BankIndexWidth-1:0] req_bank;
  apl_maint_op_e                      req_op;
  logic          [ SlotAddrWidth-1:0] req_addr;
  logic          [    SliceWidth-1:0] req_slice;
  apl_acl_slot_t                      req_data;
  logic          [ MaintTagWidth-1:0] req_tag;

  // Answer of the one bank that answers in the cycle
  // Every bank drives its answer fields zero while it does not answer, and at most one bank
  // answers per cycle, so the answers merge by OR. Each group registers the chain once, so a
  // bank answers a fixed time after its grant that grows by a cycle for every group behind it.
  // At most one request is granted per cycle, the engine has answers open in one group at a
  // time, and it sends nothing while a write is open.
  logic                               rsp_valid;
  apl_maint_op_e                      rsp_op;
  logic          [ MaintTagWidth-1:0] rsp_tag;
  apl_acl_slot_t                      rsp_data;
  apl_ecc_e                           rsp_ecc;
  apl_ecc_e      [    MaintLanes-1:0] rsp_lane_ecc;

  // Staging flags, bucket tables in table order and the overflow array last
  logic          [      AclBanks-1:0] staged;
  logic          [      AclBanks-1:0] commit_done;

  modport engine(
      output req_valid,
      input req_ready,
      output req_bank,
      output req_op,
      output req_addr,
      output req_slice,
      output req_data,
      output req_tag,
      input rsp_valid,
      input rsp_op,
      input rsp_tag,
      input rsp_data,
      input rsp_ecc,
      input rsp_lane_ecc,
      input staged,
      input commit_done
  );
  modport bank(
      input req_valid,
      output req_ready,
      input req_bank,
      input req_op,
      input req_addr,
      input req_slice,
      input req_data,
      input req_tag,
      output rsp_valid,
      output rsp_op,
      output rsp_tag,
      output rsp_data,
      output rsp_ecc,
      output rsp_lane_ecc,
      output staged,
      output commit_done
  );

endinterface
