// Commit sequencer

module apl_commit_sequencer
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command order
    apl_order_if.sequencer order,

    // Commit requests by engine
    apl_commit_if.sequencer dispatcher_commit,
    apl_commit_if.sequencer route_commit,
    apl_commit_if.sequencer ecmp_commit,
    apl_commit_if.sequencer acl_commit,

    // Commit token and epoch
    apl_token_if.sequencer commit_token,
    apl_epoch_if.observer epoch,
    input logic epoch_can_advance,

    // Deferred-free queue
    output logic                       free_valid,
    input  logic                       free_ready,
    output apl_free_t                  free,
    output logic      [EpochWidth-1:0] free_epoch,

    // Completion queue
    output logic            post_valid,
    input  logic            post_ready,
    output apl_completion_t post_record,

    // Commit waiting for the epoch or for deferred-free room
    output logic hold
);

  logic [Engines-1:0] req_valid;
  apl_table_t [Engines-1:0] req_table;
  logic [Engines-1:0] req_unlinks;
  logic [Engines-1:0] req_last;
  apl_completion_t [Engines-1:0] req_completion;
  logic [Engines-1:0] engine_free_valid;
  apl_free_t [Engines-1:0] engine_free;
  logic [Engines-1:0] req_ready;
  logic [Engines-1:0] engine_free_ready;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    apl_free_t             free;
  } stage_t;

  logic free_turn;
  logic stage_in_valid;
  logic stage_in_ready;
  stage_t stage_in;
  stage_t stage_out;

  logic head_request;
  logic head_needs_token;
  logic head_last;
  apl_completion_t head_completion;
  logic [Engines-1:0] ready_q;
  logic accept;
  logic direct_post;
  logic token_post;
  logic post_event;

  logic grant_valid;
  apl_table_t grant_table;
  logic grant_advance;
  logic grant_last;
  apl_completion_t grant_completion;

  // Gather the engines by id
  assign req_valid[EngineDispatcher] = dispatcher_commit.req_valid;
  assign req_valid[EngineRoute] = route_commit.req_valid;
  assign req_valid[EngineEcmp] = ecmp_commit.req_valid;
  assign req_valid[EngineAcl] = acl_commit.req_valid;
  assign req_table[EngineDispatcher] = dispatcher_commit.req_table;
  assign req_table[EngineRoute] = route_commit.req_table;
  assign req_table[EngineEcmp] = ecmp_commit.req_table;
  assign req_table[EngineAcl] = acl_commit.req_table;
  assign req_unlinks[EngineDispatcher] = dispatcher_commit.req_unlinks;
  assign req_unlinks[EngineRoute] = route_commit.req_unlinks;
  assign req_unlinks[EngineEcmp] = ecmp_commit.req_unlinks;
  assign req_unlinks[EngineAcl] = acl_commit.req_unlinks;
  assign req_last[EngineDispatcher] = dispatcher_commit.req_last;
  assign req_last[EngineRoute] = route_commit.req_last;
  assign req_last[EngineEcmp] = ecmp_commit.req_last;
  assign req_last[EngineAcl] = acl_commit.req_last;
  assign req_completion[EngineDispatcher] = dispatcher_commit.req_completion;
  assign req_completion[EngineRoute] = route_commit.req_completion;
  assign req_completion[EngineEcmp] = ecmp_commit.req_completion;
  assign req_completion[EngineAcl] = acl_commit.req_completion;
  assign engine_free_valid[EngineDispatcher] = dispatcher_commit.free_valid;
  assign engine_free_valid[EngineRoute] = route_commit.free_valid;
  assign engine_free_valid[EngineEcmp] = ecmp_commit.free_valid;
  assign engine_free_valid[EngineAcl] = acl_commit.free_valid;
  assign engine_free[EngineDispatcher] = dispatcher_commit.free;
  assign engine_free[EngineRoute] = route_commit.free;
  assign engine_free[EngineEcmp] = ecmp_commit.free;
  assign engine_free[EngineAcl] = acl_commit.free;

  assign dispatcher_commit.req_ready = req_ready[EngineDispatcher];
  assign route_commit.req_ready = req_ready[EngineRoute];
  assign ecmp_commit.req_ready = req_ready[EngineEcmp];
  assign acl_commit.req_ready = req_ready[EngineAcl];
  assign dispatcher_commit.free_ready = engine_free_ready[EngineDispatcher];
  assign route_commit.free_ready = engine_free_ready[EngineRoute];
  assign ecmp_commit.free_ready = engine_free_ready[EngineEcmp];
  assign acl_commit.free_ready = engine_free_ready[EngineAcl];

  // Stage the frees of the command that has the turn
  // Each free is stamped with the epoch as it enters. Frees enter only while no token is
  // pending and a commit is granted only with the stage empty, so the epoch cannot move between
  // the stamp and the commit that owns the free.
  assign free_turn = order.valid && !grant_valid;
  assign stage_in_valid = free_turn && engine_free_valid[order.engine];
  assign stage_in = '{epoch: epoch.current, free: engine_free[order.engine]};

  apl_skid #(
      .WIDTH($bits(stage_t))
  ) u_free_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_in_valid),
      .in_ready (stage_in_ready),
      .in_data  (stage_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (stage_out)
  );

  assign free = stage_out.free;
  assign free_epoch = stage_out.epoch;

  always_comb begin
    engine_free_ready = '0;
    engine_free_ready[order.engine] = free_turn && stage_in_ready;
  end

  // Number the completion from the order, which the dispatcher took from the queue
  always_comb begin
    head_completion = req_completion[order.engine];
    head_completion.seq = order.seq;
  end

  // Grant the turn in queue order
  // A commit that writes no table and unlinks nothing completes at once, without a token.
  assign head_request = order.valid && req_valid[order.engine];
  assign head_needs_token = req_table[order.engine] != TableNone || req_unlinks[order.engine];
  assign head_last = req_last[order.engine];
  assign accept = head_request && ready_q[order.engine];

  // Decide each grant a cycle ahead, so that req_ready leaves a flop
  // The terms sampled here cannot turn false by the next cycle without an accept, a pending
  // token or a post, and each of those blocks the load. The fence request and epoch_can_advance
  // only rise while the turn waits, and the accept checks req_valid again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= '0;
      ready_q[order.engine] <= head_request && !accept && !grant_valid && !free_valid
          && !engine_free_valid[order.engine] && !post_valid && post_ready
          && (!req_unlinks[order.engine] || epoch_can_advance);
    end
  end

  assign req_ready = ready_q;

  // Hold the granted commit until the front end takes its token
  // The conditions checked at the grant stay true until the token is taken, because only this
  // token advances the epoch and only this unit posts completions.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
    end else if (accept && head_needs_token) begin
      grant_valid <= 1'b1;
    end else if (commit_token.taken) begin
      grant_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && head_needs_token) begin
      grant_table <= req_table[order.engine];
      grant_advance <= req_unlinks[order.engine];
      grant_last <= head_last;
      grant_completion <= head_completion;
    end
  end

  assign commit_token.request = grant_valid;
  assign commit_token.token = '{
          valid: grant_valid,
          table_id: grant_table,
          epoch_advance: grant_advance
      };

  // End the turn with the last commit
  assign direct_post = accept && !head_needs_token && head_last;
  assign token_post = grant_valid && commit_token.taken && grant_last;
  assign post_event = direct_post || token_post;
  assign order.ready = post_event;

  // Post the completion from a flop in the next cycle
  // The grant load waits while this post is in flight, because post_ready does not count it yet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid <= 1'b0;
    end else begin
      post_valid <= post_event;
    end
  end

  always_ff @(posedge clk) begin
    if (post_event) post_record <= grant_valid ? grant_completion : head_completion;
  end

  // Show a commit that waits for the epoch or for deferred-free room
  assign hold = order.valid && !grant_valid
      && ((head_request && req_unlinks[order.engine] && !epoch_can_advance)
          || (free_valid && !free_ready));

endmodule
