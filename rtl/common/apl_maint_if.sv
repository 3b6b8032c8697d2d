// Bank maintenance port

interface apl_maint_if #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 8,
    parameter int unsigned SLICES = 1
);

  import apl_pkg::*;

  localparam int unsigned SliceIdWidth = width_of(SLICES);

  // Request
  // Without the input register a bank raises ready only in a cycle its lookup slot leaves free,
  // so the handshake is the grant. With it, the bank accepts a request whenever the register is
  // empty or granted in that cycle, and grants the request in a later free cycle.
  logic                              req_valid;
  logic                              req_ready;
  apl_maint_op_e                     req_op;
  logic          [       ADDR_W-1:0] req_addr;
  logic          [       DATA_W-1:0] req_data;
  logic          [MaintTagWidth-1:0] req_tag;
  // verilator lint_off UNUSEDSIGNAL
  // A bank of one slice ignores the slice index.
  logic          [ SliceIdWidth-1:0] req_slice;
  // verilator lint_on UNUSEDSIGNAL

  // Tie the slice index of a one-slice port, whose engine never drives it
  if (SLICES == 1) begin : gen_one_slice
    assign req_slice = '0;
  end

  // Response, in request order, for reads, writes and stages alike
  // It comes BankReadLatency cycles after the grant, or after the RAM write of a slice write, so
  // an engine must not count on a fixed latency from its handshake. At most MaintInFlight
  // requests wait on one port.
  logic                              rsp_valid;
  apl_maint_op_e                     rsp_op;
  logic          [MaintTagWidth-1:0] rsp_tag;
  logic          [       DATA_W-1:0] rsp_data;
  apl_ecc_e                          rsp_ecc;
  // verilator lint_off UNUSEDSIGNAL
  // Only engines that audit words of several lanes read the status per lane.
  apl_ecc_e      [   MaintLanes-1:0] rsp_lane_ecc;
  // verilator lint_on UNUSEDSIGNAL

  // Staged commit word, its write reported a cycle later
  logic                              staged;
  logic                              commit_done;

  modport engine(
      output req_valid,
      input req_ready,
      output req_op,
      output req_addr,
      output req_data,
      output req_tag,
      output req_slice,
      input rsp_valid,
      input rsp_op,
      input rsp_tag,
      input rsp_data,
      input rsp_ecc,
      input rsp_lane_ecc,
      input staged,
      input commit_done
  );
  modport bank(
      input req_valid,
      output req_ready,
      input req_op,
      input req_addr,
      input req_data,
      input req_tag,
      input req_slice,
      output rsp_valid,
      output rsp_op,
      output rsp_tag,
      output rsp_data,
      output rsp_ecc,
      output rsp_lane_ecc,
      output staged,
      output commit_done
  );

endinterface
