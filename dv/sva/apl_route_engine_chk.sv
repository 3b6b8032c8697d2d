// Route engine checker

module apl_route_engine_chk
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic command_valid,
    input logic command_ready,

    input logic            commit_free_valid,
    input logic            commit_free_ready,
    input apl_free_t       commit_free,
    input logic            commit_req_valid,
    input logic            commit_req_ready,
    input apl_table_t      commit_req_table,
    input logic            commit_req_unlinks,
    input logic            commit_req_last,
    input apl_completion_t commit_req_completion,

    input logic          [RouteBanks-1:0]                     bank_req_valid,
    input logic          [RouteBanks-1:0]                     bank_req_ready,
    input apl_maint_op_e [RouteBanks-1:0]                     bank_req_op,
    input logic          [RouteBanks-1:0]                     bank_rsp_valid,
    input apl_maint_op_e [RouteBanks-1:0]                     bank_rsp_op,
    input logic          [RouteBanks-1:0]                     bank_commit_done,
    input logic          [RouteBanks-1:0][RouteAddrWidth-1:0] bank_req_addr,

    input logic       [RouteAllocators-1:0]                     alloc_valid,
    input logic       [RouteAllocators-1:0]                     alloc_ready,
    input logic       [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_size,
    input logic       [RouteAllocators-1:0]                     alloc_reserve,
    input logic       [RouteAllocators-1:0]                     grant_valid,
    input apl_grant_e [RouteAllocators-1:0]                     grant_status,
    input logic       [RouteAllocators-1:0][RouteAddrWidth-1:0] grant_addr,
    input logic       [RouteAllocators-1:0]                     free_valid,
    input logic       [RouteAllocators-1:0]                     free_ready,
    input logic       [RouteAllocators-1:0][RouteAddrWidth-1:0] free_addr,
    input logic       [RouteAllocators-1:0][SizeClassWidth-1:0] free_size,

    // Anchor word staged for the commit a long-prefix step requests
    input logic anchor_staged,

    input logic                                           restoring,
    input logic                                           restore,
    input logic [RouteAllocators-1:0][RouteAddrWidth-1:0] old_addr,
    input logic [RouteAllocators-1:0][SizeClassWidth-1:0] old_class
);

  localparam int unsigned CountWidth = 8;

  logic                                           command_accept;
  logic                                           request_fire;
  logic                                           table_commit;
  logic                                           route_commit;
  logic [     RouteBanks-1:0]                     bank_grant;
  logic [     RouteBanks-1:0]                     write_grant;
  logic [     RouteBanks-1:0]                     stage_grant;
  logic [     RouteBanks-1:0]                     update_response;
  logic [     RouteBanks-1:0]                     update_waiting;
  logic [     RouteBanks-1:0]                     read_response;
  logic [     CountWidth-1:0]                     updates_open;
  logic [     CountWidth-1:0]                     writes;
  logic [     CountWidth-1:0]                     stages;
  logic [    BankIdWidth-1:0]                     stage_bank;
  logic                                           committed;
  logic                                           awaiting;
  logic [    BankIdWidth-1:0]                     awaiting_bank;

  logic [RouteAllocators-1:0]                     held;
  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] held_base;
  logic [RouteAllocators-1:0][SizeClassWidth-1:0] held_class;
  logic [RouteAllocators-1:0][SizeClassWidth-1:0] asked_class;
  logic [RouteAllocators-1:0]                     write_inside;
  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] write_addr;
  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] piece_addr;
  logic                                           first_committed;

  default clocking @(posedge clk);
  endclocking

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  default disable iff (!rst_n || $time == 0);

  assign command_accept = command_valid && command_ready;
  assign request_fire = commit_req_valid && commit_req_ready;
  assign table_commit = commit_req_table != TableNone;

  // Host and anchor commits stage their word on their own ports, which the host update checker
  // follows
  assign route_commit = table_commit && (commit_req_table <= TableResult ||
      (ExtensionPresent && commit_req_table >= TableExt2 && commit_req_table <= TableExt16));

  // Classify the bank traffic
  always_comb begin
    for (int bank = 0; bank < RouteBanks; bank++) begin
      bank_grant[bank] = bank_req_valid[bank] && bank_req_ready[bank];
      write_grant[bank] = bank_grant[bank] && bank_req_op[bank] == MaintWrite;
      stage_grant[bank] = bank_grant[bank] && bank_req_op[bank] == MaintStage;
      update_waiting[bank] = bank_req_valid[bank] && bank_req_op[bank] != MaintRead;
      update_response[bank] = bank_rsp_valid[bank] && bank_rsp_op[bank] != MaintRead;
      read_response[bank] = bank_rsp_valid[bank] && bank_rsp_op[bank] == MaintRead;
    end
  end

  // Count writes and stages until their acknowledgements
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      updates_open <= '0;
    end else begin
      updates_open <= updates_open + CountWidth'($countones(write_grant | stage_grant)) -
          CountWidth'($countones(update_response));
    end
  end

  // Track each command from its acceptance to its commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= 1'b1;
      awaiting <= 1'b0;
      writes <= '0;
      stages <= '0;
    end else begin
      if (command_accept || (request_fire && !commit_req_last)) begin
        committed <= 1'b0;
        writes <= '0;
        stages <= '0;
      end else begin
        writes <= writes + CountWidth'($countones(write_grant));
        stages <= stages + CountWidth'($countones(stage_grant));
      end
      if (request_fire && commit_req_last) committed <= 1'b1;
      if (request_fire && route_commit) begin
        awaiting <= 1'b1;
        awaiting_bank <= table_bank(commit_req_table);
      end else if (awaiting && bank_commit_done[awaiting_bank]) begin
        awaiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < RouteBanks; bank++) begin
      if (stage_grant[bank]) stage_bank <= BankIdWidth'(bank);
    end
  end

  // Note a restore between the two commits of a delete
  always_ff @(posedge clk) begin
    if (!rst_n || command_accept) begin
      first_committed <= 1'b0;
    end else if (request_fire && !commit_req_last) begin
      first_committed <= 1'b1;
    end
  end

  // Take no command in reset
  assert property (disable iff ($time == 0) !rst_n |-> !command_ready)
  else $error("route engine: command ready in reset");

  // Commit only after every write and stage is acknowledged
  assert property (commit_req_valid && table_commit |-> updates_open == '0 && update_waiting == '0)
  else $error("route engine: commit requested with a write not yet acknowledged");

  // Commit exactly once per command, at the staged word
  assert property (request_fire |-> !committed)
  else $error("route engine: second commit request in one command");

  assert property (command_accept |-> committed && !awaiting)
  else $error("route engine: command accepted before the last one committed");

  assert property ((|stage_grant) |-> stages == '0 && $countones(stage_grant) == 1)
  else $error("route engine: second commit word staged in one command");

  assert property (request_fire && route_commit |-> stages == CountWidth'(1) &&
      commit_req_table == bank_table(
      stage_bank
  ))
  else $error("route engine: commit request without its staged word");

  assert property (request_fire && !table_commit |-> stages == '0 && writes == '0 &&
      !commit_req_unlinks)
  else $error("route engine: a command that commits nothing has written a bank");

  assert property (request_fire && !table_commit |-> commit_req_completion.status != StatusOk ||
      commit_req_completion.opcode == OpAuditRead)
  else $error("route engine: a command that should commit completed with OK and no commit");

  assert property (request_fire && table_commit |-> commit_req_completion.status == StatusOk)
  else $error("route engine: a failed command requests a table commit");

  // Request an anchor commit only over the word the anchor update has staged
  assert property (request_fire && (commit_req_table == TableAnchorWay0 ||
      commit_req_table == TableAnchorWay1 || commit_req_table == TableAnchorStash) &&
      commit_req_completion.opcode != OpAuditWrite && commit_req_completion.opcode != OpAuditRepair
      |-> anchor_staged)
  else $error("route engine: anchor commit requested with no staged anchor word");

  // Frees are filed only ahead of a table commit, and a restore files them with its second
  assert property (commit_free_valid |-> !committed)
  else $error("route engine: free filed outside a command");

  assert property (commit_free_valid && restoring |-> first_committed)
  else $error("route engine: free filed with the first commit of a restore");

  assert property (request_fire && !commit_req_last |-> table_commit && commit_req_unlinks &&
      commit_req_completion.status == StatusOk)
  else $error("route engine: first commit of a restore does not advance the epoch");

  assert property (restore |-> first_committed && !awaiting)
  else $error("route engine: restore before the first commit was written");

  // Keep track of the blocks granted to this command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int index = 0; index < RouteAllocators; index++) begin
        if (command_accept) begin
          held[index] <= 1'b0;
        end else if (grant_valid[index] && grant_status[index] == GrantOk) begin
          held[index] <= 1'b1;
          held_base[index] <= grant_addr[index];
          held_class[index] <= asked_class[index];
        end else if (restore && held[index]) begin
          held_base[index]  <= old_addr[index];
          held_class[index] <= old_class[index];
        end else if (free_valid[index] && free_ready[index]) begin
          if (free_addr[index] == held_base[index]) held[index] <= 1'b0;
          else held_class[index] <= held_class[index] - 1'b1;
        end
        if (alloc_valid[index] && alloc_ready[index]) asked_class[index] <= alloc_size[index];
      end
    end
  end

  // Write only into blocks granted to this command
  // The staged commit word and an in-place replace are stages, not writes, so they may land
  // on any live word.
  always_comb begin
    for (int index = 0; index < RouteAllocators; index++) begin
      write_addr[index] = bank_req_addr[BankNode1+index];
    end
    for (int index = 0; index < RouteAllocators; index++) begin
      piece_addr[index] = held_base[index] + (RouteAddrWidth'(1) << (held_class[index] - 1'b1));
    end
    for (int index = 0; index < RouteAllocators; index++) begin
      write_inside[index] = held[index] && write_addr[index] >= held_base[index] &&
          (write_addr[index] - held_base[index]) < (RouteAddrWidth'(1) << held_class[index]);
    end
  end

  for (genvar index = 0; index < RouteAllocators; index++) begin : gen_allocator
    assert property (write_grant[BankNode1+index] |-> write_inside[index])
    else
      $error(
          "route engine: write to table %0d outside the blocks of this command", BankNode1 + index
      );

    assert property (free_valid[index] |-> held[index] && ((free_addr[index] == held_base[index] &&
        free_size[index] == held_class[index]) || (first_committed &&
        free_addr[index] == piece_addr[index] && free_size[index] == held_class[index] - 1'b1)))
    else $error("route engine: allocator %0d given back a block it did not grant", index);

    assert property (alloc_valid[index] |-> !held[index])
    else $error("route engine: second block asked of allocator %0d", index);

    apl_handshake_chk #(
        .WIDTH(SizeClassWidth + 1)
    ) u_alloc_handshake_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(alloc_valid[index]),
        .ready(alloc_ready[index]),
        .data ({alloc_size[index], alloc_reserve[index]})
    );

    apl_handshake_chk #(
        .WIDTH(RouteAddrWidth + SizeClassWidth)
    ) u_free_handshake_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(free_valid[index]),
        .ready(free_ready[index]),
        .data ({free_addr[index], free_size[index]})
    );
  end

  assert property ((write_grant[BankRoot] || write_grant[BankShortA] || write_grant[BankShortB]) == 1'b0)
  else $error("route engine: plain write to a root or short word");

  // Read responses arrive from one bank at a time
  assert property ($onehot0(read_response))
  else $error("route engine: read responses from two banks in one cycle");

  // Hold the commit interface stable
  apl_handshake_chk #(
      .WIDTH($bits(apl_free_t))
  ) u_commit_free_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(commit_free_valid),
      .ready(commit_free_ready),
      .data (commit_free)
  );

  apl_handshake_chk #(
      .WIDTH($bits(apl_table_t) + 1 + $bits(apl_completion_t))
  ) u_commit_request_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(commit_req_valid),
      .ready(commit_req_ready),
      .data ({commit_req_table, commit_req_unlinks, commit_req_completion})
  );

endmodule
