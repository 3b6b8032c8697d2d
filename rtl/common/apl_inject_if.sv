// ECC error injection

interface apl_inject_if;

  import apl_pkg::*;

  localparam int unsigned FlipCountWidth = 2;
  localparam int unsigned LaneSelectWidth = 5;

  // Request, held at least until done and then low for at least one cycle
  logic                                valid;
  logic       [    FlipCountWidth-1:0] flip_count;
  logic       [   LaneSelectWidth-1:0] lane;
  apl_table_t                          table_id;
  logic                                allocator;
  logic       [    TableAddrWidth-1:0] addr;

  // Answer, from flops, with done one cycle long
  logic                                owned;
  logic                                done;
  logic                                skipped;

  // Cycles from valid to owned at this port, a constant of the target
  logic       [InjectLatencyWidth-1:0] owned_latency;

  modport source(
      output valid,
      output flip_count,
      output lane,
      output table_id,
      output allocator,
      output addr,
      input owned,
      input done,
      input skipped,
      input owned_latency
  );
  modport target(
      input valid,
      input flip_count,
      input lane,
      input table_id,
      input allocator,
      input addr,
      output owned,
      output done,
      output skipped,
      output owned_latency
  );

endinterface
