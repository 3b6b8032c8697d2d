// Allocators and epoch reclamation

module apl_alloc_set
  import apl_pkg::*;
#(
    localparam int unsigned BlockAllocators = Allocators,
    localparam int unsigned SizeClasses = 6,
    localparam int unsigned FreeCountWidth = 20,
    localparam int unsigned DeferredCountWidth = $clog2(DeferredFreeDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Allocator clients
    apl_alloc_if.allocator node_alloc  [1:Stages],
    apl_alloc_if.allocator result_alloc,
    apl_alloc_if.allocator bucket_alloc,
    apl_alloc_if.allocator ext_alloc   [ExtFirstStage:ExtLastStage],

    // Epoch state and frees filed by the commit sequencer
           apl_epoch_if.observer                          epoch,
    input  logic                                          free_valid,
    output logic                                          free_ready,
    input  apl_free_t                                     free,
    input  logic                 [        EpochWidth-1:0] free_epoch,
    output logic                                          epoch_can_advance,
    output logic                                          frees_pending,
    output logic                 [     ResultAllocator:0] route_frees_pending,
    output logic                                          pool_frees_pending,
    output logic                 [         ExtStages-1:0] ext_frees_pending,
    output logic                 [DeferredCountWidth-1:0] deferred_level,

    // Released rule IDs
    output logic                   rule_release_valid,
    input  logic                   rule_release_ready,
    output logic [RuleIdWidth-1:0] rule_release_id,

    // Error injection into bitmap words
    apl_inject_if.target inject,

    // Status
    output logic                                                                       init_done,
    output logic            [BlockAllocators-1:0][SizeClasses-1:0][FreeCountWidth-1:0] free_count,
    output logic            [BlockAllocators-1:0]                                      alloc_lost,
    output apl_bank_error_t [BlockAllocators-1:0]                                      error
);

  localparam int unsigned NodeMaxOrder = 4;
  localparam int unsigned ResultMaxOrder = 5;
  localparam int unsigned PoolMinClass = 3;
  localparam int unsigned PoolMaxOrder = 2;

  logic [     Allocators-1:0] release_valid;
  logic [     Allocators-1:0] release_ready;
  logic [     Allocators-1:0] release_busy;
  // verilator lint_off UNUSEDSIGNAL
  // The ACL engine tracks its own pending rule IDs.
  logic [     Allocators-1:0] allocator_pending;
  // verilator lint_on UNUSEDSIGNAL
  logic [ BlockAddrWidth-1:0] release_addr;
  logic [ SizeClassWidth-1:0] release_size;
  logic [BlockAllocators-1:0] allocator_init_done;

  // Deferred-free queue
  apl_epoch_unit u_epoch_unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch            (epoch),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free             (free),
      .free_epoch       (free_epoch),
      .release_valid    (release_valid),
      .release_ready    (release_ready),
      .release_addr     (release_addr),
      .release_size     (release_size),
      .release_busy     (release_busy),
      .epoch_can_advance(epoch_can_advance),
      .frees_pending    (frees_pending),
      .allocator_pending(allocator_pending),
      .deferred_level   (deferred_level)
  );

  // Report frees not yet back in their allocators
  assign route_frees_pending = allocator_pending[ResultAllocator:0] |
      release_busy[ResultAllocator:0];

  assign pool_frees_pending = allocator_pending[BucketAllocator] || release_busy[BucketAllocator];

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext_pending
    if (ExtensionPresent) begin : gen_present
      assign ext_frees_pending[stage-ExtFirstStage] = allocator_pending[ext_allocator(
          stage
      )] || release_busy[ext_allocator(
          stage
      )];
    end else begin : gen_absent
      assign ext_frees_pending[stage-ExtFirstStage] = 1'b0;
    end
  end

  // Pass released rule IDs to the ACL engine
  assign rule_release_valid = release_valid[RuleAllocator];
  assign release_ready[RuleAllocator] = rule_release_ready;
  assign release_busy[RuleAllocator] = 1'b0;
  assign rule_release_id = RuleIdWidth'(release_addr);

  // Rule IDs have no bitmap, so their allocator slot counts nothing and never fails
  assign free_count[RuleAllocator] = '0;
  assign alloc_lost[RuleAllocator] = 1'b0;
  assign error[RuleAllocator] = '0;
  assign allocator_init_done[RuleAllocator] = 1'b1;
  assign allocator_inject[RuleAllocator].owned = 1'b0;
  assign allocator_inject[RuleAllocator].done = 1'b0;
  assign allocator_inject[RuleAllocator].skipped = 1'b0;
  assign allocator_inject[RuleAllocator].owned_latency = '0;

  // Offer an injection to every allocator, and let the one it names claim it
  apl_inject_if allocator_inject[BlockAllocators] ();

  apl_inject_fanout #(
      .TARGETS(BlockAllocators)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(allocator_inject)
  );

  // Node bank allocators
  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node
    localparam int unsigned Id = stage - 1;

    apl_buddy_allocator #(
        .ALLOCATOR_ID(Id),
        .UNITS       (NodeDepth[stage]),
        .MIN_CLASS   (0),
        .MAX_ORDER   (NodeMaxOrder),
        .ADDR_W      (NodePtrWidth)
    ) u_allocator (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (node_alloc[stage]),
        .frees_pending(allocator_pending[Id]),
        .release_valid(release_valid[Id]),
        .release_ready(release_ready[Id]),
        .release_addr (release_addr),
        .release_size (release_size),
        .release_busy (release_busy[Id]),
        .inject       (allocator_inject[Id]),
        .init_done    (allocator_init_done[Id]),
        .free_count   (free_count[Id]),
        .word_lost    (alloc_lost[Id]),
        .error        (error[Id])
    );
  end

  // Result table allocator
  apl_buddy_allocator #(
      .ALLOCATOR_ID(ResultAllocator),
      .UNITS       (ResultDepth),
      .MIN_CLASS   (0),
      .MAX_ORDER   (ResultMaxOrder),
      .ADDR_W      (ResultPtrWidth)
  ) u_result_allocator (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (result_alloc),
      .frees_pending(allocator_pending[ResultAllocator]),
      .release_valid(release_valid[ResultAllocator]),
      .release_ready(release_ready[ResultAllocator]),
      .release_addr (release_addr),
      .release_size (release_size),
      .release_busy (release_busy[ResultAllocator]),
      .inject       (allocator_inject[ResultAllocator]),
      .init_done    (allocator_init_done[ResultAllocator]),
      .free_count   (free_count[ResultAllocator]),
      .word_lost    (alloc_lost[ResultAllocator]),
      .error        (error[ResultAllocator])
  );

  // Bucket pool allocator, in blocks of 8 pool words
  apl_buddy_allocator #(
      .ALLOCATOR_ID(BucketAllocator),
      .UNITS       (PoolWords >> PoolMinClass),
      .MIN_CLASS   (PoolMinClass),
      .MAX_ORDER   (PoolMaxOrder),
      .ADDR_W      (PoolPtrWidth)
  ) u_bucket_allocator (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (bucket_alloc),
      .frees_pending(allocator_pending[BucketAllocator]),
      .release_valid(release_valid[BucketAllocator]),
      .release_ready(release_ready[BucketAllocator]),
      .release_addr (release_addr),
      .release_size (release_size),
      .release_busy (release_busy[BucketAllocator]),
      .inject       (allocator_inject[BucketAllocator]),
      .init_done    (allocator_init_done[BucketAllocator]),
      .free_count   (free_count[BucketAllocator]),
      .word_lost    (alloc_lost[BucketAllocator]),
      .error        (error[BucketAllocator])
  );

  // Extension bank allocators
  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext
    if (ExtensionPresent) begin : gen_present
      localparam int unsigned Id = ext_allocator(stage);

      apl_buddy_allocator #(
          .ALLOCATOR_ID(Id),
          .UNITS       (ExtDepth),
          .MIN_CLASS   (0),
          .MAX_ORDER   (NodeMaxOrder),
          .ADDR_W      (NodePtrWidth)
      ) u_allocator (
          .clk          (clk),
          .rst_n        (rst_n),
          .alloc        (ext_alloc[stage]),
          .frees_pending(allocator_pending[Id]),
          .release_valid(release_valid[Id]),
          .release_ready(release_ready[Id]),
          .release_addr (release_addr),
          .release_size (release_size),
          .release_busy (release_busy[Id]),
          .inject       (allocator_inject[Id]),
          .init_done    (allocator_init_done[Id]),
          .free_count   (free_count[Id]),
          .word_lost    (alloc_lost[Id]),
          .error        (error[Id])
      );
    end else begin : gen_absent
      assign ext_alloc[stage].alloc_ready = 1'b0;
      assign ext_alloc[stage].grant_valid = 1'b0;
      assign ext_alloc[stage].grant_status = GrantFull;
      assign ext_alloc[stage].grant_addr = '0;
      assign ext_alloc[stage].grant_reserve = 1'b0;
      assign ext_alloc[stage].free_ready = 1'b0;
    end
  end

  // Gather init in a register, so that no unit passes it on through logic
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= &allocator_init_done;
  end

endmodule
