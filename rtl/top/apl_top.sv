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
  localparam int unsigned HostWays = 2;
  localparam int unsigned ExtBanks = ExtensionPresent ? AnchorWays + ExtStages : 0;
  localparam int unsigned AclEventBase = WalkTables + HostWays + 4;
  localparam int unsigned ExtEventBase = AclEventBase + apl_acl_pkg::AclBanks;
  localparam int unsigned BankEvents = ExtEventBase + ExtBanks;
  // Every allocator but the rule IDs logs bitmap errors
  localparam int unsigned ErrorEvents = BankEvents + Allocators - 1;
  localparam int unsigned SizeClasses = 6;
  localparam int unsigned FreeCountWidth = 20;
  localparam int unsigned DeferredCountWidth = $clog2(DeferredFreeDepth + 1);
  localparam int unsigned InjectWalk = 0;
  localparam int unsigned InjectResult = 1;
  localparam int unsigned InjectAllocators = 2;
  localparam int unsigned InjectAcl = 3;
  localparam int unsigned InjectHost = 4;
  localparam int unsigned InjectExtension = 5;
  localparam int unsigned InjectUnits = 6;

  // Unit interfaces
  apl_entry_if entry ();
  apl_route_if route ();
  apl_side_if side ();
  apl_credit_if credit ();
  apl_epoch_if epoch ();
  apl_token_if commit_token ();
  apl_inject_if ecc_inject ();
  apl_inject_if unit_inject[InjectUnits] ();

  // Allocator ports
  apl_alloc_if #(.ADDR_W(NodePtrWidth)) node_alloc[1:Stages] ();
  apl_alloc_if #(.ADDR_W(ResultPtrWidth)) result_alloc ();
  apl_alloc_if #(.ADDR_W(PoolPtrWidth)) bucket_alloc ();
  apl_alloc_if #(.ADDR_W(NodePtrWidth)) ext_alloc[ExtFirstStage:ExtLastStage] ();

  // Engine interfaces
  apl_command_if #(.fields_t(apl_route_fields_t)) route_command ();
  apl_command_if #(.fields_t(apl_ecmp_fields_t)) ecmp_command ();
  apl_command_if #(.fields_t(apl_acl_fields_t)) acl_command ();
  apl_commit_if route_commit ();
  apl_commit_if ecmp_commit ();
  apl_commit_if acl_commit ();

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

  // ACL slot port and rule table port
  apl_acl_slot_if acl_slot ();

  apl_maint_if #(
      .ADDR_W(width_of(AclRules)),
      .DATA_W($bits(apl_rule_word_t))
  ) acl_rule_maint ();

  logic pattern_write_valid;
  logic [2:0] pattern_write_group;
  logic [AclKeyWidth-1:0] pattern_write_value;

  // Host table maintenance ports
  apl_maint_if #(
      .ADDR_W(width_of(HostBuckets)),
      .DATA_W($bits(apl_host_bucket_word_t))
  ) host_way_maint[HostWays] ();

  apl_maint_if #(
      .ADDR_W(width_of(HostStashEntries)),
      .DATA_W($bits(apl_host_entry_t))
  ) host_stash_maint ();

  // Anchor table and extension bank maintenance ports
  apl_maint_if #(
      .ADDR_W(width_of(AnchorBuckets)),
      .DATA_W($bits(apl_anchor_bucket_word_t))
  ) anchor_way_maint[AnchorWays] ();

  apl_maint_if #(
      .ADDR_W(width_of(AnchorStashEntries)),
      .DATA_W($bits(apl_anchor_entry_t))
  ) anchor_stash_maint ();

  apl_maint_if #(
      .ADDR_W(width_of(ExtDepth)),
      .DATA_W($bits(apl_node_word_t))
  ) ext_maint[ExtFirstStage:ExtLastStage] ();

  logic range_write_valid;
  apl_table_t range_write_table;
  logic [RangeIndexWidth-1:0] range_write_index;
  apl_range_entry_t range_write_entry;
  logic [RangeIndexWidth-1:0] range_read_index;
  apl_range_entry_t range_src_entry;
  apl_range_entry_t range_dst_entry;
  logic range_swapped;

  logic acl_key_valid;
  apl_acl_key_t acl_key;
  apl_token_t acl_token;
  logic rule_release_valid;
  logic rule_release_ready;
  logic [RuleIdWidth-1:0] rule_release_id;
  logic [$clog2(AclRules+1)-1:0] acl_rules_used;
  logic [$clog2(AclOverflow+1)-1:0] acl_overflow_used;

  logic [WalkTables-1:0] walk_init_done;
  apl_bank_error_t [WalkTables-1:0] walk_error;
  logic result_init_done;
  logic group_init_done;
  logic bucket_init_done;
  logic next_hop_init_done;
  logic host_init_done;
  apl_bank_error_t [HostWays-1:0] host_error;
  apl_bank_error_t result_error;
  apl_bank_error_t group_error;
  apl_bank_error_t bucket_error;
  apl_bank_error_t next_hop_error;
  logic acl_init_done;
  logic ext_init_done;
  apl_bank_error_t [apl_acl_pkg::AclBanks-1:0] acl_error;
  logic init_done;
  logic free_valid;
  logic free_ready;
  apl_free_t free;
  logic [EpochWidth-1:0] free_epoch;
  logic epoch_can_advance;
  logic frees_pending;
  logic [DeferredCountWidth-1:0] deferred_level;
  apl_acl_action_t acl_default_action;
  apl_bank_error_t [ErrorEvents-1:0] error_event;
  apl_table_t [ErrorEvents-1:0] error_table;
  logic [Allocators-1:0][SizeClasses-1:0][FreeCountWidth-1:0] free_count;
  logic [Allocators-1:0] alloc_lost;
  logic [ResultAllocator:0] route_frees_pending;
  logic pool_frees_pending;
  logic [ExtStages-1:0] ext_frees_pending;
  logic [apl_route_pkg::RouteAllocators-1:0] engine_frees_pending;
  logic ecc_inject_valid;
  logic [1:0] ecc_inject_bits;
  logic [4:0] ecc_inject_lane;
  logic [TableIdWidth-1:0] ecc_inject_target;
  logic ecc_inject_allocator;
  logic [TableAddrWidth-1:0] ecc_inject_addr;
  logic ecc_inject_done;
  logic ecc_inject_skipped;
  logic alloc_init_done;
  // verilator lint_off UNUSEDSIGNAL
  // The rule IDs have no bitmap, so their error slot is never logged.
  apl_bank_error_t [Allocators-1:0] alloc_error;
  // verilator lint_on UNUSEDSIGNAL

  logic [ScrubIntervalWidth-1:0] scrub_interval;
  apl_action_e miss_action;
  logic [NextHopDataWidth-1:0] miss_data;

  // Gather init status in a register, after the wide AND across the banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &walk_init_done && result_init_done && group_init_done && bucket_init_done
          && next_hop_init_done && host_init_done && acl_init_done && ext_init_done
          && alloc_init_done;
    end
  end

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
      .range_read_index (range_read_index),
      .range_src_entry  (range_src_entry),
      .range_dst_entry  (range_dst_entry),
      .range_swapped    (range_swapped),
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
      .inject        (unit_inject[InjectWalk]),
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
      .inject            (unit_inject[InjectResult]),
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

  // IPv6 host table
  apl_host_table u_host_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .key_valid     (acl_key_valid),
      .key           (acl_key),
      .token         (acl_token),
      .side          (side),
      .way_maint     (host_way_maint),
      .stash_maint   (host_stash_maint),
      .inject        (unit_inject[InjectHost]),
      .scrub_interval(scrub_interval),
      .init_done     (host_init_done),
      .error         (host_error)
  );

  // Anchor table and extension stages
  if (ExtensionPresent) begin : gen_extension
    apl_bank_error_t [ExtBanks-1:0] ext_error;

    apl_extension u_extension (
        .clk               (clk),
        .rst_n             (rst_n),
        .entry             (entry),
        .route             (route),
        .anchor_way_maint  (anchor_way_maint),
        .anchor_stash_maint(anchor_stash_maint),
        .ext_maint         (ext_maint),
        .inject            (unit_inject[InjectExtension]),
        .scrub_interval    (scrub_interval),
        .init_done         (ext_init_done),
        .error             (ext_error)
    );

    // Join the bank errors after the ACL banks, in ascending table id
    for (genvar bank = 0; bank < ExtBanks; bank++) begin : gen_ext_error
      localparam apl_table_t TableId = (bank < AnchorWays) ? TableAnchorWay0 + apl_table_t'(bank) :
          ext_table(
          bank - AnchorWays + ExtFirstStage
      );

      assign error_event[ExtEventBase+bank] = ext_error[bank];
      assign error_table[ExtEventBase+bank] = TableId;
    end
  end else begin : gen_no_extension
    assign route.ext = '0;
    assign ext_init_done = 1'b1;

    // Leave injections at tables 44 to 61 unowned, as for any table the build leaves out
    assign unit_inject[InjectExtension].owned = 1'b0;
    assign unit_inject[InjectExtension].done = 1'b0;
    assign unit_inject[InjectExtension].skipped = 1'b0;
    assign unit_inject[InjectExtension].owned_latency = '0;

    for (genvar way = 0; way < AnchorWays; way++) begin : gen_anchor_way
      apl_maint_absent u_way_absent (.maint(anchor_way_maint[way]));
    end

    apl_maint_absent u_stash_absent (.maint(anchor_stash_maint));

    for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext_bank
      apl_maint_absent u_bank_absent (.maint(ext_maint[stage]));
    end
  end

  // ACL groups, overflow array, priority and rule table
  apl_acl_lookup u_acl_lookup (
      .clk                (clk),
      .rst_n              (rst_n),
      .key_valid          (acl_key_valid),
      .key                (acl_key),
      .token              (acl_token),
      .default_action     (acl_default_action),
      .side               (side),
      .slot               (acl_slot),
      .rule_maint         (acl_rule_maint),
      .pattern_write_valid(pattern_write_valid),
      .pattern_write_group(pattern_write_group),
      .pattern_write_value(pattern_write_value),
      .inject             (unit_inject[InjectAcl]),
      .scrub_interval     (scrub_interval),
      .init_done          (acl_init_done),
      .error              (acl_error)
  );

  // Control, command queue and registers
  apl_control #(
      .ERROR_EVENTS(ErrorEvents)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awlock        (s_axi_awlock),
      .s_axi_awcache       (s_axi_awcache),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arlock        (s_axi_arlock),
      .s_axi_arcache       (s_axi_arcache),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .route_command       (route_command),
      .ecmp_command        (ecmp_command),
      .acl_command         (acl_command),
      .route_commit        (route_commit),
      .ecmp_commit         (ecmp_commit),
      .acl_commit          (acl_commit),
      .commit_token        (commit_token),
      .epoch               (epoch),
      .free_valid          (free_valid),
      .free_ready          (free_ready),
      .free                (free),
      .free_epoch          (free_epoch),
      .epoch_can_advance   (epoch_can_advance),
      .frees_pending       (frees_pending),
      .deferred_level      (deferred_level),
      .miss_action         (miss_action),
      .miss_data           (miss_data),
      .acl_default_action  (acl_default_action),
      .scrub_interval      (scrub_interval),
      .error_event         (error_event),
      .error_table         (error_table),
      .free_count          (free_count),
      .alloc_lost          (alloc_lost),
      .acl_rules_used      (acl_rules_used),
      .acl_overflow_used   (acl_overflow_used),
      .ecc_inject_valid    (ecc_inject_valid),
      .ecc_inject_bits     (ecc_inject_bits),
      .ecc_inject_lane     (ecc_inject_lane),
      .ecc_inject_target   (ecc_inject_target),
      .ecc_inject_allocator(ecc_inject_allocator),
      .ecc_inject_addr     (ecc_inject_addr),
      .ecc_inject_done     (ecc_inject_done),
      .ecc_inject_skipped  (ecc_inject_skipped)
  );

  // Fan error injection out to the units
  assign ecc_inject.valid = ecc_inject_valid;
  assign ecc_inject.flip_count = ecc_inject_bits;
  assign ecc_inject.lane = ecc_inject_lane;
  assign ecc_inject.table_id = ecc_inject_target;
  assign ecc_inject.allocator = ecc_inject_allocator;
  assign ecc_inject.addr = ecc_inject_addr;
  assign ecc_inject_done = ecc_inject.done;
  assign ecc_inject_skipped = ecc_inject.skipped;

  apl_inject_fanout #(
      .TARGETS       (InjectUnits),
      .ANSWER_UNOWNED(1'b1)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (ecc_inject),
      .downstream(unit_inject)
  );

  // Gather bank errors in ascending table id, the logging order
  for (genvar table_index = 0; table_index < WalkTables; table_index++) begin : gen_walk_error
    assign error_event[table_index] = walk_error[table_index];
    assign error_table[table_index] = apl_table_t'(table_index);
  end

  assign error_event[WalkTables]   = result_error;
  assign error_table[WalkTables]   = TableResult;
  assign error_event[WalkTables+1] = host_error[0];
  assign error_table[WalkTables+1] = TableHostWay0;
  assign error_event[WalkTables+2] = host_error[1];
  assign error_table[WalkTables+2] = TableHostWay1;
  assign error_event[WalkTables+3] = group_error;
  assign error_table[WalkTables+3] = TableGroup;
  assign error_event[WalkTables+4] = bucket_error;
  assign error_table[WalkTables+4] = TableBucket;
  assign error_event[WalkTables+5] = next_hop_error;
  assign error_table[WalkTables+5] = TableNextHop;

  // The rule table comes first, then the bucket tables from table 24 up
  for (genvar bank = 0; bank < apl_acl_pkg::AclBanks; bank++) begin : gen_acl_error
    assign error_event[AclEventBase+bank] = acl_error[bank];
    assign error_table[AclEventBase+bank] = TableRule + apl_table_t'(bank);
  end

  // Allocator errors come last and name the allocator
  for (genvar allocator = 0; allocator < Allocators; allocator++) begin : gen_alloc_error
    if (allocator != RuleAllocator) begin : gen_logged
      localparam int unsigned Event = BankEvents + allocator - (allocator > RuleAllocator ? 1 : 0);

      assign error_event[Event] = alloc_error[allocator];
      assign error_table[Event] = apl_table_t'(allocator);
    end
  end

  // Allocators and epoch reclamation
  apl_alloc_set u_alloc_set (
      .clk                (clk),
      .rst_n              (rst_n),
      .node_alloc         (node_alloc),
      .result_alloc       (result_alloc),
      .bucket_alloc       (bucket_alloc),
      .ext_alloc          (ext_alloc),
      .epoch              (epoch),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free               (free),
      .free_epoch         (free_epoch),
      .epoch_can_advance  (epoch_can_advance),
      .frees_pending      (frees_pending),
      .route_frees_pending(route_frees_pending),
      .pool_frees_pending (pool_frees_pending),
      .ext_frees_pending  (ext_frees_pending),
      .deferred_level     (deferred_level),
      .rule_release_valid (rule_release_valid),
      .rule_release_ready (rule_release_ready),
      .rule_release_id    (rule_release_id),
      .inject             (unit_inject[InjectAllocators]),
      .init_done          (alloc_init_done),
      .free_count         (free_count),
      .alloc_lost         (alloc_lost),
      .error              (alloc_error)
  );

  // Route update engine
  // The route engine's allocators are the walk's, then the extension banks'.
  assign engine_frees_pending = apl_route_pkg::RouteAllocators'({
    ext_frees_pending, route_frees_pending
  });

  apl_route_engine u_route_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .command           (route_command),
      .commit            (route_commit),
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
      .frees_pending     (engine_frees_pending)
  );

  // ECMP group manager
  apl_ecmp_manager u_ecmp_manager (
      .clk           (clk),
      .rst_n         (rst_n),
      .command       (ecmp_command),
      .commit        (ecmp_commit),
      .group_maint   (group_maint),
      .bucket_maint  (bucket_maint),
      .next_hop_maint(next_hop_maint),
      .alloc         (bucket_alloc),
      .frees_pending (pool_frees_pending)
  );

  // ACL update engine
  apl_acl_engine u_acl_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .command            (acl_command),
      .commit             (acl_commit),
      .slot               (acl_slot),
      .rule_maint         (acl_rule_maint),
      .pattern_write_valid(pattern_write_valid),
      .pattern_write_group(pattern_write_group),
      .pattern_write_value(pattern_write_value),
      .range_write_valid  (range_write_valid),
      .range_write_table  (range_write_table),
      .range_write_index  (range_write_index),
      .range_write_entry  (range_write_entry),
      .range_read_index   (range_read_index),
      .range_src_entry    (range_src_entry),
      .range_dst_entry    (range_dst_entry),
      .range_swapped      (range_swapped),
      .rule_release_valid (rule_release_valid),
      .rule_release_ready (rule_release_ready),
      .rule_release_id    (rule_release_id),
      .rules_used         (acl_rules_used),
      .overflow_used      (acl_overflow_used)
  );

endmodule
