// Result stage

module apl_result_stage
  import apl_pkg::*;
  import apl_result_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk result and side results
          apl_route_if.sink                        route,
          apl_side_if.merge                        side,
    input apl_action_e                             miss_action,
    input logic             [NextHopDataWidth-1:0] miss_data,

    // Epoch retirement and output credits
    apl_epoch_if.retire_source epoch,
    apl_credit_if.source       credit,

    // Table maintenance
           apl_maint_if.bank                             result_maint,
           apl_maint_if.bank                             group_maint,
           apl_maint_if.bank                             bucket_maint,
           apl_maint_if.bank                             next_hop_maint,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         result_init_done,
    output logic                                         group_init_done,
    output logic                                         bucket_init_done,
    output logic                                         next_hop_init_done,
    output apl_bank_error_t                              result_error,
    output apl_bank_error_t                              group_error,
    output apl_bank_error_t                              bucket_error,
    output apl_bank_error_t                              next_hop_error,

    // Result stream
    output logic                   m_axis_res_tvalid,
    input  logic                   m_axis_res_tready,
    output logic [ResultWidth-1:0] m_axis_res_tdata
);

  localparam int unsigned FifoCountWidth = $clog2(OutputFifoDepth + 1);

  // Injection ports of the banks
  localparam int unsigned InjectResult = 0;
  localparam int unsigned InjectGroup = 1;
  localparam int unsigned InjectBucket = 2;
  localparam int unsigned InjectNextHop = 3;
  localparam int unsigned InjectTargets = 4;

  // Buffer each bank's maintenance requests, because the late engine input, the bank's request
  // decode and the wire to a macro across the unit do not fit one cycle. The lookup slots still
  // run from the unit inputs to the RAM pins, and they are decided too late to reserve.
  localparam bit MaintRegister = 1'b1;

  apl_lookup_if #(
      .ADDR_W(ResultPtrWidth),
      .DATA_W(RouteWordWidth)
  ) result_slot ();

  apl_lookup_if #(
      .ADDR_W(GroupWidth),
      .DATA_W(GroupWordWidth)
  ) group_slot ();

  apl_lookup_if #(
      .ADDR_W(PoolPtrWidth),
      .DATA_W(BucketWordWidth)
  ) bucket_slot ();

  apl_lookup_if #(
      .ADDR_W(NextHopAddrWidth),
      .DATA_W(NextHopWordWidth)
  ) next_hop_slot ();

  assign result_slot.reserve   = 1'b0;
  assign group_slot.reserve    = 1'b0;
  assign bucket_slot.reserve   = 1'b0;
  assign next_hop_slot.reserve = 1'b0;

  apl_route_state_t                      route_state;
  apl_hop_state_t                        hop_state;
  apl_merge_state_t                      merge_state;
  logic                                  result_valid;
  apl_result_t                           result;

  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the FIFO's ready and count, because credits keep it from filling.
  logic                                  fifo_in_ready;
  logic             [FifoCountWidth-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  fifo_out_valid;

  apl_inject_if bank_inject[InjectTargets] ();

  // Read the route word
  apl_route_read u_route_read (
      .clk  (clk),
      .rst_n(rst_n),
      .route(route),
      .host (side.host),
      .slot (result_slot),
      .state(route_state)
  );

  // Read the ECMP group and bucket
  apl_ecmp_read u_ecmp_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .route      (route_state),
      .group_slot (group_slot),
      .bucket_slot(bucket_slot),
      .hop        (hop_state)
  );

  // Read the next hop
  apl_next_hop_read u_next_hop_read (
      .clk  (clk),
      .rst_n(rst_n),
      .hop  (hop_state),
      .acl  (side.acl),
      .slot (next_hop_slot),
      .epoch(epoch),
      .state(merge_state)
  );

  // Merge into one result
  apl_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (merge_state),
      .miss_action (miss_action),
      .miss_data   (miss_data),
      .result_valid(result_valid),
      .result      (result)
  );

  // Fan injection out to the tables
  apl_inject_fanout #(
      .TARGETS(InjectTargets)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(bank_inject)
  );

  // Tables
  apl_table_bank #(
      .TABLE_ID      (TableResult),
      .DEPTH         (ResultDepth),
      .DATA_W        (RouteWordWidth),
      .MAINT_REGISTER(MaintRegister)
  ) u_result_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (result_slot),
      .maint         (result_maint),
      .inject        (bank_inject[InjectResult]),
      .scrub_interval(scrub_interval),
      .init_done     (result_init_done),
      .error         (result_error)
  );

  apl_table_bank #(
      .TABLE_ID      (TableGroup),
      .DEPTH         (EcmpGroups),
      .DATA_W        (GroupWordWidth),
      .MAINT_REGISTER(MaintRegister)
  ) u_group_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (group_slot),
      .maint         (group_maint),
      .inject        (bank_inject[InjectGroup]),
      .scrub_interval(scrub_interval),
      .init_done     (group_init_done),
      .error         (group_error)
  );

  apl_table_bank #(
      .TABLE_ID      (TableBucket),
      .DEPTH         (PoolWords),
      .DATA_W        (BucketWordWidth),
      .MAINT_REGISTER(MaintRegister)
  ) u_bucket_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (bucket_slot),
      .maint         (bucket_maint),
      .inject        (bank_inject[InjectBucket]),
      .scrub_interval(scrub_interval),
      .init_done     (bucket_init_done),
      .error         (bucket_error)
  );

  apl_table_bank #(
      .TABLE_ID      (TableNextHop),
      .DEPTH         (NextHopDepth),
      .DATA_W        (NextHopWordWidth),
      .MAINT_REGISTER(MaintRegister)
  ) u_next_hop_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (next_hop_slot),
      .maint         (next_hop_maint),
      .inject        (bank_inject[InjectNextHop]),
      .scrub_interval(scrub_interval),
      .init_done     (next_hop_init_done),
      .error         (next_hop_error)
  );

  // Queue results for the stream
  apl_fifo #(
      .WIDTH(ResultWidth),
      .DEPTH(OutputFifoDepth)
  ) u_output_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid),
      .in_ready (fifo_in_ready),
      .in_data  (result),
      .out_valid(fifo_out_valid),
      .out_ready(m_axis_res_tready),
      .out_data (m_axis_res_tdata),
      .count    (fifo_count)
  );

  // Close the output with the reset itself
  // The FIFO still holds its old state in the first reset cycle, so rst_n gates tvalid to avoid a
  // transfer at the edge that resets the block.
  assign m_axis_res_tvalid = fifo_out_valid && rst_n;

  // Return the credit in the cycle its result leaves
  // This is the one path from m_axis_res_tready to s_axis_req_tready. It lets the front end take a
  // request in the first cycle the output is ready again after backpressure. rst_n is left out,
  // because the intake's credit count and request tready are held in reset themselves, and it
  // would add the reset's input delay to a path that already crosses two units.
  assign credit.release_credit = fifo_out_valid && m_axis_res_tready;

endmodule
