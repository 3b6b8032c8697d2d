// Epoch unit testbench wrapper

module apl_epoch_unit_tb
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Epoch state from the front end
    input logic [EpochWidth-1:0] current,
    input logic [    Epochs-1:0] busy,

    // Filing
    input  logic                        free_valid,
    output logic                        free_ready,
    input  logic [AllocatorIdWidth-1:0] free_allocator,
    input  logic [  BlockAddrWidth-1:0] free_addr,
    input  logic [  SizeClassWidth-1:0] free_size,
    input  logic [      EpochWidth-1:0] free_epoch,

    // Releases
    output logic [    Allocators-1:0] release_valid,
    input  logic [    Allocators-1:0] release_ready,
    output logic [BlockAddrWidth-1:0] release_addr,
    output logic [SizeClassWidth-1:0] release_size,
    input  logic [    Allocators-1:0] release_busy,

    // Reclamation state
    output logic                                     epoch_can_advance,
    output logic                                     frees_pending,
    output logic [                   Allocators-1:0] allocator_pending,
    output logic [$clog2(DeferredFreeDepth + 1)-1:0] deferred_level
);

  apl_epoch_if epoch ();

  assign epoch.current = current;
  assign epoch.busy = busy;

  apl_epoch_unit u_epoch_unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .epoch            (epoch),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free             ({free_allocator, free_addr, free_size}),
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

endmodule
