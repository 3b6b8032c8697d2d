// Walk unit test harness

module apl_walk_tb
  import apl_pkg::*;
  import apl_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  apl_lookup_t      lookup,
    input  apl_token_t       token,
    output apl_walk_result_t walk,
    output apl_token_t       walk_token,

    input  logic            [        WalkTables-1:0]                     maint_req_valid,
    output logic            [        WalkTables-1:0]                     maint_req_ready,
    input  apl_maint_op_e   [        WalkTables-1:0]                     maint_req_op,
    input  logic            [        WalkTables-1:0][TableAddrWidth-1:0] maint_req_addr,
    input  logic            [        WalkTables-1:0][ NodeWordWidth-1:0] maint_req_data,
    output logic            [        WalkTables-1:0]                     maint_rsp_valid,
    output apl_maint_op_e   [        WalkTables-1:0]                     maint_rsp_op,
    output logic            [        WalkTables-1:0][ MaintTagWidth-1:0] maint_rsp_tag,
    output logic            [        WalkTables-1:0][ NodeWordWidth-1:0] maint_rsp_data,
    output apl_ecc_e        [        WalkTables-1:0]                     maint_rsp_ecc,
    output logic            [        WalkTables-1:0]                     maint_staged,
    output logic            [        WalkTables-1:0]                     maint_commit_done,
    input  logic            [ScrubIntervalWidth-1:0]                     scrub_interval,
    output logic            [        WalkTables-1:0]                     init_done,
    output apl_bank_error_t [        WalkTables-1:0]                     error,

    output logic [WalkTables-1:0] bank_read,
    output logic [WalkTables-1:0] bank_commit
);

  apl_entry_if entry ();
  apl_route_if route ();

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

  apl_inject_if inject ();

  assign entry.lookup = lookup;
  assign entry.token = token;
  assign walk = route.walk;
  assign walk_token = route.token;

  apl_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry         (entry),
      .route         (route),
      .root_maint    (root_maint),
      .short_a_maint (short_a_maint),
      .short_b_maint (short_b_maint),
      .node_maint    (node_maint),
      .inject        (inject),
      .scrub_interval(scrub_interval),
      .init_done     (init_done),
      .error         (error)
  );

  // Leave error injection idle
  assign inject.valid = 1'b0;
  assign inject.flip_count = '0;
  assign inject.lane = '0;
  assign inject.table_id = TableNone;
  assign inject.allocator = 1'b0;
  assign inject.addr = '0;

  // Flatten the maintenance ports by table id
  `define APL_WALK_TB_MAINT(port, id, addr_w, data_w) \
    assign port.req_valid = maint_req_valid[id]; \
    assign port.req_op = maint_req_op[id]; \
    assign port.req_addr = maint_req_addr[id][addr_w-1:0]; \
    assign port.req_data = maint_req_data[id][data_w-1:0]; \
    assign port.req_tag = MaintTagWidth'(id); \
    assign maint_req_ready[id] = port.req_ready; \
    assign maint_rsp_valid[id] = port.rsp_valid; \
    assign maint_rsp_op[id] = port.rsp_op; \
    assign maint_rsp_tag[id] = port.rsp_tag; \
    assign maint_rsp_data[id] = NodeWordWidth'(port.rsp_data); \
    assign maint_rsp_ecc[id] = port.rsp_ecc; \
    assign maint_staged[id] = port.staged; \
    assign maint_commit_done[id] = port.commit_done;

  `APL_WALK_TB_MAINT(root_maint, int'(TableRoot), RootAddrWidth, RootWordWidth)
  `APL_WALK_TB_MAINT(short_a_maint, int'(TableShortA), ShortAAddrWidth, ShortWordWidth)
  `APL_WALK_TB_MAINT(short_b_maint, int'(TableShortB), ShortBAddrWidth, ShortWordWidth)

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node
    `APL_WALK_TB_MAINT(node_maint[stage], int'(node_table(stage)), NodePtrWidth, NodeWordWidth)
  end

  `undef APL_WALK_TB_MAINT

  // Expose the bank slots
  assign bank_read[int'(TableRoot)] = u_walk.root_slot.read;
  assign bank_commit[int'(TableRoot)] = u_walk.root_slot.commit;
  assign bank_read[int'(TableShortA)] = u_walk.short_a_slot.read;
  assign bank_commit[int'(TableShortA)] = u_walk.short_a_slot.commit;
  assign bank_read[int'(TableShortB)] = u_walk.short_b_slot.read;
  assign bank_commit[int'(TableShortB)] = u_walk.short_b_slot.commit;

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_slot
    assign bank_read[int'(node_table(stage))]   = u_walk.gen_stage[stage].slot.read;
    assign bank_commit[int'(node_table(stage))] = u_walk.gen_stage[stage].slot.commit;
  end

endmodule
