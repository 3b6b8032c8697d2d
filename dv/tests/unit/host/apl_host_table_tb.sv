// Host table test harness

module apl_host_table_tb
  import apl_pkg::*;
#(
    localparam int unsigned Ways = 2,
    localparam int unsigned IndexWidth = width_of(HostBuckets),
    localparam int unsigned StashIndexWidth = width_of(HostStashEntries),
    localparam int unsigned BucketWordWidth = $bits(apl_host_bucket_word_t),
    localparam int unsigned EntryWidth = $bits(apl_host_entry_t),
    localparam int unsigned RouteWidth = $bits(apl_route_word_t)
) (
    input logic clk,
    input logic rst_n,

    input logic                     key_valid,
    input logic                     key_family,
    input logic [VrfFieldWidth-1:0] key_vrf,
    input logic [    AddrWidth-1:0] key_dst_addr,
    input logic                     token_valid,
    input logic [ TableIdWidth-1:0] token_table,

    output logic                  host_hit,
    output logic [RouteWidth-1:0] host_route,
    output logic                  host_ecc_error,

    input  logic [Ways-1:0]                      way_req_valid,
    output logic [Ways-1:0]                      way_req_ready,
    input  logic [Ways-1:0][                1:0] way_req_op,
    input  logic [Ways-1:0][     IndexWidth-1:0] way_req_addr,
    input  logic [Ways-1:0][BucketWordWidth-1:0] way_req_data,
    input  logic [Ways-1:0][  MaintTagWidth-1:0] way_req_tag,
    output logic [Ways-1:0]                      way_rsp_valid,
    output logic [Ways-1:0][                1:0] way_rsp_op,
    output logic [Ways-1:0][  MaintTagWidth-1:0] way_rsp_tag,
    output logic [Ways-1:0][BucketWordWidth-1:0] way_rsp_data,
    output logic [Ways-1:0][                1:0] way_rsp_ecc,
    output logic [Ways-1:0]                      way_staged,
    output logic [Ways-1:0]                      way_commit_done,

    input  logic                       stash_req_valid,
    output logic                       stash_req_ready,
    input  logic [                1:0] stash_req_op,
    input  logic [StashIndexWidth-1:0] stash_req_addr,
    input  logic [     EntryWidth-1:0] stash_req_data,
    input  logic [  MaintTagWidth-1:0] stash_req_tag,
    output logic                       stash_rsp_valid,
    output logic [                1:0] stash_rsp_op,
    output logic [  MaintTagWidth-1:0] stash_rsp_tag,
    output logic [     EntryWidth-1:0] stash_rsp_data,
    output logic [                1:0] stash_rsp_ecc,
    output logic                       stash_staged,
    output logic                       stash_commit_done,

    input  logic                          inject_valid,
    input  logic [                   1:0] inject_flip_count,
    input  logic [                   4:0] inject_lane,
    input  logic [      TableIdWidth-1:0] inject_table,
    input  logic [    TableAddrWidth-1:0] inject_addr,
    output logic                          inject_owned,
    output logic                          inject_done,
    output logic                          inject_skipped,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                          init_done,

    output logic [Ways-1:0]                     error_valid,
    output logic [Ways-1:0]                     error_double,
    output logic [Ways-1:0][               1:0] error_source,
    output logic [Ways-1:0][TableAddrWidth-1:0] error_addr
);

  apl_side_if side ();
  apl_inject_if inject ();

  apl_maint_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_maint[Ways] ();

  apl_maint_if #(
      .ADDR_W(StashIndexWidth),
      .DATA_W(EntryWidth)
  ) stash_maint ();

  apl_acl_key_t key;
  apl_token_t token;
  apl_bank_error_t [Ways-1:0] error;

  // Build the key and token
  always_comb begin
    key = '0;
    key.family = apl_family_e'(key_family);
    key.vrf = key_vrf;
    key.dst_addr = key_dst_addr;
    token = '{valid: token_valid, table_id: apl_table_t'(token_table), epoch_advance: 1'b0};
  end

  apl_host_table u_host_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_valid     (key_valid),
      .key           (key),
      .token         (token),
      .side          (side),
      .way_maint     (way_maint),
      .stash_maint   (stash_maint),
      .inject        (inject),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

  // Flatten the result
  assign host_hit = side.host.hit;
  assign host_route = side.host.route;
  assign host_ecc_error = side.host.ecc_error;

  // Flatten the maintenance ports
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign way_maint[way].req_valid = way_req_valid[way];
    assign way_req_ready[way] = way_maint[way].req_ready;
    assign way_maint[way].req_op = apl_maint_op_e'(way_req_op[way]);
    assign way_maint[way].req_addr = way_req_addr[way];
    assign way_maint[way].req_data = way_req_data[way];
    assign way_maint[way].req_tag = way_req_tag[way];
    assign way_rsp_valid[way] = way_maint[way].rsp_valid;
    assign way_rsp_op[way] = way_maint[way].rsp_op;
    assign way_rsp_tag[way] = way_maint[way].rsp_tag;
    assign way_rsp_data[way] = way_maint[way].rsp_data;
    assign way_rsp_ecc[way] = way_maint[way].rsp_ecc;
    assign way_staged[way] = way_maint[way].staged;
    assign way_commit_done[way] = way_maint[way].commit_done;

    assign error_valid[way] = error[way].valid;
    assign error_double[way] = error[way].double_error;
    assign error_source[way] = error[way].source;
    assign error_addr[way] = error[way].addr;
  end

  assign stash_maint.req_valid = stash_req_valid;
  assign stash_req_ready = stash_maint.req_ready;
  assign stash_maint.req_op = apl_maint_op_e'(stash_req_op);
  assign stash_maint.req_addr = stash_req_addr;
  assign stash_maint.req_data = stash_req_data;
  assign stash_maint.req_tag = stash_req_tag;
  assign stash_rsp_valid = stash_maint.rsp_valid;
  assign stash_rsp_op = stash_maint.rsp_op;
  assign stash_rsp_tag = stash_maint.rsp_tag;
  assign stash_rsp_data = stash_maint.rsp_data;
  assign stash_rsp_ecc = stash_maint.rsp_ecc;
  assign stash_staged = stash_maint.staged;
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
