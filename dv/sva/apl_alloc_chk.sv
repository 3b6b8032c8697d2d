// Buddy allocator checker

module apl_alloc_chk
  import apl_pkg::*;
#(
    parameter int unsigned UNITS = 64,
    parameter int unsigned MIN_CLASS = 0,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned ADDR_W = 6,
    // Track every unit with a shadow bitmap up to this many units
    parameter int unsigned SHADOW_LIMIT = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Client port
    input logic                            alloc_valid,
    input logic                            alloc_ready,
    input logic       [SizeClassWidth-1:0] alloc_size,
    input logic                            grant_valid,
    input apl_grant_e                      grant_status,
    input logic       [        ADDR_W-1:0] grant_addr,
    input logic                            free_valid,
    input logic                            free_ready,
    input logic       [        ADDR_W-1:0] free_addr,
    input logic       [SizeClassWidth-1:0] free_size,

    // Release port
    input logic                      release_valid,
    input logic                      release_ready,
    input logic [BlockAddrWidth-1:0] release_addr,
    input logic [SizeClassWidth-1:0] release_size,
    input logic                      release_busy,

    // Injection and errors
    input logic            inject_valid,
    input logic            inject_start,
    input logic            inject_done,
    input apl_bank_error_t error
);

  // Clean latencies, in cycles after the handshake
  localparam int unsigned GrantLatency = 5;
  localparam int unsigned RefuseLatency = 2;
  // Longest operation without errors (an allocation that splits from the largest order to the
  // smallest, one bitmap word per cycle), and the wait behind the other three requesters
  localparam int unsigned LongestOperation = 2 * MAX_ORDER + 7;
  localparam int unsigned AcceptBound = 3 * LongestOperation;
  localparam int unsigned MaxClass = MIN_CLASS + MAX_ORDER;
  localparam int unsigned WaitWidth = 8;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic alloc_accept;
  logic free_accept;
  logic release_accept;
  logic inject_served;
  logic outstanding;
  logic searched_again;
  logic [WaitWidth-1:0] grant_wait;
  logic [WaitWidth-1:0] alloc_wait;
  logic [WaitWidth-1:0] free_wait;
  logic [WaitWidth-1:0] release_wait;
  logic lost_event;
  logic [WaitWidth-1:0] busy_left;

  assign alloc_accept = alloc_valid && alloc_ready;
  assign free_accept = free_valid && free_ready;
  assign release_accept = release_valid && release_ready;
  assign lost_event = error.valid && error.double_error;

  // Accept nothing before the init sweep ends
  assert property (!init_done |-> !alloc_ready && !free_ready && !release_ready)
  else $error("transfer accepted during the init sweep");

  // Offer nothing while rst_n is low
  // This property samples rst_n low at the edge that ends the cycle in which it falls, so it needs
  // its own disable, without the reset term of the default.
  assert property (disable iff ($time == 0) !rst_n |-> !alloc_ready && !free_ready && !release_ready)
  else $error("ready while rst_n is low");

  // Take one transfer per cycle
  assert property ($onehot0({alloc_accept, free_accept, release_accept}))
  else $error("two transfers accepted in one cycle");

  // Compare classes as signed integers, so that a smallest class of 0 leaves no constant compare
  function automatic logic class_in_range(input logic [SizeClassWidth-1:0] size_class);
    return int'(size_class) >= int'(MIN_CLASS) && int'(size_class) <= int'(MaxClass);
  endfunction

  // Keep requests within the classes of the allocator
  assert property (alloc_accept |-> int'(alloc_size) <= int'(MaxClass))
  else $error("allocation of class %0d above the largest", alloc_size);

  assert property (free_accept |-> class_in_range(
      free_size
  ) && (free_addr & ((ADDR_W'(1) << free_size) - ADDR_W'(1))) == '0 &&
      int'(free_addr) < (UNITS << MIN_CLASS))
  else $error("free of class %0d at %0h is not an aligned block", free_size, free_addr);

  assert property (release_accept |-> class_in_range(
      release_size
  ) && (release_addr & ((BlockAddrWidth'(1) << release_size) - 1'b1)) == '0 &&
      int'(release_addr) < (UNITS << MIN_CLASS))
  else $error("release of class %0d at %0h is not an aligned block", release_size, release_addr);

  // Answer every request exactly once
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (alloc_accept) outstanding <= 1'b1;
    else if (grant_valid) outstanding <= 1'b0;
  end

  assert property (grant_valid |-> outstanding)
  else $error("grant without a request");

  assert property (alloc_ready |-> !outstanding || grant_valid)
  else $error("second request taken before the grant");

  // Grant within the latency, restarting after each word lost on the way
  always_ff @(posedge clk) begin
    if (!rst_n || alloc_accept || lost_event) grant_wait <= '0;
    else if (outstanding && grant_wait != '1) grant_wait <= grant_wait + 1'b1;
    if (!rst_n || alloc_accept) searched_again <= 1'b0;
    else if (outstanding && lost_event) searched_again <= 1'b1;
  end

  // A lost word shows on the error port in the cycle the search starts again, so allow that cycle.
  assert property (outstanding && !grant_valid && !lost_event |-> grant_wait < WaitWidth'(GrantLatency))
  else $error("no grant %0d cycles after the request", GrantLatency);

  assert property (grant_valid && grant_status != GrantOk
                   |-> grant_wait == (searched_again ? '0 : WaitWidth'(RefuseLatency - 1)))
  else $error("refusal not %0d cycles after the request or the last lost word", RefuseLatency);

  assert property (grant_valid && grant_status == GrantOk
                   |-> (grant_addr & ((ADDR_W'(1) << MIN_CLASS) - ADDR_W'(1))) == '0
                   && int'(grant_addr) < (UNITS << MIN_CLASS))
  else $error("grant address %0h outside the table", grant_addr);

  // Accept every requester within the bound while no word is lost
  always_ff @(posedge clk) begin
    if (!rst_n || !alloc_valid || alloc_ready || lost_event) alloc_wait <= '0;
    else if (init_done && alloc_wait != '1) alloc_wait <= alloc_wait + 1'b1;
    if (!rst_n || !free_valid || free_ready || lost_event) free_wait <= '0;
    else if (init_done && free_wait != '1) free_wait <= free_wait + 1'b1;
    if (!rst_n || !release_valid || release_ready || lost_event) release_wait <= '0;
    else if (init_done && release_wait != '1) release_wait <= release_wait + 1'b1;
  end

  assert property (alloc_wait <= WaitWidth'(AcceptBound + 2 * (MAX_ORDER + 1)))
  else $error("allocation request waits %0d cycles", alloc_wait);

  assert property (free_wait <= WaitWidth'(AcceptBound + 2 * (MAX_ORDER + 1)))
  else $error("free waits %0d cycles", free_wait);

  assert property (release_wait <= WaitWidth'(AcceptBound + 2 * (MAX_ORDER + 1)))
  else $error("release waits %0d cycles", release_wait);

  // Finish a released free in a fixed number of cycles, a read and a write per order from its own
  // up and one decode cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_left <= '0;
    end else if (release_accept) begin
      busy_left <= WaitWidth'(2 * (int'(MaxClass) - int'(release_size) + 1) + 1);
    end else if (busy_left != '0) begin
      busy_left <= busy_left - 1'b1;
    end
  end

  assert property (release_busy == (busy_left != '0))
  else $error("released free busy for the wrong number of cycles");

  // Finish an injection only while one is asked for
  assert property (inject_done |-> inject_valid)
  else $error("injection done without a request");

  // Serve a held injection request once, because a second pass would undo the flips
  always_ff @(posedge clk) begin
    if (!rst_n || !inject_valid) inject_served <= 1'b0;
    else if (inject_start) inject_served <= 1'b1;
  end

  assert property (inject_start |-> inject_valid && !inject_served)
  else $error("injection request served twice");

  // Report errors as allocator errors of a class the allocator has
  assert property (error.valid |-> error.source == SourceAllocator && class_in_range(
      error.addr[TableAddrWidth-1-:SizeClassWidth]
  ))
  else $error("bad allocator error event %0h", error.addr);

  // Shadow every unit for small allocators
  if (UNITS <= SHADOW_LIMIT) begin : gen_shadow
    logic [UNITS-1:0] taken;
    logic [SizeClassWidth-1:0] request_class;
    logic [UNITS-1:0] grant_span;
    logic [UNITS-1:0] free_span;
    logic [UNITS-1:0] release_span;

    function automatic logic [UNITS-1:0] span(input int unsigned unit, input int unsigned order);
      return ((UNITS'(1) << (1 << order)) - UNITS'(1)) << unit;
    endfunction

    always_ff @(posedge clk) begin
      if (alloc_accept) begin
        request_class <= int'(alloc_size) < int'(MIN_CLASS) ? SizeClassWidth'(MIN_CLASS)
            : alloc_size;
      end
    end

    assign grant_span = span(int'(grant_addr) >> MIN_CLASS, int'(request_class) - MIN_CLASS);
    assign free_span = span(int'(free_addr) >> MIN_CLASS, int'(free_size) - MIN_CLASS);
    assign release_span = span(int'(release_addr) >> MIN_CLASS, int'(release_size) - MIN_CLASS);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken <= '0;
      end else begin
        taken <= (taken | (grant_valid && grant_status == GrantOk ? grant_span : '0))
            & ~(free_accept ? free_span : '0) & ~(release_accept ? release_span : '0);
      end
    end

    // Never grant a unit that is held
    assert property (grant_valid && grant_status == GrantOk |-> (taken & grant_span) == '0)
    else $error("block at %0h granted while allocated", grant_addr);

    // Free only units that are held
    assert property (free_accept |-> (taken & free_span) == free_span)
    else $error("free of block %0h that is not allocated", free_addr);

    assert property (release_accept |-> (taken & release_span) == release_span)
    else $error("release of block %0h that is not allocated", release_addr);
  end

endmodule
