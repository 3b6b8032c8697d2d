// ECMP manager testbench wrapper

module apl_ecmp_tb
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic command_valid,
    output logic command_ready,
    input logic [DescriptorWidth-1:0] command_descriptor,
    input logic [SeqWidth-1:0] command_seq,
    output logic commit_free_valid,
    input logic commit_free_ready,
    output logic [$bits(apl_free_t)-1:0] commit_free,
    output logic commit_req_valid,
    input logic commit_req_ready,
    output logic [TableIdWidth-1:0] commit_req_table,
    output logic commit_req_unlinks,
    output logic [CompletionWidth-1:0] commit_req_completion,
    output logic commit_last,
    output logic group_req_valid,
    input logic group_req_ready,
    output logic [1:0] group_req_op,
    output logic [GroupWidth-1:0] group_req_addr,
    output logic [GroupWordWidth-1:0] group_req_data,
    output logic [MaintTagWidth-1:0] group_req_tag,
    input logic group_rsp_valid,
    input logic [1:0] group_rsp_op,
    input logic [MaintTagWidth-1:0] group_rsp_tag,
    input logic [GroupWordWidth-1:0] group_rsp_data,
    input logic [1:0] group_rsp_ecc,
    input logic group_staged,
    input logic group_commit_done,
    output logic bucket_req_valid,
    input logic bucket_req_ready,
    output logic [1:0] bucket_req_op,
    output logic [PoolPtrWidth-1:0] bucket_req_addr,
    output logic [BucketWordWidth-1:0] bucket_req_data,
    output logic [MaintTagWidth-1:0] bucket_req_tag,
    input logic bucket_rsp_valid,
    input logic [1:0] bucket_rsp_op,
    input logic [MaintTagWidth-1:0] bucket_rsp_tag,
    input logic [BucketWordWidth-1:0] bucket_rsp_data,
    input logic [1:0] bucket_rsp_ecc,
    input logic bucket_staged,
    input logic bucket_commit_done,
    output logic next_hop_req_valid,
    input logic next_hop_req_ready,
    output logic [1:0] next_hop_req_op,
    output logic [NextHopAddrWidth-1:0] next_hop_req_addr,
    output logic [NextHopWordWidth-1:0] next_hop_req_data,
    output logic [MaintTagWidth-1:0] next_hop_req_tag,
    input logic next_hop_rsp_valid,
    input logic [1:0] next_hop_rsp_op,
    input logic [MaintTagWidth-1:0] next_hop_rsp_tag,
    input logic [NextHopWordWidth-1:0] next_hop_rsp_data,
    input logic [1:0] next_hop_rsp_ecc,
    input logic next_hop_staged,
    input logic next_hop_commit_done,
    output logic alloc_valid,
    input logic alloc_ready,
    output logic [SizeClassWidth-1:0] alloc_size,
    output logic alloc_reserve,
    input logic grant_valid,
    input logic [1:0] grant_status,
    input logic [PoolPtrWidth-1:0] grant_addr,
    input logic grant_reserve,
    output logic release_valid,
    input logic release_ready,
    output logic [PoolPtrWidth-1:0] release_addr,
    output logic [SizeClassWidth-1:0] release_size,
    input logic frees_pending
);

  apl_command_if #(.fields_t(apl_ecmp_fields_t)) command ();
  apl_commit_if commit ();

  apl_maint_if #(
      .ADDR_W(GroupWidth),
      .DATA_W(GroupWordWidth)
  ) group_maint ();

  apl_maint_if #(
      .ADDR_W(PoolPtrWidth),
      .DATA_W(BucketWordWidth)
  ) bucket_maint ();

  apl_maint_if #(
      .ADDR_W(NextHopAddrWidth),
      .DATA_W(NextHopWordWidth)
  ) next_hop_maint ();

  apl_alloc_if #(.ADDR_W(PoolPtrWidth)) alloc ();

  apl_ecmp_manager u_manager (
      .clk           (clk),
      .rst_n         (rst_n),
      .command       (command),
      .commit        (commit),
      .group_maint   (group_maint),
      .bucket_maint  (bucket_maint),
      .next_hop_maint(next_hop_maint),
      .alloc         (alloc),
      .frees_pending (frees_pending)
  );

  // Commands
  assign command.valid = command_valid;
  assign command_ready = command.ready;
  assign command.fields = ecmp_fields_of(command_descriptor);
  assign command.seq = command_seq;

  // Commits
  assign commit_free_valid = commit.free_valid;
  assign commit.free_ready = commit_free_ready;
  assign commit_free = commit.free;
  assign commit_req_valid = commit.req_valid;
  assign commit.req_ready = commit_req_ready;
  assign commit_req_table = commit.req_table;
  assign commit_req_unlinks = commit.req_unlinks;
  assign commit_req_completion = commit.req_completion;
  assign commit_last = commit.req_last;

  assign group_req_valid = group_maint.req_valid;
  assign group_maint.req_ready = group_req_ready;
  assign group_req_op = group_maint.req_op;
  assign group_req_addr = group_maint.req_addr;
  assign group_req_data = group_maint.req_data;
  assign group_req_tag = group_maint.req_tag;
  assign group_maint.rsp_valid = group_rsp_valid;
  assign group_maint.rsp_op = apl_maint_op_e'(group_rsp_op);
  assign group_maint.rsp_tag = group_rsp_tag;
  assign group_maint.rsp_data = group_rsp_data;
  assign group_maint.rsp_ecc = apl_ecc_e'(group_rsp_ecc);
  assign group_maint.staged = group_staged;
  assign group_maint.commit_done = group_commit_done;

  assign bucket_req_valid = bucket_maint.req_valid;
  assign bucket_maint.req_ready = bucket_req_ready;
  assign bucket_req_op = bucket_maint.req_op;
  assign bucket_req_addr = bucket_maint.req_addr;
  assign bucket_req_data = bucket_maint.req_data;
  assign bucket_req_tag = bucket_maint.req_tag;
  assign bucket_maint.rsp_valid = bucket_rsp_valid;
  assign bucket_maint.rsp_op = apl_maint_op_e'(bucket_rsp_op);
  assign bucket_maint.rsp_tag = bucket_rsp_tag;
  assign bucket_maint.rsp_data = bucket_rsp_data;
  assign bucket_maint.rsp_ecc = apl_ecc_e'(bucket_rsp_ecc);
  assign bucket_maint.staged = bucket_staged;
  assign bucket_maint.commit_done = bucket_commit_done;

  assign next_hop_req_valid = next_hop_maint.req_valid;
  assign next_hop_maint.req_ready = next_hop_req_ready;
  assign next_hop_req_op = next_hop_maint.req_op;
  assign next_hop_req_addr = next_hop_maint.req_addr;
  assign next_hop_req_data = next_hop_maint.req_data;
  assign next_hop_req_tag = next_hop_maint.req_tag;
  assign next_hop_maint.rsp_valid = next_hop_rsp_valid;
  assign next_hop_maint.rsp_op = apl_maint_op_e'(next_hop_rsp_op);
  assign next_hop_maint.rsp_tag = next_hop_rsp_tag;
  assign next_hop_maint.rsp_data = next_hop_rsp_data;
  assign next_hop_maint.rsp_ecc = apl_ecc_e'(next_hop_rsp_ecc);
  assign next_hop_maint.staged = next_hop_staged;
  assign next_hop_maint.commit_done = next_hop_commit_done;

  // Bucket pool allocator
  assign alloc_valid = alloc.alloc_valid;
  assign alloc.alloc_ready = alloc_ready;
  assign alloc_size = alloc.alloc_size;
  assign alloc_reserve = alloc.alloc_reserve;
  assign alloc.grant_valid = grant_valid;
  assign alloc.grant_status = apl_grant_e'(grant_status);
  assign alloc.grant_addr = grant_addr;
  assign alloc.grant_reserve = grant_reserve;
  assign release_valid = alloc.free_valid;
  assign alloc.free_ready = release_ready;
  assign release_addr = alloc.free_addr;
  assign release_size = alloc.free_size;

endmodule
