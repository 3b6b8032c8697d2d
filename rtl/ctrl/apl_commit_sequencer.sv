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

  logic head_request;
  logic head_free;
  logic head_needs_token;
  logic head_last;
  apl_completion_t head_completion;
  logic accept;
  logic direct_post;
  logic token_post;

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

  // Pass the frees of the command that has the turn
  // The turn does not move until the token enters, and only that token advances the epoch, so
  // frees filed now carry the same epoch as frees filed with the token. Frees wait while a
  // token is pending, because they belong to the next commit and the pending token may advance
  // the epoch.
  assign head_free = order.valid && engine_free_valid[order.engine];
  assign free_valid = head_free && !grant_valid;
  assign free = engine_free[order.engine];
  assign free_epoch = epoch.current;

  always_comb begin
    engine_free_ready = '0;
    engine_free_ready[order.engine] = order.valid && !grant_valid && free_ready;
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
  assign accept = head_request && !grant_valid && !head_free && post_ready
      && (!req_unlinks[order.engine] || epoch_can_advance);

  always_comb begin
    req_ready = '0;
    req_ready[order.engine] = accept;
  end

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

  // Post the completion and end the turn with the last commit
  assign direct_post = accept && !head_needs_token && head_last;
  assign token_post = grant_valid && commit_token.taken && grant_last;
  assign post_valid = direct_post || token_post;
  assign post_record = grant_valid ? grant_completion : head_completion;
  assign order.ready = post_valid;

  // Show a commit that waits for the epoch or for deferred-free room
  assign hold = order.valid && !grant_valid
      && ((head_request && req_unlinks[order.engine] && !epoch_can_advance)
          || (head_free && !free_ready));

endmodule
