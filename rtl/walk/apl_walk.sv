// VRF root and tree-bitmap walk

module apl_walk
  import apl_pkg::*;
  import apl_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    apl_entry_if.sink   entry,
    apl_route_if.source route,

    apl_maint_if.bank root_maint,
    apl_maint_if.bank short_a_maint,
    apl_maint_if.bank short_b_maint,
    apl_maint_if.bank node_maint   [1:Stages],

    apl_inject_if.target inject,

    input  logic            [ScrubIntervalWidth-1:0] scrub_interval,
    output logic            [        WalkTables-1:0] init_done,
    output apl_bank_error_t [        WalkTables-1:0] error
);

  apl_lookup_if #(
      .ADDR_W(RootAddrWidth),
      .DATA_W(RootWordWidth)
  ) root_slot ();

  apl_lookup_if #(
      .ADDR_W(ShortAAddrWidth),
      .DATA_W(ShortWordWidth)
  ) short_a_slot ();

  apl_lookup_if #(
      .ADDR_W(ShortBAddrWidth),
      .DATA_W(ShortWordWidth)
  ) short_b_slot ();

  apl_walk_context_t                    walk_context[Stages+1];
  logic                                 node_valid  [Stages+1];
  logic              [NodePtrWidth-1:0] node_addr   [Stages+1];
  // verilator lint_off UNUSEDSIGNAL
  // The last stage has no bank after it to reserve.
  logic                                 node_reserve[Stages+1];
  // verilator lint_on UNUSEDSIGNAL
  apl_walk_result_t                     walk_result;

  // Hand-off state, with the valid bits as its control
  typedef struct packed {
    apl_walk_result_t walk;
    apl_token_t       token;
  } handoff_t;

  function automatic handoff_t handoff_control();
    handoff_t bits = '0;
    bits.walk.valid  = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  localparam handoff_t HandoffControl = handoff_control();

  // Error injection, one port per bank in table id order
  apl_inject_if bank_inject[WalkTables] ();

  apl_inject_fanout #(
      .TARGETS(WalkTables)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(bank_inject)
  );

  // Root stage and its banks
  apl_root_stage u_root_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .entry       (entry),
      .root_slot   (root_slot),
      .short_a_slot(short_a_slot),
      .short_b_slot(short_b_slot),
      .context_out (walk_context[0]),
      .node_valid  (node_valid[0]),
      .node_addr   (node_addr[0]),
      .node_reserve(node_reserve[0])
  );

  // Buffer the root and short banks' requests
  // Their slots come from the intake register, which is loaded in the cycle before the read, so
  // no flop can reserve them ahead.
  assign root_slot.reserve    = 1'b0;
  assign short_a_slot.reserve = 1'b0;
  assign short_b_slot.reserve = 1'b0;

  apl_table_bank #(
      .TABLE_ID      (TableRoot),
      .DEPTH         (RootDepth),
      .DATA_W        (RootWordWidth),
      .MAINT_REGISTER(1'b1)
  ) u_root_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (root_slot),
      .maint         (root_maint),
      .inject        (bank_inject[int'(TableRoot)]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done[int'(TableRoot)]),
      .error         (error[int'(TableRoot)])
  );

  apl_table_bank #(
      .TABLE_ID      (TableShortA),
      .DEPTH         (ShortADepth),
      .DATA_W        (ShortWordWidth),
      .MAINT_REGISTER(1'b1)
  ) u_short_a_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (short_a_slot),
      .maint         (short_a_maint),
      .inject        (bank_inject[int'(TableShortA)]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done[int'(TableShortA)]),
      .error         (error[int'(TableShortA)])
  );

  apl_table_bank #(
      .TABLE_ID      (TableShortB),
      .DEPTH         (ShortBDepth),
      .DATA_W        (ShortWordWidth),
      .MAINT_REGISTER(1'b1)
  ) u_short_b_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (short_b_slot),
      .maint         (short_b_maint),
      .inject        (bank_inject[int'(TableShortB)]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done[int'(TableShortB)]),
      .error         (error[int'(TableShortB)])
  );

  // Node stages and their banks
  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_stage
    localparam int unsigned BankAddrWidth = bank_address_width(stage);
    localparam apl_table_t TableId = node_table(stage);

    apl_lookup_if #(
        .ADDR_W(BankAddrWidth),
        .DATA_W(NodeWordWidth)
    ) slot ();

    apl_maint_if #(
        .ADDR_W(BankAddrWidth),
        .DATA_W(NodeWordWidth)
    ) maint ();

    apl_walk_stage #(
        .TABLE_ID     (TableId),
        .NEXT_TABLE_ID(stage < Stages ? node_table(stage + 1) : TableNone),
        .DEPTH        (NodeDepth[stage]),
        .NIBBLE       (stage + 1),
        .LAST         (stage == Stages),
        .IPV4_LAST    (stage >= Ipv4LastStage)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .context_in    (walk_context[stage-1]),
        .node_valid_in (node_valid[stage-1]),
        .node_addr_in  (node_addr[stage-1]),
        .slot          (slot),
        .context_out   (walk_context[stage]),
        .node_valid_out(node_valid[stage]),
        .node_addr_out (node_addr[stage]),
        .next_reserve  (node_reserve[stage])
    );

    // Take the reservation from the stage before, which holds the lookup a cycle ahead
    assign slot.reserve = node_reserve[stage-1];

    // Narrow the node port to the bank depth
    // The route engine keeps node addresses below the depth, so the upper bits are dropped.
    assign maint.req_valid = node_maint[stage].req_valid;
    assign maint.req_op = node_maint[stage].req_op;
    assign maint.req_addr = node_maint[stage].req_addr[BankAddrWidth-1:0];
    assign maint.req_data = node_maint[stage].req_data;
    assign maint.req_tag = node_maint[stage].req_tag;
    assign node_maint[stage].req_ready = maint.req_ready;
    assign node_maint[stage].rsp_valid = maint.rsp_valid;
    assign node_maint[stage].rsp_op = maint.rsp_op;
    assign node_maint[stage].rsp_tag = maint.rsp_tag;
    assign node_maint[stage].rsp_data = maint.rsp_data;
    assign node_maint[stage].rsp_ecc = maint.rsp_ecc;
    assign node_maint[stage].rsp_lane_ecc = maint.rsp_lane_ecc;
    assign node_maint[stage].staged = maint.staged;
    assign node_maint[stage].commit_done = maint.commit_done;

    apl_table_bank #(
        .TABLE_ID(TableId),
        .DEPTH   (NodeDepth[stage]),
        .DATA_W  (NodeWordWidth)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot          (slot),
        .maint         (maint),
        .inject        (bank_inject[int'(TableId)]),
        .scrub_interval(scrub_interval),
        .init_done     (init_done[int'(TableId)]),
        .error         (error[int'(TableId)])
    );
  end

  // Gather the walk's answer when stage 14 is done
  always_comb begin
    walk_result.valid = walk_context[Stages].valid;
    walk_result.epoch = walk_context[Stages].epoch;
    walk_result.tag = walk_context[Stages].tag;
    walk_result.bad_vrf = walk_context[Stages].bad_vrf;
    walk_result.flow_hash = walk_context[Stages].flow_hash;
    walk_result.route_hit = walk_context[Stages].best_valid;
    walk_result.result_ptr = walk_context[Stages].best_base +
        ResultPtrWidth'(walk_context[Stages].best_offset);
    walk_result.ecc_error = walk_context[Stages].ecc_error;
  end

  // Wait for the extension, which meets the walk at the result read
  if (ResultReadCycle > WalkDoneCycle) begin : gen_result_delay
    handoff_t handoff_in;
    handoff_t handoff;

    assign handoff_in = '{walk: walk_result, token: walk_context[Stages].token};

    apl_step_delay #(
        .state_t(handoff_t),
        .CYCLES (ResultReadCycle - WalkDoneCycle),
        .CONTROL(HandoffControl)
    ) u_result_delay (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_state (handoff_in),
        .out_state(handoff)
    );

    assign route.walk  = handoff.walk;
    assign route.token = handoff.token;
  end else begin : gen_result_direct
    assign route.walk  = walk_result;
    assign route.token = walk_context[Stages].token;
  end

endmodule
