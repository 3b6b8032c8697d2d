// Anchor table test harness

module apl_anchor_table_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    localparam int unsigned Ways = AnchorWays,
    localparam int unsigned IndexWidth = width_of(AnchorBuckets),
    localparam int unsigned StashIndexWidth = width_of(AnchorStashEntries),
    localparam int unsigned BucketWordWidth = $bits(apl_anchor_bucket_word_t),
    localparam int unsigned EntryWidth = $bits(apl_anchor_entry_t),
    localparam int unsigned RouteWidth = $bits(apl_route_word_t)
) (
    input logic clk,
    input logic rst_n,

    input logic                     lookup_valid,
    input logic                     lookup_family,
    input logic [VrfFieldWidth-1:0] lookup_vrf,
    input logic [    AddrWidth-1:0] lookup_key,
    input logic                     token_valid,
    input logic [ TableIdWidth-1:0] token_table,

    output logic                      step_valid,
    output logic                      step_bad_vrf,
    output logic [  WalkKeyWidth-1:0] step_key,
    output logic                      step_best_valid,
    output logic [ResultPtrWidth-1:0] step_best_ptr,
    output logic                      step_ecc_error,
    output logic                      step_token_valid,
    output logic [  TableIdWidth-1:0] step_token_table,
    output logic                      node_valid,
    output logic [  NodePtrWidth-1:0] node_addr,
    output logic                      inline_hit,
    output logic [    RouteWidth-1:0] inline_route,
    output logic [          Ways-1:0] way_read,

    input  logic [Ways-1:0]                      way_req_valid,
    output logic [Ways-1:0]                      way_req_ready,
    input  logic [Ways-1:0][                1:0] way_req_op,
    input  logic [Ways-1:0][     IndexWidth-1:0] way_req_addr,
    input  logic [Ways-1:0][BucketWordWidth-1:0] way_req_data,
    output logic [Ways-1:0]                      way_rsp_valid,
    output logic [Ways-1:0][                1:0] way_rsp_op,
    output logic [Ways-1:0][BucketWordWidth-1:0] way_rsp_data,
    output logic [Ways-1:0][                1:0] way_rsp_ecc,
    output logic [Ways-1:0]                      way_commit_done,

    input  logic                       stash_req_valid,
    output logic                       stash_req_ready,
    input  logic [                1:0] stash_req_op,
    input  logic [StashIndexWidth-1:0] stash_req_addr,
    input  logic [     EntryWidth-1:0] stash_req_data,
    output logic                       stash_rsp_valid,
    output logic [                1:0] stash_rsp_op,
    output logic [     EntryWidth-1:0] stash_rsp_data,
    output logic                       stash_commit_done,

    input  logic                          inject_valid,
    input  logic [                   1:0] inject_flip_count,
    input  logic [                   4:0] inject_lane,
    input  logic [      TableIdWidth-1:0] inject_table,
    input  logic [    TableAddrWidth-1:0] inject_addr,
    output logic                          inject_done,
    output logic                          inject_skipped,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                          init_done,

    output logic [Ways-1:0]                     error_valid,
    output logic [Ways-1:0]                     error_double,
    output logic [Ways-1:0][TableAddrWidth-1:0] error_addr
);

  apl_entry_if entry ();
  apl_inject_if inject ();

  apl_maint_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_maint[Ways] ();

  apl_maint_if #(
      .ADDR_W(StashIndexWidth),
      .DATA_W(EntryWidth)
  ) stash_maint ();

  apl_walk_context_t step;
  apl_bank_error_t [Ways-1:0] error;
  // verilator lint_off UNUSEDSIGNAL
  logic inject_owned;
  // verilator lint_on UNUSEDSIGNAL

  // Fill the intake register as the front end does
  always_comb begin
    entry.lookup = '0;
    entry.lookup.valid = lookup_valid;
    entry.lookup.vrf = VrfWidth'(lookup_vrf);
    entry.lookup.bad_vrf = 32'(lookup_vrf) >= VrfCount;
    entry.lookup.family = apl_family_e'(lookup_family);
    entry.lookup.key = lookup_key;
    entry.token = '{
        valid: token_valid,
        table_id: apl_table_t'(token_table),
        epoch_advance: 1'b0
    };
  end

  apl_anchor_table u_anchor_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry         (entry),
      .context_out   (step),
      .node_valid_out(node_valid),
      .node_addr_out (node_addr),
      .node_reserve  (),
      .inline_hit    (inline_hit),
      .inline_route  (inline_route),
      .way_maint     (way_maint),
      .stash_maint   (stash_maint),
      .inject        (inject),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

  // Flatten the first step
  assign step_valid = step.valid;
  assign step_bad_vrf = step.bad_vrf;
  assign step_key = step.key;
  assign step_best_valid = step.best_valid;
  assign step_best_ptr = step.best_base + ResultPtrWidth'(step.best_offset);
  assign step_ecc_error = step.ecc_error;
  assign step_token_valid = step.token.valid;
  assign step_token_table = step.token.table_id;

  // Flatten the maintenance ports
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign way_read[way] = u_anchor_table.way_slot[way].read;
    assign way_maint[way].req_valid = way_req_valid[way];
    assign way_req_ready[way] = way_maint[way].req_ready;
    assign way_maint[way].req_op = apl_maint_op_e'(way_req_op[way]);
    assign way_maint[way].req_addr = way_req_addr[way];
    assign way_maint[way].req_data = way_req_data[way];
    assign way_maint[way].req_tag = '0;
    assign way_rsp_valid[way] = way_maint[way].rsp_valid;
    assign way_rsp_op[way] = way_maint[way].rsp_op;
    assign way_rsp_data[way] = way_maint[way].rsp_data;
    assign way_rsp_ecc[way] = way_maint[way].rsp_ecc;
    assign way_commit_done[way] = way_maint[way].commit_done;

    assign error_valid[way] = error[way].valid;
    assign error_double[way] = error[way].double_error;
    assign error_addr[way] = error[way].addr;
  end

  assign stash_maint.req_valid = stash_req_valid;
  assign stash_req_ready = stash_maint.req_ready;
  assign stash_maint.req_op = apl_maint_op_e'(stash_req_op);
  assign stash_maint.req_addr = stash_req_addr;
  assign stash_maint.req_data = stash_req_data;
  assign stash_maint.req_tag = '0;
  assign stash_rsp_valid = stash_maint.rsp_valid;
  assign stash_rsp_op = stash_maint.rsp_op;
  assign stash_rsp_data = stash_maint.rsp_data;
  assign stash_commit_done = stash_maint.commit_done;

  // Flatten the injection port
  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane = inject_lane;
  assign inject.table_id = apl_table_t'(inject_table);
  assign inject.allocator = 1'b0;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

endmodule
