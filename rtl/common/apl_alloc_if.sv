// Allocator request, grant and free

interface apl_alloc_if #(
    parameter int unsigned ADDR_W = 8
);

  import apl_pkg::*;

  // Allocation
  logic                            alloc_valid;
  logic                            alloc_ready;
  logic       [SizeClassWidth-1:0] alloc_size;
  logic                            alloc_reserve;

  // Grant, in request order
  logic                            grant_valid;
  apl_grant_e                      grant_status;
  logic       [        ADDR_W-1:0] grant_addr;
  logic                            grant_reserve;

  // Free
  logic                            free_valid;
  logic                            free_ready;
  logic       [        ADDR_W-1:0] free_addr;
  logic       [SizeClassWidth-1:0] free_size;

  modport client(
      output alloc_valid,
      input alloc_ready,
      output alloc_size,
      output alloc_reserve,
      input grant_valid,
      input grant_status,
      input grant_addr,
      input grant_reserve,
      output free_valid,
      input free_ready,
      output free_addr,
      output free_size
  );
  modport allocator(
      input alloc_valid,
      output alloc_ready,
      input alloc_size,
      input alloc_reserve,
      output grant_valid,
      output grant_status,
      output grant_addr,
      output grant_reserve,
      input free_valid,
      output free_ready,
      input free_addr,
      input free_size
  );

endinterface
