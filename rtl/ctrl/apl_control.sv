// Control unit

module apl_control
  import apl_pkg::*;
#(
    parameter int unsigned ERROR_EVENTS = 4,
    parameter logic [Engines-1:0] ENGINES_PRESENT = '1,
    localparam int BlockAllocators = Allocators,
    localparam int SizeClasses = 6,
    localparam int FreeCountWidth = 20,
    localparam int DeferredCountWidth = $clog2(DeferredFreeDepth + 1),
    localparam int RuleCountWidth = $clog2(AclRules + 1),
    localparam int OverflowCountWidth = $clog2(AclOverflow + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 write address
    input  logic [ 3:0] s_axi_awid,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    // verilator lint_off UNUSEDSIGNAL
    // Lock, cache and protection attributes are ignored.
    input  logic        s_axi_awlock,
    input  logic [ 3:0] s_axi_awcache,
    input  logic [ 2:0] s_axi_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,

    // AXI4 write data and response
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 3:0] s_axi_bid,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,

    // AXI4 read address
    input  logic [ 3:0] s_axi_arid,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    // verilator lint_off UNUSEDSIGNAL
    input  logic        s_axi_arlock,
    input  logic [ 3:0] s_axi_arcache,
    input  logic [ 2:0] s_axi_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,

    // AXI4 read data
    output logic [ 3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,

    // AXI4-Lite write
    input  logic [11:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,

    // AXI4-Lite read
    input  logic [11:0] s_axil_araddr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq,

    // Engines
    apl_command_if.dispatcher route_command,
    apl_command_if.dispatcher ecmp_command,
    apl_command_if.dispatcher acl_command,
    apl_commit_if.sequencer   route_commit,
    apl_commit_if.sequencer   ecmp_commit,
    apl_commit_if.sequencer   acl_commit,

    // Front end
    apl_token_if.sequencer commit_token,
    apl_epoch_if.observer  epoch,

    // Epoch unit and deferred-free queue
    output logic                               free_valid,
    input  logic                               free_ready,
    output apl_free_t                          free,
    output logic      [        EpochWidth-1:0] free_epoch,
    input  logic                               epoch_can_advance,
    input  logic                               frees_pending,
    input  logic      [DeferredCountWidth-1:0] deferred_level,

    // Lookup settings
    output apl_action_e                              miss_action,
    output logic            [  NextHopDataWidth-1:0] miss_data,
    output apl_acl_action_t                          acl_default_action,
    output logic            [ScrubIntervalWidth-1:0] scrub_interval,

    // Error sidebands and allocators
    input apl_bank_error_t [ERROR_EVENTS-1:0] error_event,
    input apl_table_t [ERROR_EVENTS-1:0] error_table,
    input logic [BlockAllocators-1:0][SizeClasses-1:0][FreeCountWidth-1:0] free_count,
    input logic [BlockAllocators-1:0] alloc_lost,

    // ACL use counts
    input logic [    RuleCountWidth-1:0] acl_rules_used,
    input logic [OverflowCountWidth-1:0] acl_overflow_used,

    // Error injection
    output logic                      ecc_inject_valid,
    output logic [               1:0] ecc_inject_bits,
    output logic [               4:0] ecc_inject_lane,
    output logic [  TableIdWidth-1:0] ecc_inject_target,
    output logic                      ecc_inject_allocator,
    output logic [TableAddrWidth-1:0] ecc_inject_addr,
    input  logic                      ecc_inject_done,
    input  logic                      ecc_inject_skipped
);

  localparam int CommandCountWidth = $clog2(CommandQueueDepth + 1);
  localparam int CompletionCountWidth = $clog2(CompletionQueueDepth + 1);

  logic                                       push_valid;
  logic                                       push_ready;
  logic            [     DescriptorWidth-1:0] push_descriptor;
  logic                                       command_valid;
  logic                                       command_ready;
  logic            [     DescriptorWidth-1:0] command_descriptor;
  logic                                       command_dispatched;
  logic            [   CommandCountWidth-1:0] command_count;
  logic            [   CommandCountWidth-1:0] command_space;
  logic            [            SeqWidth-1:0] command_next_seq;

  logic                                       post_valid;
  logic                                       post_ready;
  apl_completion_t                            post_record;
  logic                                       completion_valid;
  logic                                       completion_pop;
  apl_completion_t                            completion_record;
  logic            [CompletionCountWidth-1:0] completion_count;
  logic            [            SeqWidth-1:0] completion_next_seq;

  logic                                       dispatcher_busy;
  logic                                       commit_hold;
  logic                                       epoch_hold;
  logic                                       idle_next;
  logic                                       idle;

  apl_order_if order ();
  apl_commit_if dispatcher_commit ();

  // Command and completion windows
  apl_axi_command u_axi_command (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .push_valid       (push_valid),
      .push_ready       (push_ready),
      .push_descriptor  (push_descriptor),
      .completion_valid (completion_valid),
      .completion_record(completion_record),
      .completion_count (completion_count),
      .completion_pop   (completion_pop)
  );

  apl_command_queue u_command_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .push_descriptor(push_descriptor),
      .head_valid     (command_valid),
      .head_ready     (command_ready),
      .head_descriptor(command_descriptor),
      .dispatched     (command_dispatched),
      .count          (command_count),
      .space          (command_space),
      .next_seq       (command_next_seq)
  );

  apl_completion_queue u_completion_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .post_valid (post_valid),
      .post_ready (post_ready),
      .post_record(post_record),
      .head_valid (completion_valid),
      .head_pop   (completion_pop),
      .head_record(completion_record),
      .count      (completion_count),
      .next_seq   (completion_next_seq)
  );

  // Dispatch in queue order
  apl_dispatcher #(
      .ENGINES_PRESENT(ENGINES_PRESENT)
  ) u_dispatcher (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .frees_pending  (frees_pending),
      .head_seq       (completion_next_seq),
      .head_valid     (command_valid),
      .head_ready     (command_ready),
      .head_descriptor(command_descriptor),
      .route_command  (route_command),
      .ecmp_command   (ecmp_command),
      .acl_command    (acl_command),
      .order          (order),
      .commit         (dispatcher_commit),
      .dispatched     (command_dispatched),
      .busy           (dispatcher_busy)
  );

  // Commit in queue order
  apl_commit_sequencer u_commit_sequencer (
      .clk              (clk),
      .rst_n            (rst_n),
      .order            (order),
      .dispatcher_commit(dispatcher_commit),
      .route_commit     (route_commit),
      .ecmp_commit      (ecmp_commit),
      .acl_commit       (acl_commit),
      .commit_token     (commit_token),
      .epoch            (epoch),
      .epoch_can_advance(epoch_can_advance),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free             (free),
      .free_epoch       (free_epoch),
      .post_valid       (post_valid),
      .post_ready       (post_ready),
      .post_record      (post_record),
      .hold             (commit_hold)
  );

  // Register the status bits
  // HOLD and IDLE show one cycle late, so that no path runs from the engines or the epoch unit
  // through this unit into the register block.
  assign idle_next = command_count == '0 && !dispatcher_busy && deferred_level == '0
      && !frees_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_hold <= 1'b0;
      idle <= 1'b0;
    end else begin
      epoch_hold <= commit_hold;
      idle <= idle_next;
    end
  end

  // Registers

  apl_registers #(
      .ERROR_EVENTS(ERROR_EVENTS)
  ) u_registers (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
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
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .init_done           (init_done),
      .idle                (idle),
      .command_space       (command_space),
      .command_next_seq    (command_next_seq),
      .completion_count    (completion_count),
      .completion_next_seq (completion_next_seq),
      .epoch               (epoch),
      .deferred_level      (deferred_level),
      .epoch_hold          (epoch_hold),
      .error_event         (error_event),
      .error_table         (error_table),
      .free_count          (free_count),
      .alloc_lost          (alloc_lost),
      .acl_rules_used      (acl_rules_used),
      .acl_overflow_used   (acl_overflow_used),
      .miss_action         (miss_action),
      .miss_data           (miss_data),
      .acl_default_action  (acl_default_action),
      .scrub_interval      (scrub_interval),
      .ecc_inject_valid    (ecc_inject_valid),
      .ecc_inject_bits     (ecc_inject_bits),
      .ecc_inject_lane     (ecc_inject_lane),
      .ecc_inject_target   (ecc_inject_target),
      .ecc_inject_allocator(ecc_inject_allocator),
      .ecc_inject_addr     (ecc_inject_addr),
      .ecc_inject_done     (ecc_inject_done),
      .ecc_inject_skipped  (ecc_inject_skipped)
  );

endmodule
