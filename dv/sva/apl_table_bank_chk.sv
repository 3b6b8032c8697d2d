// Table bank checker

module apl_table_bank_chk
  import apl_pkg::*;
#(
    parameter apl_table_t  TABLE_ID       = TableNone,
    parameter int unsigned SLICES         = 1,
    parameter bit          MAINT_REGISTER = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               slot_read,
    input logic                               slot_commit,
    input logic                               slot_reserve,
    input logic                               slot_double_error,
    input logic                               port_valid,
    input logic                               port_ready,
    input apl_maint_op_e                      port_op,
    input logic          [TableAddrWidth-1:0] port_addr,
    input logic                               req_valid,
    input logic                               req_ready,
    input apl_maint_op_e                      req_op,
    input logic          [TableAddrWidth-1:0] req_addr,
    input logic          [ MaintTagWidth-1:0] req_tag,
    input logic                               rsp_valid,
    input apl_maint_op_e                      rsp_op,
    input logic          [ MaintTagWidth-1:0] rsp_tag,
    input logic                               staged,
    input logic                               commit_done,
    input logic                               init_done,
    input logic                               init_write,
    input logic                               scrub_read,
    input logic                               scrub_write,
    input logic                               inject_valid,
    input logic          [               1:0] inject_flip_count,
    input logic          [               4:0] inject_lane,
    input apl_table_t                         inject_table,
    input logic                               inject_allocator,
    input logic          [TableAddrWidth-1:0] inject_addr,
    input logic                               inject_owned,
    input logic                               inject_done,
    input logic                               inject_skipped,
    input logic                               inject_read,
    input logic                               inject_write,
    input logic                               clearing,
    input logic                               maint_take,
    input logic                               merge_p1,
    input logic                               merge_write,
    input logic                               merge_store,
    input logic                               scrub_capture,
    input logic                               inject_capture
);

  typedef enum logic [1:0] {
    OwnerNone,
    OwnerMaint,
    OwnerInject,
    OwnerScrub
  } owner_e;


  logic                                                   slot_used;
  logic                                                   grant;
  logic          [                2:0]                    sweep_access;
  logic                                                   answer;
  logic          [  MaintTagWidth-1:0]                    answer_tag;
  apl_maint_op_e                                          answer_op;
  logic          [  MaintTagWidth-1:0]                    held_tag;
  apl_maint_op_e                                          held_op;
  logic          [ TableAddrWidth-1:0]                    staged_addr;
  owner_e                                                 owner;
  logic          [BankReadLatency-1:0]                    grant_delay;
  logic          [BankReadLatency-1:0][MaintTagWidth-1:0] tag_delay;
  apl_maint_op_e [BankReadLatency-1:0]                    op_delay;
  logic          [                1:0]                    inject_access;
  logic                                                   inject_open;
  logic                                                   inject_finished;
  logic                                                   wrote_q;
  logic          [                1:0]                    flip_count_q;
  logic          [                4:0]                    lane_q;
  apl_table_t                                             table_q;
  logic                                                   allocator_q;
  logic          [ TableAddrWidth-1:0]                    addr_q;

  // Hold every check until a reset has been seen
  // Random initial values can give a clock edge at time zero, before the testbench drives rst_n.
  bit                                                     reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign slot_used     = slot_read || slot_commit;
  assign grant         = req_valid && req_ready;
  assign sweep_access  = {init_write, scrub_read, scrub_write};
  assign inject_access = {inject_read, inject_write};
  assign inject_open   = inject_valid && inject_owned && !inject_done && !inject_finished;

  // Note a finished injection until its request falls
  always_ff @(posedge clk) begin
    if (!rst_n || !inject_valid) inject_finished <= 1'b0;
    else if (inject_done) inject_finished <= 1'b1;
  end

  // Keep the slot exclusive
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(slot_read && slot_commit))
  else $error("bank %0d: lookup read and commit in one cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_used |-> !grant)
  else $error("bank %0d: maintenance grant in a used slot", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !init_done |-> !req_ready)
  else $error("bank %0d: maintenance ready before init is done", TABLE_ID);

  assert property (@(posedge clk) !rst_n |-> !req_ready)
  else $error("bank %0d: maintenance ready in reset", TABLE_ID);

  // Reserve every read and commit a cycle ahead, and take each handshake as the grant
  if (!MAINT_REGISTER) begin : gen_reserve
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_used |-> $past(
        slot_reserve
    ))
    else $error("bank %0d: lookup read or commit without a reservation", TABLE_ID);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        slot_reserve
    ) |-> !port_ready)
    else $error("bank %0d: maintenance ready in a reserved cycle", TABLE_ID);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        port_valid && port_ready |-> grant)
    else $error("bank %0d: handshake not granted", TABLE_ID);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        port_valid && port_ready && staged && (port_op == MaintStage ||
        (SLICES > 1 && port_op == MaintWrite)) |-> port_op == MaintStage && port_addr == staged_addr)
    else
      $error(
          "bank %0d: word operation offered to another address while a word is staged", TABLE_ID
      );

    cover_reserved_idle :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        slot_reserve
    ) && !slot_used && port_valid);
  end

  // Commit only a staged word
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_commit |-> staged)
  else $error("bank %0d: commit with nothing staged", TABLE_ID);

  // Take the staged word only for a stage to its own address
  always_ff @(posedge clk) begin
    if (grant && req_op == MaintStage) staged_addr <= req_addr;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant && req_op == MaintStage && staged |-> req_addr == staged_addr)
  else $error("bank %0d: stage to another address while a word is staged", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grant && req_op == MaintWrite && SLICES > 1 |-> !staged)
  else $error("bank %0d: slice write while a word is staged", TABLE_ID);

  // Keep the port closed through a slice merge
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) merge_p1 || merge_write |-> !req_ready)
  else $error("bank %0d: maintenance ready during a slice merge", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(staged && merge_write))
  else $error("bank %0d: slice write pending while a word is staged", TABLE_ID);

  // Write the code-word register only for the unit that loaded it last
  always_ff @(posedge clk) begin
    if (!rst_n || clearing) owner <= OwnerNone;
    else if (maint_take) owner <= OwnerMaint;
    else if (inject_capture) owner <= OwnerInject;
    else if (scrub_capture) owner <= OwnerScrub;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_commit || merge_store |-> owner == OwnerMaint)
  else $error("bank %0d: staged or merged word written after another unit reloaded it", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inject_write |-> owner == OwnerInject)
  else $error("bank %0d: injection written back after another unit reloaded the word", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_write |-> owner == OwnerScrub)
  else $error("bank %0d: scrub written back after another unit reloaded the word", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_done == $past(
      slot_commit
  ))
  else $error("bank %0d: commit_done not in the cycle after the commit", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_commit |=> !staged)
  else $error("bank %0d: staged still set after the commit", TABLE_ID);

  // Delay each grant, or a slice write's RAM write, to its response cycle
  always_ff @(posedge clk) begin
    if (grant) begin
      held_tag <= req_tag;
      held_op  <= req_op;
    end
  end

  assign answer = (grant && !(SLICES > 1 && req_op == MaintWrite)) || merge_store;
  assign answer_tag = grant ? req_tag : held_tag;
  assign answer_op = grant ? req_op : held_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_delay <= '0;
    end else begin
      grant_delay <= {grant_delay[BankReadLatency-2:0], answer};
    end
    tag_delay <= {tag_delay[BankReadLatency-2:0], answer_tag};
    op_delay  <= {op_delay[BankReadLatency-2:0], answer_op};
  end

  // Answer a grant at the fixed latency, and a slice write as long after its RAM write
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rsp_valid == grant_delay[BankReadLatency-1])
  else
    $error("bank %0d: response not %0d cycles after its grant or write", TABLE_ID, BankReadLatency);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_valid |-> rsp_tag == tag_delay[BankReadLatency-1] &&
      rsp_op == op_delay[BankReadLatency-1])
  else $error("bank %0d: response tag or op differs from its request", TABLE_ID);

  // Keep the sweep out of used cycles
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |sweep_access |-> !slot_used && !grant)
  else $error("bank %0d: sweep access in a used cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) merge_store |-> !slot_used && !grant)
  else $error("bank %0d: slice write in a used cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(sweep_access))
  else $error("bank %0d: two sweep accesses in one cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) init_done |=> init_done)
  else $error("bank %0d: init_done dropped", TABLE_ID);

  // Keep injection out of used cycles and away from the sweep
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |inject_access |-> !slot_used && !grant)
  else $error("bank %0d: injection access in a used cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {sweep_access, inject_access, merge_store}
  ))
  else $error("bank %0d: injection and sweep access in one cycle", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |inject_access |-> init_done)
  else $error("bank %0d: injection access before init is done", TABLE_ID);

  // Hold the request to this bank until done
  always_ff @(posedge clk) begin
    flip_count_q <= inject_flip_count;
    lane_q       <= inject_lane;
    table_q      <= inject_table;
    allocator_q  <= inject_allocator;
    addr_q       <= inject_addr;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inject_open |=> inject_valid)
  else $error("bank %0d: injection request dropped before done", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      inject_open |=> inject_flip_count == flip_count_q && inject_lane == lane_q &&
      inject_table == table_q && inject_allocator == allocator_q && inject_addr == addr_q)
  else $error("bank %0d: injection request changed before done", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      inject_finished |-> !(|inject_access) && !inject_done)
  else $error("bank %0d: injection started again on a request already done", TABLE_ID);

  // Answer once, and skip only in the done cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inject_done |-> inject_valid)
  else $error("bank %0d: injection done without a request", TABLE_ID);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inject_skipped |-> inject_done)
  else $error("bank %0d: injection skipped outside the done cycle", TABLE_ID);

  // Report done right after the write-back, or skipped without one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote_q <= 1'b0;
    end else begin
      wrote_q <= inject_write;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wrote_q == (inject_done && !inject_skipped))
  else $error("bank %0d: injection done does not follow its write-back", TABLE_ID);

  // Cover a maintenance access meeting a lookup or a commit on the bank port
  cover_maint_meets_lookup :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) req_valid && slot_read);

  cover_maint_meets_commit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) req_valid && slot_commit);

  // Cover an uncorrectable lookup read in each table family
  logic [BankReadLatency-1:0] read_delay;
  logic                       lookup_double_error;

  always_ff @(posedge clk) begin
    if (!rst_n) read_delay <= '0;
    else read_delay <= {read_delay[BankReadLatency-2:0], slot_read};
  end

  assign lookup_double_error = read_delay[BankReadLatency-1] && slot_double_error;

  if (TABLE_ID <= TableShortB) begin : gen_root_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID <= TableNode14) begin : gen_node_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID == TableResult) begin : gen_result_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID <= TableHostWay1) begin : gen_host_way_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID == TableGroup) begin : gen_group_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID == TableBucket) begin : gen_bucket_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID == TableNextHop) begin : gen_next_hop_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID == TableRule) begin : gen_rule_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end else if (TABLE_ID <= TableAclBucket15) begin : gen_acl_bucket_family
    cover_double_error :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_double_error);
  end

endmodule
