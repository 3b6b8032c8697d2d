// Long-prefix extension

module apl_extension
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    localparam int unsigned ExtBanks = AnchorWays + ExtStages,
    localparam int unsigned ExtAddrWidth = width_of(ExtDepth)
) (
    input logic clk,
    input logic rst_n,

    apl_entry_if.sink       entry,
    apl_route_if.ext_source route,

    apl_maint_if.bank anchor_way_maint  [                AnchorWays],
    apl_maint_if.bank anchor_stash_maint,
    apl_maint_if.bank ext_maint         [ExtFirstStage:ExtLastStage],

    apl_inject_if.target inject,

    input  logic            [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                     init_done,
    output apl_bank_error_t [          ExtBanks-1:0] error
);

  localparam int unsigned InjectAnchor = 0;
  localparam int unsigned InjectTargets = 1 + ExtStages;
  localparam int unsigned InlineCycles = ResultReadCycle - ExtFirstReadCycle;

  typedef struct packed {
    logic            hit;
    apl_route_word_t route;
  } inline_t;

  localparam inline_t InlineControl = '{hit: 1'b1, route: '0};

  // Extension nodes share the node word, so their child base must reach the extension depth
  if (ExtDepth < 2 || ExtDepth > 2 ** NodePtrWidth) begin : gen_depth_check
    $error("apl_extension needs ExtDepth from 2 to 2**NodePtrWidth, got %0d", ExtDepth);
  end

  apl_inject_if bank_inject[InjectTargets] ();

  // verilator lint_off UNUSEDSIGNAL
  // The last stage has no children, and only its match and error reach the result stage.
  apl_walk_context_t                    ext_context      [ExtFirstStage-1:ExtLastStage];
  logic                                 ext_node_valid   [ExtFirstStage-1:ExtLastStage];
  logic              [NodePtrWidth-1:0] ext_node_addr    [ExtFirstStage-1:ExtLastStage];
  logic                                 ext_reserve      [ExtFirstStage-1:ExtLastStage];
  // verilator lint_on UNUSEDSIGNAL
  logic              [   ExtStages-1:0] bank_init_done;
  logic                                 anchor_init_done;
  inline_t                              inline_in;
  inline_t                              inline_out;

  apl_inject_fanout #(
      .TARGETS(InjectTargets)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(bank_inject)
  );

  // Anchor probe, from the intake register to the first extension step
  apl_anchor_table u_anchor_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry         (entry),
      .context_out   (ext_context[ExtFirstStage-1]),
      .node_valid_out(ext_node_valid[ExtFirstStage-1]),
      .node_addr_out (ext_node_addr[ExtFirstStage-1]),
      .node_reserve  (ext_reserve[ExtFirstStage-1]),
      .inline_hit    (inline_in.hit),
      .inline_route  (inline_in.route),
      .way_maint     (anchor_way_maint),
      .stash_maint   (anchor_stash_maint),
      .inject        (bank_inject[InjectAnchor]),
      .scrub_interval(scrub_interval),
      .init_done     (anchor_init_done),
      .error         (error[AnchorWays-1:0])
  );

  // Extension stages and their banks
  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_stage
    localparam int unsigned Index = stage - ExtFirstStage;
    localparam apl_table_t TableId = ext_table(stage);

    apl_lookup_if #(
        .ADDR_W(ExtAddrWidth),
        .DATA_W(NodeWordWidth)
    ) slot ();

    apl_walk_stage #(
        .TABLE_ID     (TableId),
        .NEXT_TABLE_ID(stage < ExtLastStage ? ext_table(stage + 1) : TableNone),
        .DEPTH        (ExtDepth),
        .NIBBLE       (stage - 1),
        .LAST         (stage == ExtLastStage),
        .IPV4_LAST    (stage == ExtLastStage)
    ) u_stage (
        .clk           (clk),
        .rst_n         (rst_n),
        .context_in    (ext_context[stage-1]),
        .node_valid_in (ext_node_valid[stage-1]),
        .node_addr_in  (ext_node_addr[stage-1]),
        .slot          (slot),
        .context_out   (ext_context[stage]),
        .node_valid_out(ext_node_valid[stage]),
        .node_addr_out (ext_node_addr[stage]),
        .next_reserve  (ext_reserve[stage])
    );

    // Take the reservation from the step before, which holds the lookup a cycle ahead
    assign slot.reserve = ext_reserve[stage-1];

    apl_table_bank #(
        .TABLE_ID(TableId),
        .DEPTH   (ExtDepth),
        .DATA_W  (NodeWordWidth)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot          (slot),
        .maint         (ext_maint[stage]),
        .inject        (bank_inject[1+Index]),
        .scrub_interval(scrub_interval),
        .init_done     (bank_init_done[Index]),
        .error         (error[AnchorWays+Index])
    );
  end

  // Carry an inline hit to the result read
  apl_step_delay #(
      .state_t(inline_t),
      .CYCLES (InlineCycles),
      .CONTROL(InlineControl)
  ) u_inline_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (inline_in),
      .out_state(inline_out)
  );

  // Hand the extension's best match to the result stage
  assign route.ext = '{
          inline_hit: inline_out.hit,
          route: inline_out.route,
          trie_hit: ext_context[ExtLastStage].best_valid,
          result_base: ext_context[ExtLastStage].best_base,
          result_offset: ext_context[ExtLastStage].best_offset,
          ecc_error: ext_context[ExtLastStage].ecc_error
      };

  // Gather init in a register, so that no unit passes it on through logic
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= anchor_init_done && &bank_init_done;
  end

endmodule
