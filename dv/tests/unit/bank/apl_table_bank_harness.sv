// Table bank test harness

module apl_table_bank_harness
  import apl_pkg::*;
#(
    parameter  int unsigned DEPTH          = 48,
    parameter  int unsigned DATA_W         = 66,
    parameter  int unsigned LANE_W         = 128,
    parameter  bit          EARLY_SLOT     = 1'b0,
    parameter  int unsigned SLICES         = 1,
    parameter  bit          MAINT_REGISTER = 1'b0,
    localparam int unsigned BankAddrWidth  = width_of(DEPTH),
    localparam int unsigned SliceWidth     = DATA_W / SLICES,
    localparam int unsigned SliceIdWidth   = width_of(SLICES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          slot_read,
    input  logic                          slot_commit,
    input  logic                          slot_reserve,
    input  logic [     BankAddrWidth-1:0] slot_addr,
    output logic [            DATA_W-1:0] slot_data,
    output logic                          slot_single_error,
    output logic                          slot_double_error,
    input  logic                          maint_req_valid,
    output logic                          maint_req_ready,
    input  logic [                   1:0] maint_req_op,
    input  logic [     BankAddrWidth-1:0] maint_req_addr,
    input  logic [        SliceWidth-1:0] maint_req_data,
    input  logic [     MaintTagWidth-1:0] maint_req_tag,
    input  logic [      SliceIdWidth-1:0] maint_req_slice,
    output logic                          maint_rsp_valid,
    output logic [                   1:0] maint_rsp_op,
    output logic [     MaintTagWidth-1:0] maint_rsp_tag,
    output logic [        SliceWidth-1:0] maint_rsp_data,
    output logic [                   1:0] maint_rsp_ecc,
    output logic [      2*MaintLanes-1:0] maint_rsp_lane_ecc,
    output logic                          maint_staged,
    output logic                          maint_commit_done,
    input  logic                          inject_valid,
    input  logic [                   1:0] inject_flip_count,
    input  logic [                   4:0] inject_lane,
    input  logic [      TableIdWidth-1:0] inject_table,
    input  logic                          inject_allocator,
    input  logic [    TableAddrWidth-1:0] inject_addr,
    output logic                          inject_owned,
    output logic                          inject_done,
    output logic                          inject_skipped,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                          init_done,
    output logic                          error_valid,
    output logic                          error_double,
    output logic [                   1:0] error_source,
    output logic [    TableAddrWidth-1:0] error_addr
);

  apl_bank_error_t error;

  apl_lookup_if #(
      .ADDR_W(BankAddrWidth),
      .DATA_W(DATA_W)
  ) slot ();

  apl_maint_if #(
      .ADDR_W(BankAddrWidth),
      .DATA_W(SliceWidth),
      .SLICES(SLICES)
  ) maint ();

  apl_inject_if inject ();
  apl_inject_if bank_inject[1] ();

  // Flatten the lookup slot
  assign slot.read         = slot_read;
  assign slot.commit       = slot_commit;
  assign slot.reserve      = slot_reserve;
  assign slot.addr         = slot_addr;
  assign slot_data         = slot.data;
  assign slot_single_error = slot.single_error;
  assign slot_double_error = slot.double_error;

  // Flatten the maintenance port
  // Drive the slice index only where the interface leaves it to the engine
  if (SLICES > 1) begin : gen_slice
    assign maint.req_slice = maint_req_slice;
  end

  assign maint.req_valid    = maint_req_valid;
  assign maint_req_ready    = maint.req_ready;
  assign maint.req_op       = apl_maint_op_e'(maint_req_op);
  assign maint.req_addr     = maint_req_addr;
  assign maint.req_data     = maint_req_data;
  assign maint.req_tag      = maint_req_tag;
  assign maint_rsp_valid    = maint.rsp_valid;
  assign maint_rsp_op       = maint.rsp_op;
  assign maint_rsp_tag      = maint.rsp_tag;
  assign maint_rsp_data     = maint.rsp_data;
  assign maint_rsp_ecc      = maint.rsp_ecc;
  assign maint_rsp_lane_ecc = maint.rsp_lane_ecc;
  assign maint_staged       = maint.staged;
  assign maint_commit_done  = maint.commit_done;

  // Flatten the injection request, answered at once when the bank does not own it
  assign inject.valid       = inject_valid;
  assign inject.flip_count  = inject_flip_count;
  assign inject.lane        = inject_lane;
  assign inject.table_id    = inject_table;
  assign inject.allocator   = inject_allocator;
  assign inject.addr        = inject_addr;
  assign inject_owned       = inject.owned;
  assign inject_done        = inject.done;
  assign inject_skipped     = inject.skipped;

  apl_inject_fanout #(
      .TARGETS       (1),
      .ANSWER_UNOWNED(1'b1)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(bank_inject)
  );

  // Flatten the error event
  assign error_valid  = error.valid;
  assign error_double = error.double_error;
  assign error_source = error.source;
  assign error_addr   = error.addr;

  apl_table_bank #(
      .TABLE_ID      (TableNode1),
      .DEPTH         (DEPTH),
      .DATA_W        (DATA_W),
      .LANE_W        (LANE_W),
      .EARLY_SLOT    (EARLY_SLOT),
      .SLICES        (SLICES),
      .MAINT_REGISTER(MAINT_REGISTER)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (slot),
      .maint         (maint),
      .inject        (bank_inject[0]),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

endmodule
