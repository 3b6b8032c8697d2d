// Control unit test harness

module apl_control_tb
  import apl_pkg::*;
#(
    parameter int unsigned ERROR_EVENTS = 6,
    parameter logic [Engines-1:0] ENGINES_PRESENT = '1,
    localparam int BlockAllocators = Allocators,
    localparam int FreeCountBits = BlockAllocators * 6 * 20,
    localparam int DeferredCountWidth = $clog2(DeferredFreeDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 command port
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

    // AXI4-Lite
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

    output logic irq,

    // Engine stand-ins, route, ECMP and ACL in that order
    output logic [                2:0]                        command_valid,
    input  logic [                2:0]                        command_ready,
    output logic [DescriptorWidth-1:0]                        command_descriptor,
    output logic [                2:0][         SeqWidth-1:0] command_seq,
    input  logic [                2:0]                        engine_free_valid,
    output logic [                2:0]                        engine_free_ready,
    input  logic [                2:0][$bits(apl_free_t)-1:0] engine_free,
    input  logic [                2:0]                        req_valid,
    output logic [                2:0]                        req_ready,
    input  logic [                2:0][     TableIdWidth-1:0] req_table,
    input  logic [                2:0]                        req_unlinks,
    input  logic [                2:0]                        req_last,
    input  logic [                2:0][  CompletionWidth-1:0] req_completion,

    // Front end stand-in
    output logic                    token_request,
    output logic                    token_valid,
    output logic [TableIdWidth-1:0] token_table,
    output logic                    token_advance,
    input  logic                    token_taken,
    input  logic [  EpochWidth-1:0] epoch_current,
    input  logic [      Epochs-1:0] epoch_busy,

    // Epoch unit stand-in
    output logic                          free_valid,
    input  logic                          free_ready,
    output logic [ $bits(apl_free_t)-1:0] free,
    output logic [        EpochWidth-1:0] free_epoch,
    input  logic                          epoch_can_advance,
    input  logic                          frees_pending,
    input  logic [DeferredCountWidth-1:0] deferred_level,

    // Register fields
    output logic [                        1:0] miss_action,
    output logic [       NextHopDataWidth-1:0] miss_data,
    output logic [$bits(apl_acl_action_t)-1:0] acl_default_action,
    output logic [     ScrubIntervalWidth-1:0] scrub_interval,

    // Errors, allocators and injection
    input logic [ERROR_EVENTS-1:0][$bits(apl_bank_error_t)-1:0] error_event,
    input logic [ERROR_EVENTS-1:0][TableIdWidth-1:0] error_table,
    input logic [FreeCountBits-1:0] free_count,
    input logic [BlockAllocators-1:0] alloc_lost,
    output logic ecc_inject_valid,
    output logic [1:0] ecc_inject_bits,
    output logic [4:0] ecc_inject_lane,
    output logic [TableIdWidth-1:0] ecc_inject_target,
    output logic ecc_inject_allocator,
    output logic [TableAddrWidth-1:0] ecc_inject_addr,
    input logic ecc_inject_done,
    input logic ecc_inject_skipped
);

  apl_command_if #(.fields_t(apl_route_fields_t)) route_command ();
  apl_command_if #(.fields_t(apl_ecmp_fields_t)) ecmp_command ();
  apl_command_if #(.fields_t(apl_acl_fields_t)) acl_command ();
  apl_commit_if commit[3] ();
  apl_token_if commit_token ();
  apl_epoch_if epoch ();
  apl_action_e miss_action_value;
  apl_acl_action_t acl_default_value;

  // Flatten the command ports
  assign command_valid = {acl_command.valid, ecmp_command.valid, route_command.valid};
  assign route_command.ready = command_ready[0];
  assign ecmp_command.ready = command_ready[1];
  assign acl_command.ready = command_ready[2];
  assign command_seq = {acl_command.seq, ecmp_command.seq, route_command.seq};

  // Tap the descriptor that the dispatcher offers, which the stand-ins sample at their handshake
  assign command_descriptor = u_control.u_dispatcher.staged_descriptor;

  // Flatten the commit ports
  for (genvar engine = 0; engine < 3; engine++) begin : gen_engine
    assign commit[engine].free_valid = engine_free_valid[engine];
    assign engine_free_ready[engine] = commit[engine].free_ready;
    assign commit[engine].free = apl_free_t'(engine_free[engine]);
    assign commit[engine].req_valid = req_valid[engine];
    assign req_ready[engine] = commit[engine].req_ready;
    assign commit[engine].req_table = req_table[engine];
    assign commit[engine].req_unlinks = req_unlinks[engine];
    assign commit[engine].req_last = req_last[engine];
    assign commit[engine].req_completion = apl_completion_t'(req_completion[engine]);
  end

  // Flatten the front end ports
  assign token_request = commit_token.request;
  assign token_valid = commit_token.token.valid;
  assign token_table = commit_token.token.table_id;
  assign token_advance = commit_token.token.epoch_advance;
  assign commit_token.taken = token_taken;
  assign epoch.current = epoch_current;
  assign epoch.busy = epoch_busy;
  assign epoch.retire = 1'b0;
  assign epoch.retire_epoch = '0;

  assign miss_action = miss_action_value;
  assign acl_default_action = acl_default_value;

  apl_control #(
      .ERROR_EVENTS(ERROR_EVENTS),
      .ENGINES_PRESENT(ENGINES_PRESENT)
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
      .route_commit        (commit[0]),
      .ecmp_commit         (commit[1]),
      .acl_commit          (commit[2]),
      .commit_token        (commit_token),
      .epoch               (epoch),
      .free_valid          (free_valid),
      .free_ready          (free_ready),
      .free                (free),
      .free_epoch          (free_epoch),
      .epoch_can_advance   (epoch_can_advance),
      .frees_pending       (frees_pending),
      .deferred_level      (deferred_level),
      .miss_action         (miss_action_value),
      .miss_data           (miss_data),
      .acl_default_action  (acl_default_value),
      .scrub_interval      (scrub_interval),
      .error_event         (error_event),
      .error_table         (error_table),
      .free_count          (free_count),
      .alloc_lost          (alloc_lost),
      .acl_rules_used      ('0),
      .acl_overflow_used   ('0),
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
