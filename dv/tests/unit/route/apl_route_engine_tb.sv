// Route engine test harness

module apl_route_engine_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
#(
    localparam int unsigned Banks = ExtensionPresent ? int'(TableExt16) + 1 : int'(TableResult) + 1,
    localparam int unsigned RouteAllocators = apl_route_pkg::RouteAllocators,
    localparam int unsigned AnchorPorts = 3,
    localparam int unsigned AnchorWordWidth = $bits(apl_anchor_bucket_word_t)
) (
    input logic clk,
    input logic rst_n,

    input  logic                       command_valid,
    output logic                       command_ready,
    input  logic [DescriptorWidth-1:0] command_descriptor,
    input  logic [       SeqWidth-1:0] command_seq,

    output logic            commit_free_valid,
    input  logic            commit_free_ready,
    output apl_free_t       commit_free,
    output logic            commit_req_valid,
    input  logic            commit_req_ready,
    output apl_table_t      commit_req_table,
    output logic            commit_req_unlinks,
    output logic            commit_req_last,
    output apl_completion_t commit_req_completion,

    output logic          [Banks-1:0]                     maint_req_valid,
    input  logic          [Banks-1:0]                     maint_req_ready,
    output apl_maint_op_e [Banks-1:0]                     maint_req_op,
    output logic          [Banks-1:0][TableAddrWidth-1:0] maint_req_addr,
    output logic          [Banks-1:0][ NodeWordWidth-1:0] maint_req_data,
    output logic          [Banks-1:0][ MaintTagWidth-1:0] maint_req_tag,
    input  logic          [Banks-1:0]                     maint_rsp_valid,
    input  apl_maint_op_e [Banks-1:0]                     maint_rsp_op,
    input  logic          [Banks-1:0][ MaintTagWidth-1:0] maint_rsp_tag,
    input  logic          [Banks-1:0][ NodeWordWidth-1:0] maint_rsp_data,
    input  apl_ecc_e      [Banks-1:0]                     maint_rsp_ecc,
    input  logic          [Banks-1:0]                     maint_staged,
    input  logic          [Banks-1:0]                     maint_commit_done,

    // Anchor ways 0 and 1, then the stash
    output logic          [AnchorPorts-1:0]                      anchor_req_valid,
    input  logic          [AnchorPorts-1:0]                      anchor_req_ready,
    output apl_maint_op_e [AnchorPorts-1:0]                      anchor_req_op,
    output logic          [AnchorPorts-1:0][ TableAddrWidth-1:0] anchor_req_addr,
    output logic          [AnchorPorts-1:0][AnchorWordWidth-1:0] anchor_req_data,
    output logic          [AnchorPorts-1:0][  MaintTagWidth-1:0] anchor_req_tag,
    input  logic          [AnchorPorts-1:0]                      anchor_rsp_valid,
    input  apl_maint_op_e [AnchorPorts-1:0]                      anchor_rsp_op,
    input  logic          [AnchorPorts-1:0][  MaintTagWidth-1:0] anchor_rsp_tag,
    input  logic          [AnchorPorts-1:0][AnchorWordWidth-1:0] anchor_rsp_data,
    input  apl_ecc_e      [AnchorPorts-1:0]                      anchor_rsp_ecc,
    input  apl_ecc_e      [AnchorPorts-1:0][     MaintLanes-1:0] anchor_rsp_lane_ecc,
    input  logic          [AnchorPorts-1:0]                      anchor_staged,
    input  logic          [AnchorPorts-1:0]                      anchor_commit_done,

    output logic       [RouteAllocators-1:0]                     alloc_valid,
    input  logic       [RouteAllocators-1:0]                     alloc_ready,
    output logic       [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_size,
    output logic       [RouteAllocators-1:0]                     alloc_reserve,
    input  logic       [RouteAllocators-1:0]                     grant_valid,
    input  apl_grant_e [RouteAllocators-1:0]                     grant_status,
    input  logic       [RouteAllocators-1:0][BlockAddrWidth-1:0] grant_addr,
    input  logic       [RouteAllocators-1:0]                     grant_reserve,
    output logic       [RouteAllocators-1:0]                     free_valid,
    input  logic       [RouteAllocators-1:0]                     free_ready,
    output logic       [RouteAllocators-1:0][BlockAddrWidth-1:0] free_addr,
    output logic       [RouteAllocators-1:0][SizeClassWidth-1:0] free_size,
    input  logic       [RouteAllocators-1:0]                     frees_pending
);

  apl_command_if #(.fields_t(apl_route_fields_t)) command ();
  apl_commit_if commit ();

  apl_maint_if #(
      .ADDR_W(RootAddrWidth),
      .DATA_W(RootWordWidth)
  ) root_maint ();

  apl_maint_if #(
      .ADDR_W(ShortAAddrWidth),
      .DATA_W(ShortWordWidth)
  ) short_a_maint ();

  apl_maint_if #(
      .ADDR_W(ShortBAddrWidth),
      .DATA_W(ShortWordWidth)
  ) short_b_maint ();

  apl_maint_if #(
      .ADDR_W(NodePtrWidth),
      .DATA_W(NodeWordWidth)
  ) node_maint[1:Stages] ();

  apl_maint_if #(
      .ADDR_W(ResultPtrWidth),
      .DATA_W($bits(apl_route_word_t))
  ) result_maint ();

  apl_maint_if #(
      .ADDR_W(width_of(HostBuckets)),
      .DATA_W($bits(apl_host_bucket_word_t))
  ) host_way_maint[2] ();

  apl_maint_if #(
      .ADDR_W(width_of(HostStashEntries)),
      .DATA_W($bits(apl_host_entry_t))
  ) host_stash_maint ();

  apl_maint_if #(
      .ADDR_W(width_of(AnchorBuckets)),
      .DATA_W(AnchorWordWidth)
  ) anchor_way_maint[2] ();

  apl_maint_if #(
      .ADDR_W(width_of(AnchorStashEntries)),
      .DATA_W($bits(apl_anchor_entry_t))
  ) anchor_stash_maint ();

  apl_maint_if #(
      .ADDR_W(width_of(ExtDepth)),
      .DATA_W(NodeWordWidth)
  ) ext_maint[ExtFirstStage:ExtLastStage] ();

  apl_alloc_if #(.ADDR_W(NodePtrWidth)) node_alloc[1:Stages] ();
  apl_alloc_if #(.ADDR_W(ResultPtrWidth)) result_alloc ();
  apl_alloc_if #(.ADDR_W(NodePtrWidth)) ext_alloc[ExtFirstStage:ExtLastStage] ();

  apl_route_engine u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .command           (command),
      .commit            (commit),
      .root_maint        (root_maint),
      .short_a_maint     (short_a_maint),
      .short_b_maint     (short_b_maint),
      .node_maint        (node_maint),
      .result_maint      (result_maint),
      .host_way_maint    (host_way_maint),
      .host_stash_maint  (host_stash_maint),
      .anchor_way_maint  (anchor_way_maint),
      .anchor_stash_maint(anchor_stash_maint),
      .ext_maint         (ext_maint),
      .node_alloc        (node_alloc),
      .result_alloc      (result_alloc),
      .ext_alloc         (ext_alloc),
      .frees_pending     (frees_pending)
  );

  // Connect the command and commit ports
  assign command.valid = command_valid;
  assign command.fields = route_fields_of(command_descriptor);
  assign command.seq = command_seq;
  assign command_ready = command.ready;

  assign commit_free_valid = commit.free_valid;
  assign commit.free_ready = commit_free_ready;
  assign commit_free = commit.free;
  assign commit_req_valid = commit.req_valid;
  assign commit.req_ready = commit_req_ready;
  assign commit_req_table = commit.req_table;
  assign commit_req_unlinks = commit.req_unlinks;
  assign commit_req_last = commit.req_last;
  assign commit_req_completion = commit.req_completion;

  // Flatten the maintenance ports by table id
  `define APL_ROUTE_TB_MAINT(port, id, addr_w, data_w) \
    assign maint_req_valid[id] = port.req_valid; \
    assign maint_req_op[id] = port.req_op; \
    assign maint_req_addr[id] = TableAddrWidth'(port.req_addr); \
    always_comb begin \
      maint_req_data[id] = '0; \
      maint_req_data[id][data_w-1:0] = port.req_data; \
    end \
    assign maint_req_tag[id] = port.req_tag; \
    assign port.req_ready = maint_req_ready[id]; \
    assign port.rsp_valid = maint_rsp_valid[id]; \
    assign port.rsp_op = maint_rsp_op[id]; \
    assign port.rsp_tag = maint_rsp_tag[id]; \
    assign port.rsp_data = maint_rsp_data[id][data_w-1:0]; \
    assign port.rsp_ecc = maint_rsp_ecc[id]; \
    assign port.staged = maint_staged[id]; \
    assign port.commit_done = maint_commit_done[id];

  `APL_ROUTE_TB_MAINT(root_maint, int'(TableRoot), RootAddrWidth, RootWordWidth)
  `APL_ROUTE_TB_MAINT(short_a_maint, int'(TableShortA), ShortAAddrWidth, ShortWordWidth)
  `APL_ROUTE_TB_MAINT(short_b_maint, int'(TableShortB), ShortBAddrWidth, ShortWordWidth)
  `APL_ROUTE_TB_MAINT(result_maint, int'(TableResult), ResultPtrWidth, $bits(apl_route_word_t))

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node_maint
    `APL_ROUTE_TB_MAINT(node_maint[stage], int'(node_table(stage)), NodePtrWidth, NodeWordWidth)
  end

  // Give the table ids between the result table and the extension banks idle ports
  for (genvar id = int'(TableResult) + 1; id < Banks; id++) begin : gen_ext_maint
    if (id >= int'(TableExt2)) begin : gen_bank
      localparam int unsigned Stage = id - int'(TableExt2) + ExtFirstStage;

      `APL_ROUTE_TB_MAINT(ext_maint[Stage], id, width_of(ExtDepth), NodeWordWidth)
    end else begin : gen_gap
      assign maint_req_valid[id] = 1'b0;
      assign maint_req_op[id] = MaintRead;
      assign maint_req_addr[id] = '0;
      assign maint_req_data[id] = '0;
      assign maint_req_tag[id] = '0;
    end
  end

  // Close the extension ports of a build without them
  if (!ExtensionPresent) begin : gen_no_ext
    for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_stage
      assign ext_maint[stage].req_ready = 1'b0;
      assign ext_maint[stage].rsp_valid = 1'b0;
      assign ext_maint[stage].rsp_op = MaintRead;
      assign ext_maint[stage].rsp_tag = '0;
      assign ext_maint[stage].rsp_data = '0;
      assign ext_maint[stage].rsp_ecc = EccClean;
      assign ext_maint[stage].staged = 1'b0;
      assign ext_maint[stage].commit_done = 1'b0;
    end
  end

  `undef APL_ROUTE_TB_MAINT

  // Flatten the anchor ports, the stash word zero-extended
  `define APL_ROUTE_TB_ANCHOR(port, index, data_w) \
    assign anchor_req_valid[index] = port.req_valid; \
    assign anchor_req_op[index] = port.req_op; \
    assign anchor_req_addr[index] = TableAddrWidth'(port.req_addr); \
    assign anchor_req_data[index] = AnchorWordWidth'(port.req_data); \
    assign anchor_req_tag[index] = port.req_tag; \
    assign port.req_ready = anchor_req_ready[index]; \
    assign port.rsp_valid = anchor_rsp_valid[index]; \
    assign port.rsp_op = anchor_rsp_op[index]; \
    assign port.rsp_tag = anchor_rsp_tag[index]; \
    assign port.rsp_data = anchor_rsp_data[index][data_w-1:0]; \
    assign port.rsp_ecc = anchor_rsp_ecc[index]; \
    assign port.rsp_lane_ecc = anchor_rsp_lane_ecc[index]; \
    assign port.staged = anchor_staged[index]; \
    assign port.commit_done = anchor_commit_done[index];

  `APL_ROUTE_TB_ANCHOR(anchor_way_maint[0], 0, AnchorWordWidth)
  `APL_ROUTE_TB_ANCHOR(anchor_way_maint[1], 1, AnchorWordWidth)
  `APL_ROUTE_TB_ANCHOR(anchor_stash_maint, 2, $bits(apl_anchor_entry_t))

  `undef APL_ROUTE_TB_ANCHOR

  // Keep the host table's ports closed, because its commands are tested on their own bench
  for (genvar way = 0; way < 2; way++) begin : gen_host_way
    assign host_way_maint[way].req_ready = 1'b0;
    assign host_way_maint[way].rsp_valid = 1'b0;
    assign host_way_maint[way].rsp_op = MaintRead;
    assign host_way_maint[way].rsp_tag = '0;
    assign host_way_maint[way].rsp_data = '0;
    assign host_way_maint[way].rsp_ecc = EccClean;
    assign host_way_maint[way].rsp_lane_ecc = '0;
    assign host_way_maint[way].staged = 1'b0;
    assign host_way_maint[way].commit_done = 1'b0;
  end

  assign host_stash_maint.req_ready = 1'b0;
  assign host_stash_maint.rsp_valid = 1'b0;
  assign host_stash_maint.rsp_op = MaintRead;
  assign host_stash_maint.rsp_tag = '0;
  assign host_stash_maint.rsp_data = '0;
  assign host_stash_maint.rsp_ecc = EccClean;
  assign host_stash_maint.rsp_lane_ecc = '0;
  assign host_stash_maint.staged = 1'b0;
  assign host_stash_maint.commit_done = 1'b0;

  // Flatten the allocator ports, node banks first
  `define APL_ROUTE_TB_ALLOC(port, id, addr_w) \
    assign alloc_valid[id] = port.alloc_valid; \
    assign alloc_size[id] = port.alloc_size; \
    assign alloc_reserve[id] = port.alloc_reserve; \
    assign port.alloc_ready = alloc_ready[id]; \
    assign port.grant_valid = grant_valid[id]; \
    assign port.grant_status = grant_status[id]; \
    assign port.grant_addr = grant_addr[id][addr_w-1:0]; \
    assign port.grant_reserve = grant_reserve[id]; \
    assign free_valid[id] = port.free_valid; \
    assign free_addr[id] = BlockAddrWidth'(port.free_addr); \
    assign free_size[id] = port.free_size; \
    assign port.free_ready = free_ready[id];

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node_alloc
    `APL_ROUTE_TB_ALLOC(node_alloc[stage], stage - 1, NodePtrWidth)
  end

  `APL_ROUTE_TB_ALLOC(result_alloc, ResultAllocator, ResultPtrWidth)

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext_alloc
    if (ExtensionPresent) begin : gen_present
      `APL_ROUTE_TB_ALLOC(ext_alloc[stage], ResultAllocator + 1 + stage - ExtFirstStage,
                          NodePtrWidth)
    end else begin : gen_absent
      assign ext_alloc[stage].alloc_ready = 1'b0;
      assign ext_alloc[stage].grant_valid = 1'b0;
      assign ext_alloc[stage].grant_status = GrantFull;
      assign ext_alloc[stage].grant_addr = '0;
      assign ext_alloc[stage].grant_reserve = 1'b0;
      assign ext_alloc[stage].free_ready = 1'b0;
    end
  end

  `undef APL_ROUTE_TB_ALLOC

endmodule
