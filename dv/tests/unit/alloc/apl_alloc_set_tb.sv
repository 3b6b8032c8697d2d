// Allocator set testbench wrapper

module apl_alloc_set_tb
  import apl_pkg::*;
#(
    localparam int unsigned Clients   = Allocators,
    localparam int unsigned CountBits = Clients * 6 * 20
) (
    input logic clk,
    input logic rst_n,

    // Client ports by allocator id: node banks, the result table, the bucket pool, the unused
    // rule ID slot, then the extension banks
    input  logic [       Clients-1:0]                     alloc_valid,
    output logic [       Clients-1:0]                     alloc_ready,
    input  logic [       Clients-1:0][SizeClassWidth-1:0] alloc_size,
    input  logic [       Clients-1:0]                     alloc_reserve,
    output logic [       Clients-1:0]                     grant_valid,
    output logic [       Clients-1:0][               1:0] grant_status,
    output logic [       Clients-1:0][BlockAddrWidth-1:0] grant_addr,
    output logic [       Clients-1:0]                     grant_reserve,
    input  logic [       Clients-1:0]                     client_free_valid,
    output logic [       Clients-1:0]                     client_free_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Every allocator address is narrower than the shared free address.
    input  logic [BlockAddrWidth-1:0]                     client_free_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [SizeClassWidth-1:0]                     client_free_size,

    // Epoch state and filing
    input  logic [      EpochWidth-1:0] current,
    input  logic [          Epochs-1:0] busy,
    input  logic                        free_valid,
    output logic                        free_ready,
    input  logic [AllocatorIdWidth-1:0] free_allocator,
    input  logic [  BlockAddrWidth-1:0] free_addr,
    input  logic [  SizeClassWidth-1:0] free_size,
    input  logic [      EpochWidth-1:0] free_epoch,
    output logic                        epoch_can_advance,
    output logic                        frees_pending,
    output logic [       ExtStages-1:0] ext_frees_pending,
    output logic [                 6:0] deferred_level,

    // Rule IDs, injection and status
    output logic                      rule_release_valid,
    input  logic                      rule_release_ready,
    output logic [   RuleIdWidth-1:0] rule_release_id,
    input  logic                      inject_valid,
    input  logic [               1:0] inject_bits,
    input  logic [  TableIdWidth-1:0] inject_target,
    input  logic [TableAddrWidth-1:0] inject_addr,
    output logic                      inject_owned,
    output logic                      inject_done,
    output logic                      inject_skipped,
    output logic                      init_done,
    output logic [     CountBits-1:0] free_count,
    output logic [       Clients-1:0] alloc_lost,
    output logic [       Clients-1:0] error_valid,
    output logic [       Clients-1:0] error_double,
    output logic [TableAddrWidth-1:0] error_addr
);

  apl_alloc_if #(.ADDR_W(NodePtrWidth)) node_alloc[1:Stages] ();
  apl_alloc_if #(.ADDR_W(ResultPtrWidth)) result_alloc ();
  apl_alloc_if #(.ADDR_W(PoolPtrWidth)) bucket_alloc ();
  apl_alloc_if #(.ADDR_W(NodePtrWidth)) ext_alloc[ExtFirstStage:ExtLastStage] ();
  apl_epoch_if epoch ();
  apl_inject_if inject ();
  apl_bank_error_t [Clients-1:0] error;

  assign epoch.current = current;
  assign epoch.busy = busy;
  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_bits;
  assign inject.lane = '0;
  assign inject.table_id = inject_target;
  assign inject.allocator = 1'b1;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  // Flatten the client ports
  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node
    assign node_alloc[stage].alloc_valid = alloc_valid[stage-1];
    assign node_alloc[stage].alloc_size = alloc_size[stage-1];
    assign node_alloc[stage].alloc_reserve = alloc_reserve[stage-1];
    assign node_alloc[stage].free_valid = client_free_valid[stage-1];
    assign node_alloc[stage].free_addr = NodePtrWidth'(client_free_addr);
    assign node_alloc[stage].free_size = client_free_size;
    assign alloc_ready[stage-1] = node_alloc[stage].alloc_ready;
    assign grant_valid[stage-1] = node_alloc[stage].grant_valid;
    assign grant_status[stage-1] = node_alloc[stage].grant_status;
    assign grant_addr[stage-1] = BlockAddrWidth'(node_alloc[stage].grant_addr);
    assign grant_reserve[stage-1] = node_alloc[stage].grant_reserve;
    assign client_free_ready[stage-1] = node_alloc[stage].free_ready;
  end

  assign result_alloc.alloc_valid = alloc_valid[ResultAllocator];
  assign result_alloc.alloc_size = alloc_size[ResultAllocator];
  assign result_alloc.alloc_reserve = alloc_reserve[ResultAllocator];
  assign result_alloc.free_valid = client_free_valid[ResultAllocator];
  assign result_alloc.free_addr = ResultPtrWidth'(client_free_addr);
  assign result_alloc.free_size = client_free_size;
  assign alloc_ready[ResultAllocator] = result_alloc.alloc_ready;
  assign grant_valid[ResultAllocator] = result_alloc.grant_valid;
  assign grant_status[ResultAllocator] = result_alloc.grant_status;
  assign grant_addr[ResultAllocator] = BlockAddrWidth'(result_alloc.grant_addr);
  assign grant_reserve[ResultAllocator] = result_alloc.grant_reserve;
  assign client_free_ready[ResultAllocator] = result_alloc.free_ready;

  assign bucket_alloc.alloc_valid = alloc_valid[BucketAllocator];
  assign bucket_alloc.alloc_size = alloc_size[BucketAllocator];
  assign bucket_alloc.alloc_reserve = alloc_reserve[BucketAllocator];
  assign bucket_alloc.free_valid = client_free_valid[BucketAllocator];
  assign bucket_alloc.free_addr = PoolPtrWidth'(client_free_addr);
  assign bucket_alloc.free_size = client_free_size;
  assign alloc_ready[BucketAllocator] = bucket_alloc.alloc_ready;
  assign grant_valid[BucketAllocator] = bucket_alloc.grant_valid;
  assign grant_status[BucketAllocator] = bucket_alloc.grant_status;
  assign grant_addr[BucketAllocator] = BlockAddrWidth'(bucket_alloc.grant_addr);
  assign grant_reserve[BucketAllocator] = bucket_alloc.grant_reserve;
  assign client_free_ready[BucketAllocator] = bucket_alloc.free_ready;

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext
    localparam int unsigned Id = ext_allocator(stage);

    assign ext_alloc[stage].alloc_valid = alloc_valid[Id];
    assign ext_alloc[stage].alloc_size = alloc_size[Id];
    assign ext_alloc[stage].alloc_reserve = alloc_reserve[Id];
    assign ext_alloc[stage].free_valid = client_free_valid[Id];
    assign ext_alloc[stage].free_addr = NodePtrWidth'(client_free_addr);
    assign ext_alloc[stage].free_size = client_free_size;
    assign alloc_ready[Id] = ext_alloc[stage].alloc_ready;
    assign grant_valid[Id] = ext_alloc[stage].grant_valid;
    assign grant_status[Id] = ext_alloc[stage].grant_status;
    assign grant_addr[Id] = BlockAddrWidth'(ext_alloc[stage].grant_addr);
    assign grant_reserve[Id] = ext_alloc[stage].grant_reserve;
    assign client_free_ready[Id] = ext_alloc[stage].free_ready;
  end

  // Rule IDs leave through their own release port
  assign alloc_ready[RuleAllocator] = 1'b0;
  assign grant_valid[RuleAllocator] = 1'b0;
  assign grant_status[RuleAllocator] = '0;
  assign grant_addr[RuleAllocator] = '0;
  assign grant_reserve[RuleAllocator] = 1'b0;
  assign client_free_ready[RuleAllocator] = 1'b0;

  apl_alloc_set u_alloc_set (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_alloc        (node_alloc),
      .result_alloc      (result_alloc),
      .bucket_alloc      (bucket_alloc),
      .ext_alloc         (ext_alloc),
      .epoch             (epoch),
      .free_valid        (free_valid),
      .free_ready        (free_ready),
      .free              ({free_allocator, free_addr, free_size}),
      .free_epoch        (free_epoch),
      .epoch_can_advance (epoch_can_advance),
      .frees_pending     (frees_pending),
      .ext_frees_pending (ext_frees_pending),
      .deferred_level    (deferred_level),
      .rule_release_valid(rule_release_valid),
      .rule_release_ready(rule_release_ready),
      .rule_release_id   (rule_release_id),
      .inject            (inject),
      .init_done         (init_done),
      .free_count        (free_count),
      .alloc_lost        (alloc_lost),
      .error             (error)
  );

  // Show the error events, with the address of the lowest reporting allocator
  always_comb begin
    error_addr = '0;
    for (int allocator = Clients - 1; allocator >= 0; allocator--) begin
      error_valid[allocator]  = error[allocator].valid;
      error_double[allocator] = error[allocator].valid && error[allocator].double_error;
      if (error[allocator].valid) error_addr = error[allocator].addr;
    end
  end

endmodule
