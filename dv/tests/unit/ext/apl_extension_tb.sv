// Extension test harness

module apl_extension_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    localparam int unsigned IndexWidth = width_of(AnchorBuckets),
    localparam int unsigned StashIndexWidth = width_of(AnchorStashEntries),
    localparam int unsigned BucketWordWidth = $bits(apl_anchor_bucket_word_t),
    localparam int unsigned EntryWidth = $bits(apl_anchor_entry_t),
    localparam int unsigned ExtAddrWidth = width_of(ExtDepth),
    localparam int unsigned ExtBanks = AnchorWays + ExtStages,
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

    output logic                      ext_inline_hit,
    output logic [    RouteWidth-1:0] ext_route,
    output logic                      ext_trie_hit,
    output logic [ResultPtrWidth-1:0] ext_result_ptr,
    output logic                      ext_ecc_error,

    // Writes only, to load the tables
    input  logic [     AnchorWays-1:0]                      way_req_valid,
    output logic [     AnchorWays-1:0]                      way_req_ready,
    input  logic [     AnchorWays-1:0][     IndexWidth-1:0] way_req_addr,
    input  logic [     AnchorWays-1:0][BucketWordWidth-1:0] way_req_data,
    input  logic                                            stash_req_valid,
    output logic                                            stash_req_ready,
    input  logic [StashIndexWidth-1:0]                      stash_req_addr,
    input  logic [     EntryWidth-1:0]                      stash_req_data,
    input  logic [      ExtStages-1:0]                      ext_req_valid,
    output logic [      ExtStages-1:0]                      ext_req_ready,
    input  logic [      ExtStages-1:0][   ExtAddrWidth-1:0] ext_req_addr,
    input  logic [      ExtStages-1:0][  NodeWordWidth-1:0] ext_req_data,

    input  logic                          inject_valid,
    input  logic [                   1:0] inject_flip_count,
    input  logic [      TableIdWidth-1:0] inject_table,
    input  logic [    TableAddrWidth-1:0] inject_addr,
    output logic                          inject_done,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                          init_done,
    output logic [          ExtBanks-1:0] error_double
);

  apl_entry_if entry ();
  apl_route_if route ();
  apl_inject_if inject ();

  apl_maint_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_maint[AnchorWays] ();

  apl_maint_if #(
      .ADDR_W(StashIndexWidth),
      .DATA_W(EntryWidth)
  ) stash_maint ();

  apl_maint_if #(
      .ADDR_W(ExtAddrWidth),
      .DATA_W(NodeWordWidth)
  ) ext_maint[ExtFirstStage:ExtLastStage] ();

  apl_bank_error_t [ExtBanks-1:0] error;
  // verilator lint_off UNUSEDSIGNAL
  logic inject_owned;
  logic inject_skipped;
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

  apl_extension u_extension (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry             (entry),
      .route             (route),
      .anchor_way_maint  (way_maint),
      .anchor_stash_maint(stash_maint),
      .ext_maint         (ext_maint),
      .inject            (inject),
      .scrub_interval    (scrub_interval),
      .init_done         (init_done),
      .error             (error)
  );

  // Flatten the hand-off
  assign ext_inline_hit = route.ext.inline_hit;
  assign ext_route = route.ext.route;
  assign ext_trie_hit = route.ext.trie_hit;
  assign ext_result_ptr = route.ext.result_base + ResultPtrWidth'(route.ext.result_offset);
  assign ext_ecc_error = route.ext.ecc_error;

  // Drive writes into the maintenance ports
  for (genvar way = 0; way < AnchorWays; way++) begin : gen_way
    assign way_maint[way].req_valid = way_req_valid[way];
    assign way_req_ready[way] = way_maint[way].req_ready;
    assign way_maint[way].req_op = MaintWrite;
    assign way_maint[way].req_addr = way_req_addr[way];
    assign way_maint[way].req_data = way_req_data[way];
    assign way_maint[way].req_tag = '0;
  end

  assign stash_maint.req_valid = stash_req_valid;
  assign stash_req_ready = stash_maint.req_ready;
  assign stash_maint.req_op = MaintWrite;
  assign stash_maint.req_addr = stash_req_addr;
  assign stash_maint.req_data = stash_req_data;
  assign stash_maint.req_tag = '0;

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_stage
    localparam int unsigned Index = stage - ExtFirstStage;

    assign ext_maint[stage].req_valid = ext_req_valid[Index];
    assign ext_req_ready[Index] = ext_maint[stage].req_ready;
    assign ext_maint[stage].req_op = MaintWrite;
    assign ext_maint[stage].req_addr = ext_req_addr[Index];
    assign ext_maint[stage].req_data = ext_req_data[Index];
    assign ext_maint[stage].req_tag = '0;
  end

  // Flatten the injection port and the error events
  assign inject.valid = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane = '0;
  assign inject.table_id = apl_table_t'(inject_table);
  assign inject.allocator = 1'b0;
  assign inject.addr = inject_addr;
  assign inject_owned = inject.owned;
  assign inject_done = inject.done;
  assign inject_skipped = inject.skipped;

  for (genvar bank = 0; bank < ExtBanks; bank++) begin : gen_error
    assign error_double[bank] = error[bank].valid && error[bank].double_error;
  end

endmodule
