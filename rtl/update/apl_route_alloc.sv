// Route engine block allocation

module apl_route_alloc
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                           start,
    input  logic [RouteAllocators-1:0]                     need,
    input  logic [RouteAllocators-1:0][SizeClassWidth-1:0] size,
    input  logic                                           reserve,
    output logic                                           done,
    output logic                                           failed,
    output logic [RouteAllocators-1:0][RouteAddrWidth-1:0] addr,

    // Reserve restore
    output logic                                           reserve_used,
    input  logic                                           restore,
    input  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] old_addr,
    input  logic [RouteAllocators-1:0][SizeClassWidth-1:0] old_class,
    output logic [RouteAllocators-1:0]                     restored,
    output logic                                           trimming,
    output logic [RouteAllocators-1:0][RouteAddrWidth-1:0] fresh_addr,

    output logic       [RouteAllocators-1:0]                     alloc_valid,
    input  logic       [RouteAllocators-1:0]                     alloc_ready,
    output logic       [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_size,
    output logic       [RouteAllocators-1:0]                     alloc_reserve,
    input  logic       [RouteAllocators-1:0]                     grant_valid,
    input  apl_grant_e [RouteAllocators-1:0]                     grant_status,
    input  logic       [RouteAllocators-1:0][RouteAddrWidth-1:0] grant_addr,
    input  logic       [RouteAllocators-1:0]                     grant_reserve,
    output logic       [RouteAllocators-1:0]                     free_valid,
    input  logic       [RouteAllocators-1:0]                     free_ready,
    output logic       [RouteAllocators-1:0][RouteAddrWidth-1:0] free_addr,
    output logic       [RouteAllocators-1:0][SizeClassWidth-1:0] free_size
);

  // Ask again after a pause while frees are pending, to leave the allocator free to take them
  localparam int unsigned RetryDelay = 16;
  localparam int unsigned RetryWidth = $clog2(RetryDelay + 1);

  typedef enum logic [2:0] {
    AllocIdle,
    AllocRequest,
    AllocWait,
    AllocRetry,
    AllocHeld,
    AllocFull,
    AllocReturn,
    AllocTrim
  } alloc_state_e;

  alloc_state_e [RouteAllocators-1:0] state;
  logic         [RouteAllocators-1:0] asking;
  logic         [RouteAllocators-1:0] refused;
  logic         [RouteAllocators-1:0] settled;
  logic         [RouteAllocators-1:0] reserve_taken;
  logic         [RouteAllocators-1:0] trim_busy;
  logic                               abort;
  logic                               failing;

  // Give up once one allocator is full and none still waits for a grant
  assign abort = |refused && !(|asking);

  for (genvar index = 0; index < RouteAllocators; index++) begin : gen_allocator
    logic [    RetryWidth-1:0] retry;
    logic [SizeClassWidth-1:0] trim_class;
    logic [SizeClassWidth-1:0] piece_class;
    logic [RouteAddrWidth-1:0] piece_addr;
    logic                      trim_last;

    assign asking[index] = state[index] == AllocRequest || state[index] == AllocWait;
    assign refused[index] = state[index] == AllocFull;
    assign settled[index] = state[index] == AllocHeld || state[index] == AllocIdle;
    assign trim_busy[index] = state[index] == AllocTrim;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[index] <= AllocIdle;
      end else if (start) begin
        state[index] <= need[index] ? AllocRequest : AllocIdle;
      end else begin
        case (state[index])
          AllocRequest: if (alloc_ready[index]) state[index] <= AllocWait;
          AllocWait: begin
            if (grant_valid[index]) begin
              case (grant_status[index])
                GrantOk: state[index] <= AllocHeld;
                GrantPending: state[index] <= AllocRetry;
                default: state[index] <= AllocFull;
              endcase
            end
          end
          AllocRetry: begin
            if (abort) state[index] <= AllocIdle;
            else if (retry == '0) state[index] <= AllocRequest;
          end
          AllocHeld: begin
            if (abort) state[index] <= AllocReturn;
            else if (restore && old_class[index] > alloc_size[index]) state[index] <= AllocTrim;
          end
          AllocFull: if (abort) state[index] <= AllocIdle;
          AllocReturn: if (free_ready[index]) state[index] <= AllocIdle;
          AllocTrim: if (free_ready[index] && trim_last) state[index] <= AllocHeld;
          default: state[index] <= AllocIdle;
        endcase
      end
    end

    // Move a held block back into the old block it replaced
    // The new block is kept for deferred free, and the old block is given back from its top down
    // to the size of the new array, one buddy half per free.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reserve_taken[index] <= 1'b0;
        restored[index] <= 1'b0;
      end else if (start) begin
        reserve_taken[index] <= 1'b0;
        restored[index] <= 1'b0;
      end else begin
        if (state[index] == AllocWait && grant_valid[index] && grant_status[index] == GrantOk) begin
          reserve_taken[index] <= grant_reserve[index];
        end
        if (restore && state[index] == AllocHeld) restored[index] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (restore && state[index] == AllocHeld) begin
        fresh_addr[index] <= addr[index];
        trim_class <= old_class[index];
      end else if (state[index] == AllocTrim && free_ready[index]) begin
        trim_class <= piece_class;
      end
    end

    assign piece_class = trim_class - 1'b1;
    assign piece_addr  = addr[index] + (RouteAddrWidth'(1) << piece_class);
    assign trim_last   = piece_class == alloc_size[index];

    always_ff @(posedge clk) begin
      if (start) begin
        alloc_size[index] <= size[index];
      end
      if (state[index] == AllocWait && grant_valid[index]) begin
        addr[index] <= grant_addr[index];
        retry <= RetryWidth'(RetryDelay);
      end else if (restore && state[index] == AllocHeld) begin
        addr[index] <= old_addr[index];
      end else if (state[index] == AllocRetry && retry != '0) begin
        retry <= retry - 1'b1;
      end
    end

    assign alloc_valid[index] = state[index] == AllocRequest;
    assign alloc_reserve[index] = reserve;
    assign free_valid[index] = state[index] == AllocReturn || state[index] == AllocTrim;
    assign free_addr[index] = (state[index] == AllocTrim) ? piece_addr : addr[index];
    assign free_size[index] = (state[index] == AllocTrim) ? piece_class : alloc_size[index];
  end

  // Report the outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failing <= 1'b0;
    end else if (start) begin
      failing <= 1'b0;
    end else if (abort) begin
      failing <= 1'b1;
    end
  end

  assign reserve_used = |reserve_taken;
  assign trimming = |trim_busy;

  assign done = !failing && !(|refused) && &settled && !start;
  assign failed = failing && state == '0;

endmodule
