// Antipolo-LPM top level

module apl_top
  import apl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic                    s_axis_req_tvalid,
    output logic                    s_axis_req_tready,
    input  logic [RequestWidth-1:0] s_axis_req_tdata,

    // Lookup results
    output logic                   m_axis_res_tvalid,
    input  logic                   m_axis_res_tready,
    output logic [ResultWidth-1:0] m_axis_res_tdata,

    // Commands and completions
    input  logic [ 3:0] s_axi_awid,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awlock,
    input  logic [ 3:0] s_axi_awcache,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 3:0] s_axi_bid,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [ 3:0] s_axi_arid,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arlock,
    input  logic [ 3:0] s_axi_arcache,
    input  logic [ 2:0] s_axi_arprot,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [ 3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,

    // Registers
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq
);

  localparam int unsigned WalkTables = Stages + 3;
  localparam int unsigned RangeIndexWidth = $clog2(RangeEntries);

  // Unit interfaces
  apl_entry_if entry ();
  apl_route_if route ();
  apl_side_if side ();
  apl_credit_if credit ();
  apl_epoch_if epoch ();
  apl_token_if commit_token ();

  // Walk bank maintenance ports
  apl_maint_if #(
      .ADDR_W(RootAddrWidth),
      .DATA_W($bits(apl_root_word_t))
  ) root_maint ();

  apl_maint_if #(
      .ADDR_W(ShortAAddrWidth),
      .DATA_W($bits(apl_short_word_t))
  ) short_a_maint ();

  apl_maint_if #(
      .ADDR_W(ShortBAddrWidth),
      .DATA_W($bits(apl_short_word_t))
  ) short_b_maint ();

  apl_maint_if #(
      .ADDR_W(NodePtrWidth),
      .DATA_W($bits(apl_node_word_t))
  ) node_maint[1:Stages] ();

  // Result stage bank maintenance ports
  apl_maint_if #(
      .ADDR_W(ResultPtrWidth),
      .DATA_W($bits(apl_route_word_t))
  ) result_maint ();

  apl_maint_if #(
      .ADDR_W(GroupWidth),
      .DATA_W($bits(apl_group_word_t))
  ) group_maint ();

  apl_maint_if #(
      .ADDR_W(PoolPtrWidth),
      .DATA_W($bits(apl_bucket_word_t))
  ) bucket_maint ();

  apl_maint_if #(
      .ADDR_W(width_of(NextHopDepth)),
      .DATA_W($bits(apl_next_hop_word_t))
  ) next_hop_maint ();

  logic                                      range_write_valid;
  apl_table_t                                range_write_table;
  logic             [   RangeIndexWidth-1:0] range_write_index;
  apl_range_entry_t                          range_write_entry;
  logic                                      acl_key_valid;
  apl_acl_key_t                              acl_key;
  apl_token_t                                acl_token;

  logic             [        WalkTables-1:0] walk_init_done;
  apl_bank_error_t  [        WalkTables-1:0] walk_error;
  logic                                      result_init_done;
  logic                                      group_init_done;
  logic                                      bucket_init_done;
  logic                                      next_hop_init_done;
  apl_bank_error_t                           result_error;
  apl_bank_error_t                           group_error;
  apl_bank_error_t                           bucket_error;
  apl_bank_error_t                           next_hop_error;
  logic                                      init_done;

  logic             [ScrubIntervalWidth-1:0] scrub_interval;
  apl_action_e                               miss_action;
  logic             [  NextHopDataWidth-1:0] miss_data;

  // Gather init status
  assign init_done = &walk_init_done && result_init_done && group_init_done && bucket_init_done
      && next_hop_init_done;

  // Request front end
  apl_front_end u_front_end (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .credit           (credit),
      .commit_token     (commit_token),
      .epoch            (epoch),
      .entry            (entry),
      .range_write_valid(range_write_valid),
      .range_write_table(range_write_table),
      .range_write_index(range_write_index),
      .range_write_entry(range_write_entry),
      .acl_key_valid    (acl_key_valid),
      .acl_key          (acl_key),
      .acl_token        (acl_token)
  );

  // VRF root and tree-bitmap walk
  apl_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry         (entry),
      .route         (route),
      .root_maint    (root_maint),
      .short_a_maint (short_a_maint),
      .short_b_maint (short_b_maint),
      .node_maint    (node_maint),
      .scrub_interval(scrub_interval),
      .init_done     (walk_init_done),
      .error         (walk_error)
  );

  // Result stage and output FIFO
  apl_result_stage u_result_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .route             (route),
      .side              (side),
      .miss_action       (miss_action),
      .miss_data         (miss_data),
      .epoch             (epoch),
      .credit            (credit),
      .result_maint      (result_maint),
      .group_maint       (group_maint),
      .bucket_maint      (bucket_maint),
      .next_hop_maint    (next_hop_maint),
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

  // Answer host and ACL lookups as misses until those units exist
  assign side.host = '0;
  assign side.acl = '0;

  // INTERIM: tie-offs until the control unit and the update engines are integrated
  assign scrub_interval = '0;
  assign miss_action = ActionDrop;
  assign miss_data = '0;
  assign range_write_valid = 1'b0;
  assign range_write_table = TableSrcRange;
  assign range_write_index = '0;
  assign range_write_entry = '0;
  assign commit_token.request = 1'b0;
  assign commit_token.token = '0;
  assign root_maint.req_valid = 1'b0;
  assign root_maint.req_op = MaintRead;
  assign root_maint.req_addr = '0;
  assign root_maint.req_data = '0;
  assign root_maint.req_tag = '0;
  assign short_a_maint.req_valid = 1'b0;
  assign short_a_maint.req_op = MaintRead;
  assign short_a_maint.req_addr = '0;
  assign short_a_maint.req_data = '0;
  assign short_a_maint.req_tag = '0;
  assign short_b_maint.req_valid = 1'b0;
  assign short_b_maint.req_op = MaintRead;
  assign short_b_maint.req_addr = '0;
  assign short_b_maint.req_data = '0;
  assign short_b_maint.req_tag = '0;
  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node_tie
    assign node_maint[stage].req_valid = 1'b0;
    assign node_maint[stage].req_op = MaintRead;
    assign node_maint[stage].req_addr = '0;
    assign node_maint[stage].req_data = '0;
    assign node_maint[stage].req_tag = '0;
  end
  assign result_maint.req_valid = 1'b0;
  assign result_maint.req_op = MaintRead;
  assign result_maint.req_addr = '0;
  assign result_maint.req_data = '0;
  assign result_maint.req_tag = '0;
  assign group_maint.req_valid = 1'b0;
  assign group_maint.req_op = MaintRead;
  assign group_maint.req_addr = '0;
  assign group_maint.req_data = '0;
  assign group_maint.req_tag = '0;
  assign bucket_maint.req_valid = 1'b0;
  assign bucket_maint.req_op = MaintRead;
  assign bucket_maint.req_addr = '0;
  assign bucket_maint.req_data = '0;
  assign bucket_maint.req_tag = '0;
  assign next_hop_maint.req_valid = 1'b0;
  assign next_hop_maint.req_op = MaintRead;
  assign next_hop_maint.req_addr = '0;
  assign next_hop_maint.req_data = '0;
  assign next_hop_maint.req_tag = '0;
  assign s_axi_awready = 1'b0;
  assign s_axi_wready = 1'b0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_bvalid = 1'b0;
  assign s_axi_arready = 1'b0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = 1'b0;
  assign s_axi_rvalid = 1'b0;
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = '0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign s_axil_rvalid = 1'b0;
  assign irq = 1'b0;

endmodule
