// Epoch unit checker

module apl_epoch_unit_chk
  import apl_pkg::*;
#(
    parameter int unsigned DEFERRED_COUNT_W = $clog2(DeferredFreeDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Epoch state
    input logic [EpochWidth-1:0] current,
    input logic [    Epochs-1:0] busy,

    // Filing and release
    input logic                        free_valid,
    input logic                        free_ready,
    input logic [AllocatorIdWidth-1:0] free_allocator,
    input logic [      EpochWidth-1:0] free_epoch,
    input logic [      Allocators-1:0] release_valid,
    input logic [      Allocators-1:0] release_ready,
    input logic [      EpochWidth-1:0] release_epoch,
    input logic [      Allocators-1:0] release_busy,

    // Reclamation state
    input logic                        epoch_can_advance,
    input logic                        frees_pending,
    input logic [      Allocators-1:0] allocator_pending,
    input logic [DEFERRED_COUNT_W-1:0] deferred_level
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic push;
  logic pop;
  logic released_early;
  logic [DEFERRED_COUNT_W-1:0] filed[Epochs];
  logic [DEFERRED_COUNT_W-1:0] held[Allocators];

  assign push = free_valid && free_ready;
  assign pop  = |(release_valid & release_ready);

  // File only under the current epoch and for a known allocator
  assert property (push |-> free_epoch == current && int'(free_allocator) < Allocators)
  else $error("free filed under epoch %0d while %0d is current", free_epoch, current);

  // Never overflow the queue
  assert property (push |-> deferred_level < DEFERRED_COUNT_W'(DeferredFreeDepth))
  else $error("free filed into a full queue");

  assert property (deferred_level <= DEFERRED_COUNT_W'(DeferredFreeDepth))
  else $error("queue level %0d above its depth", deferred_level);

  // Offer each release to one allocator
  assert property ($onehot0(release_valid))
  else $error("release offered to two allocators");

  // Release never while the same or an older epoch holds lookups
  // Walk back from the released epoch to the one after the current epoch.
  always_comb begin
    released_early = release_epoch == current;
    for (int back = 0; back < Epochs - 1; back++) begin
      logic [EpochWidth-1:0] older;
      older = release_epoch - EpochWidth'(back);
      if (busy[older]) released_early = 1'b1;
      if (older == current + EpochWidth'(1)) break;
    end
  end

  assert property (release_valid != '0 |-> !released_early)
  else
    $error(
        "free of epoch %0d released while epoch %0d is current with busy %b",
        release_epoch,
        current,
        busy
    );

  // Count filed entries independently
  always_ff @(posedge clk) begin
    for (int e = 0; e < Epochs; e++) begin
      if (!rst_n) begin
        filed[e] <= '0;
      end else begin
        filed[e] <= filed[e] + DEFERRED_COUNT_W'(push && free_epoch == EpochWidth'(e))
            - DEFERRED_COUNT_W'(pop && release_epoch == EpochWidth'(e));
      end
    end
    for (int allocator = 0; allocator < Allocators; allocator++) begin
      if (!rst_n) begin
        held[allocator] <= '0;
      end else begin
        held[allocator] <= held[allocator]
            + DEFERRED_COUNT_W'(push && int'(free_allocator) == allocator)
            - DEFERRED_COUNT_W'(release_valid[allocator] && release_ready[allocator]);
      end
    end
  end

  // Advance only onto an epoch with no lookups and no pending frees
  assert property (epoch_can_advance == (!busy[current+EpochWidth'(1)]
                                         && filed[current+EpochWidth'(1)] == '0))
  else $error("can_advance %b for epoch %0d", epoch_can_advance, current + EpochWidth'(1));

  // Skip the first cycle after reset, where the past values come from before the reset
  assert property (current != $past(current) && $past(rst_n) |-> $past(epoch_can_advance))
  else $error("epoch advanced to %0d while it could not", current);

  // Report pending frees by allocator and in all
  for (genvar allocator = 0; allocator < Allocators; allocator++) begin : gen_allocator
    assert property (allocator_pending[allocator] == (held[allocator] != '0))
    else $error("pending flag of allocator %0d is wrong", allocator);
  end

  assert property (frees_pending == (deferred_level != '0 || release_busy != '0))
  else $error("frees_pending does not follow the queue and the allocators");

  // Cover deferred-free back-pressure
  cover_deferred_full :
  cover property (deferred_level == DEFERRED_COUNT_W'(DeferredFreeDepth));

  cover_free_stalled :
  cover property (free_valid && !free_ready);

endmodule
