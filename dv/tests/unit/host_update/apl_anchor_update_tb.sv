// Anchor update test harness

module apl_anchor_update_tb
  import apl_pkg::*;
  import apl_route_pkg::*;
#(
    localparam int unsigned Ways = 2,
    localparam int unsigned IndexWidth = width_of(AnchorBuckets),
    localparam int unsigned StashIndexWidth = width_of(AnchorStashEntries),
    localparam int unsigned BucketWordWidth = $bits(apl_anchor_bucket_word_t),
    localparam int unsigned EntryWidth = $bits(apl_anchor_entry_t)
) (
    input logic clk,
    input logic rst_n,

    input  logic                               start,
    input  logic [                        2:0] command_op,
    input  logic [               VrfWidth-1:0] command_vrf,
    input  logic [              AddrWidth-1:0] command_addr,
    input  logic [$bits(apl_route_word_t)-1:0] command_route,
    input  logic [           TableIdWidth-1:0] command_table,
    input  logic [         LaneIndexWidth-1:0] command_lane,
    input  logic [         HostIndexWidth-1:0] command_index,
    input  logic [               LaneBits-1:0] command_data,
    input  logic                               command_zero_lanes,
    output logic                               done,

    output logic                finish_valid,
    input  logic                finish_ready,
    output logic [         5:0] finish_table,
    output logic [         3:0] finish_status,
    output logic [         1:0] finish_ecc,
    output logic [LaneBits-1:0] finish_data,

    output logic                  held,
    output logic [           3:0] held_status,
    output logic                  found,
    output logic [EntryWidth-1:0] found_entry,
    input  logic                  action_valid,
    input  logic [           1:0] action,
    input  logic [EntryWidth-1:0] action_entry,
    output logic                  staged_valid,
    output logic [           5:0] staged_table,

    output logic [Ways-1:0]                           way_req_valid,
    input  logic [Ways-1:0]                           way_req_ready,
    output logic [Ways-1:0][                1:0]      way_req_op,
    output logic [Ways-1:0][     IndexWidth-1:0]      way_req_addr,
    output logic [Ways-1:0][BucketWordWidth-1:0]      way_req_data,
    output logic [Ways-1:0][  MaintTagWidth-1:0]      way_req_tag,
    input  logic [Ways-1:0]                           way_rsp_valid,
    input  logic [Ways-1:0][                1:0]      way_rsp_op,
    input  logic [Ways-1:0][  MaintTagWidth-1:0]      way_rsp_tag,
    input  logic [Ways-1:0][BucketWordWidth-1:0]      way_rsp_data,
    input  logic [Ways-1:0][                1:0]      way_rsp_ecc,
    input  logic [Ways-1:0][     MaintLanes-1:0][1:0] way_rsp_lane_ecc,
    input  logic [Ways-1:0]                           way_staged,
    input  logic [Ways-1:0]                           way_commit_done,

    output logic                       stash_req_valid,
    input  logic                       stash_req_ready,
    output logic [                1:0] stash_req_op,
    output logic [StashIndexWidth-1:0] stash_req_addr,
    output logic [     EntryWidth-1:0] stash_req_data,
    output logic [  MaintTagWidth-1:0] stash_req_tag,
    input  logic                       stash_rsp_valid,
    input  logic [                1:0] stash_rsp_op,
    input  logic [  MaintTagWidth-1:0] stash_rsp_tag,
    input  logic [     EntryWidth-1:0] stash_rsp_data,
    input  logic                       stash_staged,
    input  logic                       stash_commit_done
);

  apl_host_command_t command;

  apl_maint_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_maint[Ways] ();

  apl_maint_if #(
      .ADDR_W(StashIndexWidth),
      .DATA_W(EntryWidth)
  ) stash_maint ();

  always_comb begin
    command            = '0;
    command.op         = apl_route_op_e'(command_op);
    command.vrf        = command_vrf;
    command.addr       = command_addr;
    command.route      = apl_route_word_t'(command_route);
    command.table_id   = command_table;
    command.lane       = command_lane;
    command.index      = command_index;
    command.data       = command_data;
    command.zero_lanes = command_zero_lanes;
  end

  apl_host_update #(
      .ENTRY_W    (EntryWidth),
      .KEY_LSB    (AnchorPayloadWidth),
      .ADDR_W     (AnchorKeyWidth),
      .BUCKETS    (AnchorBuckets),
      .TABLE_WAY0 (TableAnchorWay0),
      .TABLE_WAY1 (TableAnchorWay1),
      .TABLE_STASH(TableAnchorStash),
      .HOLD       (1'b1),
      .CLEAR_VALID(1'b1)
  ) u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .command      (command),
      .done         (done),
      .finish_valid (finish_valid),
      .finish_ready (finish_ready),
      .finish_table (finish_table),
      .finish_status(finish_status),
      .finish_ecc   (finish_ecc),
      .finish_data  (finish_data),
      .held         (held),
      .held_status  (held_status),
      .found        (found),
      .found_entry  (found_entry),
      .action_valid (action_valid),
      .action       (apl_host_action_e'(action)),
      .action_entry (action_entry),
      .staged_valid (staged_valid),
      .staged_table (staged_table),
      .way_maint    (way_maint),
      .stash_maint  (stash_maint)
  );

  // Flatten the way ports
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    assign way_req_valid[way] = way_maint[way].req_valid;
    assign way_req_op[way] = way_maint[way].req_op;
    assign way_req_addr[way] = way_maint[way].req_addr;
    assign way_req_data[way] = way_maint[way].req_data;
    assign way_req_tag[way] = way_maint[way].req_tag;
    assign way_maint[way].req_ready = way_req_ready[way];
    assign way_maint[way].rsp_valid = way_rsp_valid[way];
    assign way_maint[way].rsp_op = apl_maint_op_e'(way_rsp_op[way]);
    assign way_maint[way].rsp_tag = way_rsp_tag[way];
    assign way_maint[way].rsp_data = way_rsp_data[way];
    assign way_maint[way].rsp_ecc = apl_ecc_e'(way_rsp_ecc[way]);
    for (genvar lane = 0; lane < MaintLanes; lane++) begin : gen_lane
      assign way_maint[way].rsp_lane_ecc[lane] = apl_ecc_e'(way_rsp_lane_ecc[way][lane]);
    end
    assign way_maint[way].staged = way_staged[way];
    assign way_maint[way].commit_done = way_commit_done[way];
  end

  // Flatten the stash port
  assign stash_req_valid = stash_maint.req_valid;
  assign stash_req_op = stash_maint.req_op;
  assign stash_req_addr = stash_maint.req_addr;
  assign stash_req_data = stash_maint.req_data;
  assign stash_req_tag = stash_maint.req_tag;
  assign stash_maint.req_ready = stash_req_ready;
  assign stash_maint.rsp_valid = stash_rsp_valid;
  assign stash_maint.rsp_op = apl_maint_op_e'(stash_rsp_op);
  assign stash_maint.rsp_tag = stash_rsp_tag;
  assign stash_maint.rsp_data = stash_rsp_data;
  assign stash_maint.rsp_ecc = EccClean;
  assign stash_maint.rsp_lane_ecc = {MaintLanes{EccClean}};
  assign stash_maint.staged = stash_staged;
  assign stash_maint.commit_done = stash_commit_done;

endmodule
