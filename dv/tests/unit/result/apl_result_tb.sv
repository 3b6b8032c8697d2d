// Result stage testbench wrapper

module apl_result_tb
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     walk_valid,
    input  logic            [        EpochWidth-1:0] walk_epoch,
    input  logic            [          TagWidth-1:0] walk_tag,
    input  logic                                     walk_bad_vrf,
    input  logic            [     FlowHashWidth-1:0] walk_flow_hash,
    input  logic                                     walk_route_hit,
    input  logic            [    ResultPtrWidth-1:0] walk_result_ptr,
    input  logic                                     walk_ecc_error,
    input  logic                                     token_valid,
    input  apl_table_t                               token_table_id,
    input  logic                                     token_epoch_advance,
    input  logic                                     host_hit,
    input  logic                                     host_route_kind,
    input  logic            [      NextHopWidth-1:0] host_route_index,
    input  logic                                     host_ecc_error,
    input  logic                                     ext_inline_hit,
    input  logic                                     ext_route_kind,
    input  logic            [      NextHopWidth-1:0] ext_route_index,
    input  logic                                     ext_trie_hit,
    input  logic            [    ResultPtrWidth-1:0] ext_result_base,
    input  logic            [ ResultOffsetWidth-1:0] ext_result_offset,
    input  logic                                     ext_ecc_error,
    input  logic                                     acl_hit,
    input  logic            [       RuleIdWidth-1:0] acl_rule_id,
    input  logic            [                   1:0] acl_action,
    input  logic            [      NextHopWidth-1:0] acl_redirect,
    input  logic                                     acl_policer_valid,
    input  logic            [      PolicerWidth-1:0] acl_policer,
    input  logic                                     acl_counter_valid,
    input  logic            [      CounterWidth-1:0] acl_counter,
    input  logic                                     acl_ecc_error,
    input  logic            [                   1:0] miss_action,
    input  logic            [  NextHopDataWidth-1:0] miss_data,
    input  logic            [ScrubIntervalWidth-1:0] scrub_interval,
    input  logic                                     result_req_valid,
    output logic                                     result_req_ready,
    input  logic            [                   1:0] result_req_op,
    input  logic            [    ResultPtrWidth-1:0] result_req_addr,
    input  logic            [    RouteWordWidth-1:0] result_req_data,
    input  logic            [     MaintTagWidth-1:0] result_req_tag,
    output logic                                     result_rsp_valid,
    output logic            [                   1:0] result_rsp_op,
    output logic            [     MaintTagWidth-1:0] result_rsp_tag,
    output logic            [    RouteWordWidth-1:0] result_rsp_data,
    output logic            [                   1:0] result_rsp_ecc,
    output logic                                     result_staged,
    output logic                                     result_commit_done,
    output logic                                     result_init_done,
    output apl_bank_error_t                          result_error,
    input  logic                                     group_req_valid,
    output logic                                     group_req_ready,
    input  logic            [                   1:0] group_req_op,
    input  logic            [        GroupWidth-1:0] group_req_addr,
    input  logic            [    GroupWordWidth-1:0] group_req_data,
    input  logic            [     MaintTagWidth-1:0] group_req_tag,
    output logic                                     group_rsp_valid,
    output logic            [                   1:0] group_rsp_op,
    output logic            [     MaintTagWidth-1:0] group_rsp_tag,
    output logic            [    GroupWordWidth-1:0] group_rsp_data,
    output logic            [                   1:0] group_rsp_ecc,
    output logic                                     group_staged,
    output logic                                     group_commit_done,
    output logic                                     group_init_done,
    output apl_bank_error_t                          group_error,
    input  logic                                     bucket_req_valid,
    output logic                                     bucket_req_ready,
    input  logic            [                   1:0] bucket_req_op,
    input  logic            [      PoolPtrWidth-1:0] bucket_req_addr,
    input  logic            [   BucketWordWidth-1:0] bucket_req_data,
    input  logic            [     MaintTagWidth-1:0] bucket_req_tag,
    output logic                                     bucket_rsp_valid,
    output logic            [                   1:0] bucket_rsp_op,
    output logic            [     MaintTagWidth-1:0] bucket_rsp_tag,
    output logic            [   BucketWordWidth-1:0] bucket_rsp_data,
    output logic            [                   1:0] bucket_rsp_ecc,
    output logic                                     bucket_staged,
    output logic                                     bucket_commit_done,
    output logic                                     bucket_init_done,
    output apl_bank_error_t                          bucket_error,
    input  logic                                     next_hop_req_valid,
    output logic                                     next_hop_req_ready,
    input  logic            [                   1:0] next_hop_req_op,
    input  logic            [  NextHopAddrWidth-1:0] next_hop_req_addr,
    input  logic            [  NextHopWordWidth-1:0] next_hop_req_data,
    input  logic            [     MaintTagWidth-1:0] next_hop_req_tag,
    output logic                                     next_hop_rsp_valid,
    output logic            [                   1:0] next_hop_rsp_op,
    output logic            [     MaintTagWidth-1:0] next_hop_rsp_tag,
    output logic            [  NextHopWordWidth-1:0] next_hop_rsp_data,
    output logic            [                   1:0] next_hop_rsp_ecc,
    output logic                                     next_hop_staged,
    output logic                                     next_hop_commit_done,
    output logic                                     next_hop_init_done,
    output apl_bank_error_t                          next_hop_error,
    output logic                                     retire,
    output logic            [        EpochWidth-1:0] retire_epoch,
    output logic                                     release_credit,
    output logic                                     m_axis_res_tvalid,
    input  logic                                     m_axis_res_tready,
    output logic            [       ResultWidth-1:0] m_axis_res_tdata
);

  logic reset_held;

  // Hold the stage in reset until the test releases it. The simulator starts from random values
  // and can see a clock edge before the test writes its first input.
  initial reset_held = 1'b1;

  apl_route_if route ();
  apl_side_if side ();
  apl_epoch_if epoch ();
  apl_credit_if credit ();

  apl_maint_if #(
      .ADDR_W(ResultPtrWidth),
      .DATA_W(RouteWordWidth)
  ) result_maint ();

  apl_maint_if #(
      .ADDR_W(GroupWidth),
      .DATA_W(GroupWordWidth)
  ) group_maint ();

  apl_maint_if #(
      .ADDR_W(PoolPtrWidth),
      .DATA_W(BucketWordWidth)
  ) bucket_maint ();

  apl_maint_if #(
      .ADDR_W(NextHopAddrWidth),
      .DATA_W(NextHopWordWidth)
  ) next_hop_maint ();

  apl_inject_if inject ();

  // Assemble the walk, extension and side results
  assign route.walk = '{
          valid: walk_valid,
          epoch: walk_epoch,
          tag: walk_tag,
          bad_vrf: walk_bad_vrf,
          flow_hash: walk_flow_hash,
          route_hit: walk_route_hit,
          result_ptr: walk_result_ptr,
          ecc_error: walk_ecc_error
      };
  assign route.token = '{
          valid: token_valid,
          table_id: token_table_id,
          epoch_advance: token_epoch_advance
      };
  assign route.ext = '{
          inline_hit: ext_inline_hit,
          route: '{kind: apl_route_kind_e'(ext_route_kind), index: ext_route_index},
          trie_hit: ext_trie_hit,
          result_base: ext_result_base,
          result_offset: ext_result_offset,
          ecc_error: ext_ecc_error
      };
  assign side.host = '{
          hit: host_hit,
          route: '{kind: apl_route_kind_e'(host_route_kind), index: host_route_index},
          ecc_error: host_ecc_error
      };
  assign side.acl = '{
          hit: acl_hit,
          rule_id: acl_rule_id,
          action: '{
              counter_valid: acl_counter_valid,
              counter: acl_counter,
              policer_valid: acl_policer_valid,
              policer: acl_policer,
              redirect: acl_redirect,
              action: apl_acl_action_e'(acl_action)
          },
          ecc_error: acl_ecc_error
      };

  // Connect the maintenance ports
  assign result_maint.req_valid = result_req_valid;
  assign result_maint.req_op = apl_maint_op_e'(result_req_op);
  assign result_maint.req_addr = result_req_addr;
  assign result_maint.req_data = result_req_data;
  assign result_maint.req_tag = result_req_tag;
  assign result_req_ready = result_maint.req_ready;
  assign result_rsp_valid = result_maint.rsp_valid;
  assign result_rsp_op = result_maint.rsp_op;
  assign result_rsp_tag = result_maint.rsp_tag;
  assign result_rsp_data = result_maint.rsp_data;
  assign result_rsp_ecc = result_maint.rsp_ecc;
  assign result_staged = result_maint.staged;
  assign result_commit_done = result_maint.commit_done;

  assign group_maint.req_valid = group_req_valid;
  assign group_maint.req_op = apl_maint_op_e'(group_req_op);
  assign group_maint.req_addr = group_req_addr;
  assign group_maint.req_data = group_req_data;
  assign group_maint.req_tag = group_req_tag;
  assign group_req_ready = group_maint.req_ready;
  assign group_rsp_valid = group_maint.rsp_valid;
  assign group_rsp_op = group_maint.rsp_op;
  assign group_rsp_tag = group_maint.rsp_tag;
  assign group_rsp_data = group_maint.rsp_data;
  assign group_rsp_ecc = group_maint.rsp_ecc;
  assign group_staged = group_maint.staged;
  assign group_commit_done = group_maint.commit_done;

  assign bucket_maint.req_valid = bucket_req_valid;
  assign bucket_maint.req_op = apl_maint_op_e'(bucket_req_op);
  assign bucket_maint.req_addr = bucket_req_addr;
  assign bucket_maint.req_data = bucket_req_data;
  assign bucket_maint.req_tag = bucket_req_tag;
  assign bucket_req_ready = bucket_maint.req_ready;
  assign bucket_rsp_valid = bucket_maint.rsp_valid;
  assign bucket_rsp_op = bucket_maint.rsp_op;
  assign bucket_rsp_tag = bucket_maint.rsp_tag;
  assign bucket_rsp_data = bucket_maint.rsp_data;
  assign bucket_rsp_ecc = bucket_maint.rsp_ecc;
  assign bucket_staged = bucket_maint.staged;
  assign bucket_commit_done = bucket_maint.commit_done;

  assign next_hop_maint.req_valid = next_hop_req_valid;
  assign next_hop_maint.req_op = apl_maint_op_e'(next_hop_req_op);
  assign next_hop_maint.req_addr = next_hop_req_addr;
  assign next_hop_maint.req_data = next_hop_req_data;
  assign next_hop_maint.req_tag = next_hop_req_tag;
  assign next_hop_req_ready = next_hop_maint.req_ready;
  assign next_hop_rsp_valid = next_hop_maint.rsp_valid;
  assign next_hop_rsp_op = next_hop_maint.rsp_op;
  assign next_hop_rsp_tag = next_hop_maint.rsp_tag;
  assign next_hop_rsp_data = next_hop_maint.rsp_data;
  assign next_hop_rsp_ecc = next_hop_maint.rsp_ecc;
  assign next_hop_staged = next_hop_maint.staged;
  assign next_hop_commit_done = next_hop_maint.commit_done;

  // Leave error injection idle
  assign inject.valid = 1'b0;
  assign inject.flip_count = '0;
  assign inject.lane = '0;
  assign inject.table_id = TableNone;
  assign inject.allocator = 1'b0;
  assign inject.addr = '0;

  // Observe retirement and credits
  assign retire = epoch.retire;
  assign retire_epoch = epoch.retire_epoch;
  assign release_credit = credit.release_credit;

  apl_result_stage u_stage (
      .clk               (clk),
      .rst_n             (rst_n && !reset_held),
      .route             (route),
      .side              (side),
      .miss_action       (apl_action_e'(miss_action)),
      .miss_data         (miss_data),
      .epoch             (epoch),
      .credit            (credit),
      .result_maint      (result_maint),
      .group_maint       (group_maint),
      .bucket_maint      (bucket_maint),
      .next_hop_maint    (next_hop_maint),
      .inject            (inject),
      .scrub_interval    (scrub_interval),
      .result_init_done  (result_init_done),
      .group_init_done   (group_init_done),
      .bucket_init_done  (bucket_init_done),
      .next_hop_init_done(next_hop_init_done),
      .result_error      (result_error),
      .group_error       (group_error),
      .bucket_error      (bucket_error),
      .next_hop_error    (next_hop_error),
      .m_axis_res_tvalid (m_axis_res_tvalid),
      .m_axis_res_tready (m_axis_res_tready),
      .m_axis_res_tdata  (m_axis_res_tdata)
  );

endmodule
