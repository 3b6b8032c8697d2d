// Command dispatcher

module apl_dispatcher
  import apl_pkg::*;
#(
    parameter logic [Engines-1:0] ENGINES_PRESENT = '1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Fence condition and turn
    input logic                frees_pending,
    input logic [SeqWidth-1:0] head_seq,

    // Command queue head
    input  logic                       head_valid,
    output logic                       head_ready,
    input  logic [DescriptorWidth-1:0] head_descriptor,

    // Engines
    apl_command_if.dispatcher route_command,
    apl_command_if.dispatcher ecmp_command,
    apl_command_if.dispatcher acl_command,

    // Command order and own completions
    apl_order_if.dispatcher order,
    apl_commit_if.engine    commit,

    // Dispatch pulse, one cycle late, for the command count
    output logic dispatched,

    // Commands taken from the queue and not yet through their turn
    output logic busy
);

  localparam int unsigned OrderDepth = 16;
  localparam int unsigned OwnDepth = 4;

  typedef struct packed {
    logic [EngineIdWidth-1:0] engine;
    logic [SeqWidth-1:0]      seq;
  } order_entry_t;

  typedef struct packed {
    logic                fence;
    logic                bad;
    logic [7:0]          opcode;
    logic [SeqWidth-1:0] seq;
  } own_entry_t;

  logic staged_valid;
  logic [DescriptorWidth-1:0] staged_descriptor;
  logic [EngineIdWidth-1:0] check_engine;
  logic check_fence;
  logic check_bad;
  logic [EngineIdWidth-1:0] target;
  logic offer;
  logic [Engines-1:0] engine_ready;
  logic fire;
  logic [SeqWidth-1:0] staged_seq;
  logic order_ready;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  order_entry_t order_head;
  logic own_ready;
  logic own_valid;
  logic own_pop;
  own_entry_t own_entry;
  own_entry_t own_head;
  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from in_ready, so the count of own completions is not needed.
  logic [$clog2(OwnDepth+1)-1:0] own_count;
  // verilator lint_on UNUSEDSIGNAL

  // Take the queue head into a skid buffer
  // The head comes from the register file's read data and the engines' ready from their state
  // decodes, so both arrive late. Dispatching from flops keeps every output of the control unit
  // off that path.
  apl_skid #(
      .WIDTH(DescriptorWidth)
  ) u_head_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid),
      .in_ready (head_ready),
      .in_data  (head_descriptor),
      .out_valid(staged_valid),
      .out_ready(fire),
      .out_data (staged_descriptor)
  );

  apl_command_check u_check (
      .descriptor(staged_descriptor),
      .engine    (check_engine),
      .fence     (check_fence),
      .bad       (check_bad)
  );

  // Complete commands of an absent engine here, so the block never hangs
  assign target = ENGINES_PRESENT[check_engine] ? check_engine : EngineDispatcher;
  assign staged_seq = staged_descriptor[DescriptorSeqLsb+:SeqWidth];

  // Offer a command only with room in the order queue
  assign offer = staged_valid && init_done && order_ready;

  assign route_command.valid = offer && target == EngineRoute;
  assign ecmp_command.valid = offer && target == EngineEcmp;
  assign acl_command.valid = offer && target == EngineAcl;

  // Hand each engine the fields it reads
  assign route_command.fields = route_fields_of(staged_descriptor);
  assign ecmp_command.fields = ecmp_fields_of(staged_descriptor);
  assign acl_command.fields = acl_fields_of(staged_descriptor);
  assign route_command.seq = staged_seq;
  assign ecmp_command.seq = staged_seq;
  assign acl_command.seq = staged_seq;

  always_comb begin
    engine_ready = '0;
    engine_ready[EngineDispatcher] = own_ready;
    engine_ready[EngineRoute] = route_command.ready;
    engine_ready[EngineEcmp] = ecmp_command.ready;
    engine_ready[EngineAcl] = acl_command.ready;
  end

  assign fire = offer && engine_ready[target];

  // Report each dispatch from a flop, because the queue is a layout unit of its own
  always_ff @(posedge clk) begin
    if (!rst_n) dispatched <= 1'b0;
    else dispatched <= fire;
  end

  // Record the order of every dispatched command
  apl_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire),
      .in_ready (order_ready),
      .in_data  ({target, staged_seq}),
      .out_valid(order.valid),
      .out_ready(order.ready),
      .out_data (order_head),
      .count    (order_count)
  );

  assign order.engine = order_head.engine;
  assign order.seq = order_head.seq;
  assign busy = order_count != '0 || staged_valid;

  // Queue the commands completed here
  assign own_entry = '{
          fence: check_fence && !check_bad,
          bad: target != check_engine || check_bad,
          opcode: staged_descriptor[7:0],
          seq: staged_seq
      };

  apl_fifo #(
      .WIDTH($bits(own_entry_t)),
      .DEPTH(OwnDepth)
  ) u_own (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && target == EngineDispatcher),
      .in_ready (own_ready),
      .in_data  (own_entry),
      .out_valid(own_valid),
      .out_ready(own_pop),
      .out_data (own_head),
      .count    (own_count)
  );

  // Hold a fence until its turn and until every deferred free is back
  // Once the fence has the turn nothing else can commit, so frees_pending only falls and the
  // request stays up until granted.
  assign commit.req_valid = own_valid
      && (!own_head.fence || (own_head.seq == head_seq && !frees_pending));
  assign own_pop = commit.req_valid && commit.req_ready;

  assign commit.req_table = TableNone;
  assign commit.req_unlinks = 1'b0;
  assign commit.req_last = 1'b1;
  assign commit.req_completion = '{
          data: '0,
          reserved: '0,
          ecc: EccClean,
          status: own_head.bad ? StatusBadCommand : StatusOk,
          opcode: apl_opcode_e'(own_head.opcode),
          seq: own_head.seq
      };
  assign commit.free_valid = 1'b0;
  assign commit.free = '0;

endmodule
