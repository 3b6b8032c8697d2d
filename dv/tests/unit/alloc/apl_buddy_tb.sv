// Buddy allocator testbench wrapper

module apl_buddy_tb
  import apl_pkg::*;
#(
    parameter int unsigned ALLOCATOR_ID = 0,
    parameter int unsigned UNITS = 64,
    parameter int unsigned MIN_CLASS = 0,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Client port
    input  logic                      alloc_valid,
    output logic                      alloc_ready,
    input  logic [SizeClassWidth-1:0] alloc_size,
    input  logic                      alloc_reserve,
    output logic                      grant_valid,
    output logic [               1:0] grant_status,
    output logic [        ADDR_W-1:0] grant_addr,
    output logic                      grant_reserve,
    input  logic                      free_valid,
    output logic                      free_ready,
    input  logic [        ADDR_W-1:0] free_addr,
    input  logic [SizeClassWidth-1:0] free_size,
    input  logic                      frees_pending,

    // Release port
    input  logic                      release_valid,
    output logic                      release_ready,
    input  logic [BlockAddrWidth-1:0] release_addr,
    input  logic [SizeClassWidth-1:0] release_size,
    output logic                      release_busy,

    // Injection and status
    input  logic                      inject_valid,
    input  logic [               1:0] inject_flips,
    input  logic [               4:0] inject_lane,
    input  logic [  TableIdWidth-1:0] inject_table,
    input  logic                      inject_allocator,
    input  logic [TableAddrWidth-1:0] inject_addr,
    output logic                      inject_owned,
    output logic                      inject_done,
    output logic                      inject_skipped,
    output logic                      init_done,
    output logic [          6*20-1:0] free_count,
    output logic                      word_lost,
    output logic                      error_valid,
    output logic                      error_double,
    output logic [               1:0] error_source,
    output logic [TableAddrWidth-1:0] error_addr
);

  apl_alloc_if #(.ADDR_W(ADDR_W)) alloc ();
  apl_inject_if inject ();
  apl_bank_error_t error;

  assign alloc.alloc_valid = alloc_valid;
  assign alloc.alloc_size = alloc_size;
  assign alloc.alloc_reserve = alloc_reserve;
  assign alloc.free_valid = free_valid;
  assign alloc.free_addr = free_addr;
  assign alloc.free_size = free_size;
  assign alloc_ready = alloc.alloc_ready;
  assign free_ready = alloc.free_ready;
  assign grant_valid = alloc.grant_valid;
  assign grant_status = alloc.grant_status;
  assign grant_addr = alloc.grant_addr;
  assign grant_reserve = alloc.grant_reserve;
  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flips;
  assign inject.lane = inject_lane;
  assign inject.table_id = inject_table;
  assign inject.allocator = inject_allocator;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  apl_buddy_allocator #(
      .ALLOCATOR_ID(ALLOCATOR_ID),
      .UNITS       (UNITS),
      .MIN_CLASS   (MIN_CLASS),
      .MAX_ORDER   (MAX_ORDER),
      .ADDR_W      (ADDR_W)
  ) u_allocator (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc),
      .frees_pending(frees_pending),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_addr (release_addr),
      .release_size (release_size),
      .release_busy (release_busy),
      .inject       (inject),
      .init_done    (init_done),
      .free_count   (free_count),
      .word_lost    (word_lost),
      .error        (error)
  );

  assign error_valid  = error.valid;
  assign error_double = error.double_error;
  assign error_source = error.source;
  assign error_addr   = error.addr;

endmodule
