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

    output logic       [RouteAllocators-1:0]                     alloc_valid,
    input  logic       [RouteAllocators-1:0]                     alloc_ready,
    output logic       [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_size,
    output logic       [RouteAllocators-1:0]                     alloc_reserve,
    input  logic       [RouteAllocators-1:0]                     grant_valid,
    input  apl_grant_e [RouteAllocators-1:0]                     grant_status,
    input  logic       [RouteAllocators-1:0][RouteAddrWidth-1:0] grant_addr,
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
    AllocReturn
  } alloc_state_e;

  alloc_state_e [RouteAllocators-1:0] state;
  logic         [RouteAllocators-1:0] asking;
  logic         [RouteAllocators-1:0] refused;
  logic         [RouteAllocators-1:0] settled;
  logic                               abort;
  logic                               failing;

  // Give up once one allocator is full and none still waits for a grant
  assign abort = |refused && !(|asking);

  for (genvar index = 0; index < RouteAllocators; index++) begin : gen_allocator
    logic [RetryWidth-1:0] retry;

    assign asking[index]  = state[index] == AllocRequest || state[index] == AllocWait;
    assign refused[index] = state[index] == AllocFull;
    assign settled[index] = state[index] == AllocHeld || state[index] == AllocIdle;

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
          AllocHeld: if (abort) state[index] <= AllocReturn;
          AllocFull: if (abort) state[index] <= AllocIdle;
          AllocReturn: if (free_ready[index]) state[index] <= AllocIdle;
          default: state[index] <= AllocIdle;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (start) begin
        alloc_size[index] <= size[index];
      end
      if (state[index] == AllocWait && grant_valid[index]) begin
        addr[index] <= grant_addr[index];
        retry <= RetryWidth'(RetryDelay);
      end else if (state[index] == AllocRetry && retry != '0) begin
        retry <= retry - 1'b1;
      end
    end

    assign alloc_valid[index] = state[index] == AllocRequest;
    assign alloc_reserve[index] = reserve;
    assign free_valid[index] = state[index] == AllocReturn;
    assign free_addr[index] = addr[index];
    assign free_size[index] = alloc_size[index];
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

  assign done   = !failing && !(|refused) && &settled && !start;
  assign failed = failing && state == '0;

endmodule
