// Route update engine

module apl_route_engine
  import apl_pkg::*;
  import apl_walk_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    apl_command_if.engine command,
    apl_commit_if.engine  commit,

    apl_maint_if.engine root_maint,
    apl_maint_if.engine short_a_maint,
    apl_maint_if.engine short_b_maint,
    apl_maint_if.engine node_maint   [1:Stages],
    apl_maint_if.engine result_maint,
    apl_maint_if.engine host_way_maint  [2],
    apl_maint_if.engine host_stash_maint,
    apl_maint_if.engine anchor_way_maint  [2],
    apl_maint_if.engine anchor_stash_maint,
    apl_maint_if.engine ext_maint  [ExtFirstStage:ExtLastStage],

    apl_alloc_if.client node_alloc[1:Stages],
    apl_alloc_if.client result_alloc,
    apl_alloc_if.client ext_alloc[ExtFirstStage:ExtLastStage],

    // Frees of the route allocators not yet back in their allocator
    input logic [RouteAllocators-1:0] frees_pending
);

  apl_route_command_t                                           decoded;

  // Bank ports
  logic               [     RouteBanks-1:0]                     next_valid;
  logic               [     RouteBanks-1:0]                     next_ready;
  apl_maint_op_e      [     RouteBanks-1:0]                     next_op;
  logic               [     RouteBanks-1:0][RouteAddrWidth-1:0] next_addr;
  logic               [     RouteBanks-1:0][     WordWidth-1:0] next_data;
  logic               [     RouteBanks-1:0][ MaintTagWidth-1:0] next_tag;
  logic               [     RouteBanks-1:0]                     rsp_valid;
  apl_maint_op_e      [     RouteBanks-1:0]                     rsp_op;
  logic               [     RouteBanks-1:0][ MaintTagWidth-1:0] rsp_tag;
  logic               [     RouteBanks-1:0][     WordWidth-1:0] rsp_data;
  apl_ecc_e           [     RouteBanks-1:0]                     rsp_ecc;
  logic               [     RouteBanks-1:0]                     port_idle;
  logic               [     RouteBanks-1:0]                     staged;
  logic               [     RouteBanks-1:0]                     commit_done;
  // verilator lint_off UNUSEDSIGNAL
  // The bank requests are gathered for the engine's checker.
  logic               [     RouteBanks-1:0]                     bank_req_valid;
  logic               [     RouteBanks-1:0]                     bank_req_ready;
  apl_maint_op_e      [     RouteBanks-1:0]                     bank_req_op;
  logic               [     RouteBanks-1:0][RouteAddrWidth-1:0] bank_req_addr;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                         read_valid;
  logic               [  MaintTagWidth-1:0]                     read_tag;
  logic               [      WordWidth-1:0]                     read_data;
  apl_ecc_e                                                     read_ecc;
  logic                                                         quiet;

  // Path reader
  logic                                                         path_start;
  logic                                                         path_done;
  logic                                                         path_ecc;
  logic               [      WordWidth-1:0]                     path_word;
  apl_ecc_e                                                     path_word_ecc;
  logic                                                         path_valid;
  logic                                                         path_taken;
  logic               [    BankIdWidth-1:0]                     path_bank;
  logic               [ RouteAddrWidth-1:0]                     path_addr;
  logic               [     LevelWidth-1:0]                     depth;
  apl_root_word_t                                               root_word;
  apl_short_word_t                                              short_word;
  apl_node_word_t                                               node_word            [1:TrieLevels];
  logic               [   NodePtrWidth-1:0]                     node_addr            [1:TrieLevels];

  // Planner, or the pair build of a new trie, whose outputs take the planner's place
  logic                                                         plan_start;
  logic                                                         plan_done;
  logic                                                         exists;
  logic                                                         not_found;
  logic                                                         stage_only;
  logic               [RouteAllocators-1:0]                     plan_alloc_need;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] plan_alloc_class;
  logic               [RouteAllocators-1:0]                     plan_unlink_need;
  logic                                                         plan_copy_need;
  logic               [RouteAllocators-1:0]                     plan_single_need;
  logic               [RouteAllocators-1:0][     WordWidth-1:0] plan_single_data;
  logic               [    BankIdWidth-1:0]                     plan_commit_bank;
  logic               [      WordWidth-1:0]                     plan_commit_word;
  logic                                                         plan_commit_clear;
  logic                                                         pair_start;
  logic                                                         pair_done;
  logic                                                         pairing;
  logic                                                         collapse_start;
  logic                                                         collapse_done;
  logic                                                         collapse;
  logic                                                         collapse_ecc;
  logic                                                         collapsing;
  apl_anchor_inline_t                                           remaining;
  logic                                                         collapse_read_valid;
  logic               [    BankIdWidth-1:0]                     collapse_read_bank;
  logic               [ RouteAddrWidth-1:0]                     collapse_read_addr;
  logic               [RouteAllocators-1:0]                     collapse_path_need;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] collapse_path_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] collapse_path_class;
  logic               [RouteAllocators-1:0]                     other_need;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] other_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] other_class;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] plan_unlink_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] plan_unlink_class;
  logic                                                         read_valid_any;
  logic               [    BankIdWidth-1:0]                     read_bank_any;
  logic               [ RouteAddrWidth-1:0]                     read_addr_any;
  logic               [RouteAllocators-1:0]                     pair_alloc_need;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] pair_alloc_class;
  logic               [RouteAllocators-1:0]                     pair_single_need;
  logic               [RouteAllocators-1:0]                     pair_single_second;
  logic               [RouteAllocators-1:0][     WordWidth-1:0] pair_single_data;
  logic               [RouteAllocators-1:0][     WordWidth-1:0] pair_upper_data;
  logic               [      WordWidth-1:0]                     pair_commit_word;
  logic               [RouteAllocators-1:0]                     alloc_need;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_class;
  logic               [RouteAllocators-1:0]                     unlink_need;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] unlink_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] unlink_class;
  logic                                                         copy_need;
  logic               [    BankIdWidth-1:0]                     copy_bank;
  logic               [ RouteAddrWidth-1:0]                     copy_base;
  logic               [ CopyCountWidth-1:0]                     copy_count;
  logic               [ CopyIndexWidth-1:0]                     copy_position;
  logic                                                         copy_insert;
  logic               [ RouteAddrWidth-1:0]                     copy_new_base;
  logic               [      WordWidth-1:0]                     copy_value;
  logic               [RouteAllocators-1:0]                     single_need;
  logic               [RouteAllocators-1:0]                     single_second;
  logic               [RouteAllocators-1:0][     WordWidth-1:0] single_data;
  logic               [RouteAllocators-1:0][     WordWidth-1:0] single_upper_data;
  logic               [    BankIdWidth-1:0]                     commit_bank;
  logic               [ RouteAddrWidth-1:0]                     commit_addr;
  logic               [      WordWidth-1:0]                     commit_word;
  logic                                                         commit_clear;

  // Copier
  logic                                                         read_start;
  logic                                                         read_done;
  logic                                                         copy_ecc;
  logic                                                         write_start;
  logic                                                         write_done;
  logic                                                         copy_valid;
  logic                                                         copy_taken;
  logic               [    BankIdWidth-1:0]                     copy_port;
  apl_maint_op_e                                                copy_op;
  logic               [ RouteAddrWidth-1:0]                     copy_addr;
  logic               [      WordWidth-1:0]                     copy_data;
  logic               [  MaintTagWidth-1:0]                     copy_tag;

  // Allocation and single writes
  logic                                                         alloc_start;
  logic                                                         alloc_done;
  logic                                                         alloc_failed;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] alloc_addr;
  logic                                                         reserve_used;
  logic                                                         restore;
  logic                                                         trimming;
  logic               [RouteAllocators-1:0]                     restored;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] fresh_addr;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] file_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] file_class;
  logic               [RouteAllocators-1:0]                     single_valid;
  logic               [RouteAllocators-1:0]                     single_taken;
  logic               [RouteAllocators-1:0]                     single_upper;
  logic                                                         stage_valid;
  logic                                                         stage_taken;

  logic               [RouteAllocators-1:0]                     alloc_valid;
  logic               [RouteAllocators-1:0]                     alloc_ready;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] alloc_size;
  logic               [RouteAllocators-1:0]                     alloc_reserve;
  logic               [RouteAllocators-1:0]                     grant_valid;
  apl_grant_e         [RouteAllocators-1:0]                     grant_status;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] grant_addr;
  logic               [RouteAllocators-1:0]                     grant_reserve;
  logic               [RouteAllocators-1:0]                     free_valid;
  logic               [RouteAllocators-1:0]                     free_ready;
  logic               [RouteAllocators-1:0][RouteAddrWidth-1:0] free_addr;
  logic               [RouteAllocators-1:0][SizeClassWidth-1:0] free_size;

  // Host table commands
  logic                                                         host_start;
  apl_host_command_t                                            host_command;
  logic                                                         host_done;
  logic                                                         host_finish_valid;
  logic                                                         host_finish_ready;
  apl_table_t                                                   host_finish_table;
  apl_status_e                                                  host_finish_status;
  apl_ecc_e                                                     host_finish_ecc;
  logic               [       LaneBits-1:0]                     host_finish_data;

  // Anchor table commands and steps
  logic                                                         anchor_start;
  logic                                                         anchor_done;
  logic                                                         anchor_finish_valid;
  logic                                                         anchor_finish_ready;
  apl_table_t                                                   anchor_finish_table;
  apl_status_e                                                  anchor_finish_status;
  apl_ecc_e                                                     anchor_finish_ecc;
  logic               [       LaneBits-1:0]                     anchor_finish_data;
  logic                                                         anchor_held;
  apl_status_e                                                  anchor_status;
  logic                                                         anchor_found;
  apl_anchor_entry_t                                            anchor_found_entry;
  logic                                                         anchor_sample;
  apl_anchor_step_e                                             anchor_step;
  apl_status_e                                                  anchor_step_status;
  apl_anchor_entry_t                                            anchor_step_entry;
  apl_anchor_entry_t                                            anchor_commit_entry;
  logic                                                         anchor_action_valid;
  apl_host_action_e                                             anchor_action;
  apl_anchor_entry_t                                            anchor_action_entry;
  logic                                                         anchor_staged;
  apl_table_t                                                   anchor_staged_table;
  logic                                                         anchor_committed;

  // Command control
  apl_route_control u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .command             (command),
      .commit              (commit),
      .decoded             (decoded),
      .path_start          (path_start),
      .path_done           (path_done),
      .path_ecc            (path_ecc),
      .path_word           (path_word),
      .path_word_ecc       (path_word_ecc),
      .plan_start          (plan_start),
      .plan_done           (plan_done),
      .exists              (exists),
      .not_found           (not_found),
      .stage_only          (stage_only),
      .copy_need           (copy_need),
      .single_need         (single_need),
      .unlink_need         (unlink_need),
      .unlink_addr         (file_addr),
      .unlink_class        (file_class),
      .collapse_start      (collapse_start),
      .collapse_done       (collapse_done),
      .collapse            (collapse),
      .collapse_ecc        (collapse_ecc),
      .collapsing          (collapsing),
      .other_need          (other_need),
      .other_addr          (other_addr),
      .other_class         (other_class),
      .commit_bank         (commit_bank),
      .single_second       (single_second),
      .read_start          (read_start),
      .read_done           (read_done),
      .copy_ecc            (copy_ecc),
      .write_start         (write_start),
      .write_done          (write_done),
      .alloc_start         (alloc_start),
      .alloc_done          (alloc_done),
      .alloc_failed        (alloc_failed),
      .reserve_used        (reserve_used),
      .restore             (restore),
      .trimming            (trimming),
      .frees_pending       (frees_pending),
      .single_valid        (single_valid),
      .single_taken        (single_taken),
      .single_upper        (single_upper),
      .stage_valid         (stage_valid),
      .stage_taken         (stage_taken),
      .staged              (staged),
      .commit_done         (commit_done),
      .quiet               (quiet),
      .host_start          (host_start),
      .host_command        (host_command),
      .host_done           (host_done),
      .host_finish_valid   (host_finish_valid),
      .host_finish_ready   (host_finish_ready),
      .host_finish_table   (host_finish_table),
      .host_finish_status  (host_finish_status),
      .host_finish_ecc     (host_finish_ecc),
      .host_finish_data    (host_finish_data),
      .anchor_start        (anchor_start),
      .anchor_done         (anchor_done),
      .anchor_finish_valid (anchor_finish_valid),
      .anchor_finish_ready (anchor_finish_ready),
      .anchor_finish_table (anchor_finish_table),
      .anchor_finish_status(anchor_finish_status),
      .anchor_finish_ecc   (anchor_finish_ecc),
      .anchor_finish_data  (anchor_finish_data),
      .anchor_held         (anchor_held),
      .anchor_status       (anchor_status),
      .anchor_sample       (anchor_sample),
      .anchor_step         (anchor_step),
      .anchor_step_status  (anchor_step_status),
      .anchor_step_entry   (anchor_step_entry),
      .anchor_commit_entry (anchor_commit_entry),
      .anchor_action_valid (anchor_action_valid),
      .anchor_action       (anchor_action),
      .anchor_action_entry (anchor_action_entry),
      .anchor_staged       (anchor_staged),
      .anchor_staged_table (anchor_staged_table),
      .anchor_committed    (anchor_committed),
      .pair_start          (pair_start),
      .pair_done           (pair_done),
      .pairing             (pairing)
  );

  // Update the host table
  apl_host_update u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (host_start),
      .command      (host_command),
      .done         (host_done),
      .finish_valid (host_finish_valid),
      .finish_ready (host_finish_ready),
      .finish_table (host_finish_table),
      .finish_status(host_finish_status),
      .finish_ecc   (host_finish_ecc),
      .finish_data  (host_finish_data),
      // verilator lint_off PINCONNECTEMPTY
      // The host table decides each step itself.
      .held         (),
      .held_status  (),
      .found        (),
      .found_entry  (),
      .staged_valid (),
      .staged_table (),
      // verilator lint_on PINCONNECTEMPTY
      .action_valid (1'b0),
      .action       (HostRelease),
      .action_entry ('0),
      .way_maint    (host_way_maint),
      .stash_maint  (host_stash_maint)
  );

  // Update the anchor table, a step at a time
  if (ExtensionPresent) begin : gen_anchor
    logic [$bits(apl_anchor_entry_t)-1:0] found_entry;
    logic                                 finish_leaving;

    apl_host_update #(
        .ENTRY_W    ($bits(apl_anchor_entry_t)),
        .KEY_LSB    (AnchorPayloadWidth),
        .ADDR_W     (AnchorKeyWidth),
        .BUCKETS    (AnchorBuckets),
        .TABLE_WAY0 (TableAnchorWay0),
        .TABLE_WAY1 (TableAnchorWay1),
        .TABLE_STASH(TableAnchorStash),
        .HOLD       (1'b1),
        .CLEAR_VALID(1'b1)
    ) u_anchor (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (anchor_start),
        .command      (host_command),
        .done         (anchor_done),
        .finish_valid (anchor_finish_valid),
        .finish_ready (anchor_finish_ready),
        .finish_table (anchor_finish_table),
        .finish_status(anchor_finish_status),
        .finish_ecc   (anchor_finish_ecc),
        .finish_data  (anchor_finish_data),
        .held         (anchor_held),
        .held_status  (anchor_status),
        .found        (anchor_found),
        .found_entry  (found_entry),
        .action_valid (anchor_action_valid),
        .action       (anchor_action),
        .action_entry (anchor_action_entry),
        .staged_valid (anchor_staged),
        .staged_table (anchor_staged_table),
        .way_maint    (anchor_way_maint),
        .stash_maint  (anchor_stash_maint)
    );

    assign anchor_found_entry = apl_anchor_entry_t'(found_entry);

    // Note the commit token reaching the staged anchor word, which ends the staged state
    assign finish_leaving = anchor_staged && (anchor_staged_table == TableAnchorStash ?
        anchor_stash_maint.commit_done : anchor_staged_table == TableAnchorWay1 ?
        anchor_way_maint[1].commit_done : anchor_way_maint[0].commit_done);
    assign anchor_committed = finish_leaving;

    // Choose the anchor step and build its entries
    apl_route_anchor u_anchor_step (
        .clk          (clk),
        .sample       (anchor_sample),
        .command      (decoded),
        .found        (anchor_found),
        .found_entry  (anchor_found_entry),
        .lookup_status(anchor_status),
        .commit_word  (commit_word),
        .commit_clear (commit_clear),
        .collapsing   (collapsing),
        .remaining    (remaining),
        .step         (anchor_step),
        .status       (anchor_step_status),
        .step_entry   (anchor_step_entry),
        .commit_entry (anchor_commit_entry)
    );

    // Build a trie from an inline anchor and a second prefix
    apl_route_pair u_pair (
        .clk              (clk),
        .rst_n            (rst_n),
        .start            (pair_start),
        .command          (decoded),
        .inline_entry     (anchor_found_entry),
        .done             (pair_done),
        .alloc_addr       (alloc_addr),
        .alloc_need       (pair_alloc_need),
        .alloc_class      (pair_alloc_class),
        .single_need      (pair_single_need),
        .single_second    (pair_single_second),
        .single_data      (pair_single_data),
        .single_upper_data(pair_upper_data),
        .commit_word      (pair_commit_word)
    );

    // Reduce a trie left with one prefix to inline form
    apl_route_collapse u_collapse (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (collapse_start),
        .command       (decoded),
        .node_word     (node_word),
        .read_valid    (collapse_read_valid),
        .read_taken    (path_taken),
        .read_bank     (collapse_read_bank),
        .read_addr     (collapse_read_addr),
        .response_valid(read_valid),
        .response_tag  (read_tag),
        .response_data (read_data),
        .response_ecc  (read_ecc),
        .done          (collapse_done),
        .collapse      (collapse),
        .ecc_error     (collapse_ecc),
        .remaining     (remaining),
        .path_need     (collapse_path_need),
        .path_addr     (collapse_path_addr),
        .path_class    (collapse_path_class),
        .other_need    (other_need),
        .other_addr    (other_addr),
        .other_class   (other_class)
    );
  end else begin : gen_no_anchor
    // verilator lint_off UNUSEDSIGNAL
    // Without the extension no command takes an anchor step and the anchor ports stay closed.
    logic unused_steps;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_steps = ^{      pair_start,
      anchor_sample,
      collapse_start,
      remaining,
      commit_clear,
      anchor_start,
      anchor_finish_ready,
      anchor_found,
      anchor_found_entry,
      anchor_action_valid,
      anchor_action,
      anchor_action_entry,
      anchor_way_maint[0].req_ready,
      anchor_way_maint[0].rsp_valid,
      anchor_way_maint[0].rsp_op,
      anchor_way_maint[0].rsp_tag,
      anchor_way_maint[0].rsp_data,
      anchor_way_maint[0].rsp_ecc,
      anchor_way_maint[0].staged,
      anchor_way_maint[0].commit_done,
      anchor_way_maint[1].req_ready,
      anchor_way_maint[1].rsp_valid,
      anchor_way_maint[1].rsp_op,
      anchor_way_maint[1].rsp_tag,
      anchor_way_maint[1].rsp_data,
      anchor_way_maint[1].rsp_ecc,
      anchor_way_maint[1].staged,
      anchor_way_maint[1].commit_done,
      anchor_stash_maint.req_ready,
      anchor_stash_maint.rsp_valid,
      anchor_stash_maint.rsp_op,
      anchor_stash_maint.rsp_tag,
      anchor_stash_maint.rsp_data,
      anchor_stash_maint.rsp_ecc,
      anchor_stash_maint.staged,
      anchor_stash_maint.commit_done
    };

    for (genvar way = 0; way < 2; way++) begin : gen_way
      assign anchor_way_maint[way].req_valid = 1'b0;
      assign anchor_way_maint[way].req_op = MaintRead;
      assign anchor_way_maint[way].req_addr = '0;
      assign anchor_way_maint[way].req_data = '0;
      assign anchor_way_maint[way].req_tag = '0;
    end

    assign anchor_stash_maint.req_valid = 1'b0;
    assign anchor_stash_maint.req_op = MaintRead;
    assign anchor_stash_maint.req_addr = '0;
    assign anchor_stash_maint.req_data = '0;
    assign anchor_stash_maint.req_tag = '0;

    assign anchor_done = 1'b0;
    assign anchor_finish_valid = 1'b0;
    assign anchor_finish_table = TableNone;
    assign anchor_finish_status = StatusOk;
    assign anchor_finish_ecc = EccClean;
    assign anchor_finish_data = '0;
    assign anchor_held = 1'b0;
    assign anchor_status = StatusOk;
    assign anchor_found = 1'b0;
    assign anchor_found_entry = '0;
    assign anchor_staged = 1'b0;
    assign anchor_staged_table = TableNone;
    assign anchor_committed = 1'b0;
    assign anchor_step = StepReport;
    assign anchor_step_status = StatusUnsupportedLength;
    assign anchor_step_entry = '0;
    assign anchor_commit_entry = '0;
    assign pair_done = 1'b0;
    assign pair_alloc_need = '0;
    assign pair_alloc_class = '0;
    assign pair_single_need = '0;
    assign pair_single_second = '0;
    assign pair_single_data = '0;
    assign pair_upper_data = '0;
    assign pair_commit_word = '0;
    assign collapse_done = 1'b0;
    assign collapse = 1'b0;
    assign collapse_ecc = 1'b0;
    assign remaining = '0;
    assign collapse_read_valid = 1'b0;
    assign collapse_read_bank = '0;
    assign collapse_read_addr = '0;
    assign collapse_path_need = '0;
    assign collapse_path_addr = '0;
    assign collapse_path_class = '0;
    assign other_need = '0;
    assign other_addr = '0;
    assign other_class = '0;
  end

  // Read the path
  apl_route_path u_path (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (path_start),
      .first_node(anchor_node(anchor_found_entry.payload)),
      .command   (decoded),
      .path_valid(path_valid),
      .path_taken(path_taken),
      .path_bank (path_bank),
      .path_addr (path_addr),
      .read_valid(read_valid),
      .read_tag  (read_tag),
      .read_data (read_data),
      .read_ecc  (read_ecc),
      .done      (path_done),
      .ecc_error (path_ecc),
      .word      (path_word),
      .word_ecc  (path_word_ecc),
      .depth     (depth),
      .root_word (root_word),
      .short_word(short_word),
      .node_word (node_word),
      .node_addr (node_addr)
  );

  // Share the one-at-a-time read channel with the reduction, which runs once the path is read
  assign read_valid_any = path_valid || collapse_read_valid;
  assign read_bank_any  = path_valid ? path_bank : collapse_read_bank;
  assign read_addr_any  = path_valid ? path_addr : collapse_read_addr;

  // Plan the change
  apl_route_plan u_plan (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (plan_start),
      .command      (decoded),
      .depth        (depth),
      .root_word    (root_word),
      .short_word   (short_word),
      .node_word    (node_word),
      .node_addr    (node_addr),
      .alloc_addr   (alloc_addr),
      .done         (plan_done),
      .exists       (exists),
      .not_found    (not_found),
      .stage_only   (stage_only),
      .alloc_need   (plan_alloc_need),
      .alloc_class  (plan_alloc_class),
      .unlink_need  (plan_unlink_need),
      .unlink_addr  (plan_unlink_addr),
      .unlink_class (plan_unlink_class),
      .copy_need    (plan_copy_need),
      .copy_bank    (copy_bank),
      .copy_base    (copy_base),
      .copy_count   (copy_count),
      .copy_position(copy_position),
      .copy_insert  (copy_insert),
      .copy_new_base(copy_new_base),
      .copy_value   (copy_value),
      .single_need  (plan_single_need),
      .single_data  (plan_single_data),
      .commit_bank  (plan_commit_bank),
      .commit_addr  (commit_addr),
      .commit_word  (plan_commit_word),
      .commit_clear (plan_commit_clear)
  );

  // Take the pair build's or the reduction's plan in place of the planner's
  always_comb begin
    unlink_addr  = plan_unlink_addr;
    unlink_class = plan_unlink_class;
    if (collapsing) begin
      alloc_need = '0;
      alloc_class = '0;
      unlink_need = collapse_path_need;
      unlink_addr = collapse_path_addr;
      unlink_class = collapse_path_class;
      copy_need = 1'b0;
      single_need = '0;
      single_second = '0;
      single_data = '0;
      single_upper_data = '0;
      commit_bank = BankIdWidth'(BankAnchor);
      commit_word = plan_commit_word;
      commit_clear = 1'b0;
    end else if (pairing) begin
      alloc_need = pair_alloc_need;
      alloc_class = pair_alloc_class;
      unlink_need = '0;
      copy_need = 1'b0;
      single_need = pair_single_need;
      single_second = pair_single_second;
      single_data = pair_single_data;
      single_upper_data = pair_upper_data;
      commit_bank = BankIdWidth'(BankAnchor);
      commit_word = pair_commit_word;
      commit_clear = 1'b0;
    end else begin
      alloc_need = plan_alloc_need;
      alloc_class = plan_alloc_class;
      unlink_need = plan_unlink_need;
      copy_need = plan_copy_need;
      single_need = plan_single_need;
      single_second = '0;
      single_data = plan_single_data;
      single_upper_data = '0;
      commit_bank = plan_commit_bank;
      commit_word = plan_commit_word;
      commit_clear = plan_commit_clear;
    end
  end

  // Copy the array that changes
  apl_route_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_start (read_start),
      .bank       (copy_bank),
      .old_base   (copy_base),
      .count      (copy_count),
      .read_done  (read_done),
      .ecc_error  (copy_ecc),
      .write_start(write_start),
      .new_base   (copy_new_base),
      .insert     (copy_insert),
      .position   (copy_position),
      .value      (copy_value),
      .write_done (write_done),
      .copy_valid (copy_valid),
      .copy_taken (copy_taken),
      .copy_bank  (copy_port),
      .copy_op    (copy_op),
      .copy_addr  (copy_addr),
      .copy_data  (copy_data),
      .copy_tag   (copy_tag),
      .read_valid (read_valid),
      .read_tag   (read_tag),
      .read_data  (read_data),
      .read_ecc   (read_ecc)
  );

  // Allocate every block before the first write
  apl_route_alloc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (alloc_start),
      .need         (alloc_need),
      .size         (alloc_class),
      .reserve      (decoded.op == RouteDelete),
      .done         (alloc_done),
      .failed       (alloc_failed),
      .addr         (alloc_addr),
      .reserve_used (reserve_used),
      .restore      (restore),
      .old_addr     (unlink_addr),
      .old_class    (unlink_class),
      .restored     (restored),
      .trimming     (trimming),
      .fresh_addr   (fresh_addr),
      .alloc_valid  (alloc_valid),
      .alloc_ready  (alloc_ready),
      .alloc_size   (alloc_size),
      .alloc_reserve(alloc_reserve),
      .grant_valid  (grant_valid),
      .grant_status (grant_status),
      .grant_addr   (grant_addr),
      .grant_reserve(grant_reserve),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_addr    (free_addr),
      .free_size    (free_size)
  );

  // File the first blocks of a restore in place of the old blocks they replaced
  // A trie reduction takes no block, so the allocation unit still shows the last command's
  // restore, and its own arrays are filed as they are.
  always_comb begin
    for (int index = 0; index < RouteAllocators; index++) begin
      file_addr[index] = (restored[index] && !collapsing) ? fresh_addr[index] : unlink_addr[index];
      file_class[index] = (restored[index] && !collapsing) ? alloc_class[index] :
          unlink_class[index];
    end
  end

  // Put every operation on its bank
  apl_route_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .path_valid       (read_valid_any),
      .path_taken       (path_taken),
      .path_bank        (read_bank_any),
      .path_addr        (read_addr_any),
      .copy_valid       (copy_valid),
      .copy_taken       (copy_taken),
      .copy_bank        (copy_port),
      .copy_op          (copy_op),
      .copy_addr        (copy_addr),
      .copy_data        (copy_data),
      .copy_tag         (copy_tag),
      .single_valid     (single_valid),
      .single_taken     (single_taken),
      .single_addr      (alloc_addr),
      .single_data      (single_data),
      .single_upper     (single_upper),
      .single_upper_data(single_upper_data),
      .stage_valid      (stage_valid),
      .stage_taken      (stage_taken),
      .stage_bank       (commit_bank),
      .stage_addr       (commit_addr),
      .stage_data       (commit_word),
      .next_valid       (next_valid),
      .next_ready       (next_ready),
      .next_op          (next_op),
      .next_addr        (next_addr),
      .next_data        (next_data),
      .next_tag         (next_tag),
      .rsp_valid        (rsp_valid),
      .rsp_op           (rsp_op),
      .rsp_tag          (rsp_tag),
      .rsp_data         (rsp_data),
      .rsp_ecc          (rsp_ecc),
      .port_idle        (port_idle),
      .read_valid       (read_valid),
      .read_tag         (read_tag),
      .read_data        (read_data),
      .read_ecc         (read_ecc),
      .quiet            (quiet)
  );

  // Bank ports at each bank's own widths
  `define APL_ROUTE_PORT(name, port, bank, addr_w, data_w) \
    apl_route_port #( \
        .ADDR_W(addr_w), \
        .DATA_W(data_w) \
    ) name ( \
        .clk        (clk), \
        .rst_n      (rst_n), \
        .maint      (port), \
        .next_valid (next_valid[bank]), \
        .next_ready (next_ready[bank]), \
        .next_op    (next_op[bank]), \
        .next_addr  (next_addr[bank]), \
        .next_data  (next_data[bank]), \
        .next_tag   (next_tag[bank]), \
        .rsp_valid  (rsp_valid[bank]), \
        .rsp_op     (rsp_op[bank]), \
        .rsp_tag    (rsp_tag[bank]), \
        .rsp_data   (rsp_data[bank]), \
        .rsp_ecc    (rsp_ecc[bank]), \
        .idle       (port_idle[bank]), \
        .staged     (staged[bank]), \
        .commit_done(commit_done[bank]) \
    ); \
    assign bank_req_valid[bank] = port.req_valid; \
    assign bank_req_ready[bank] = port.req_ready; \
    assign bank_req_op[bank] = port.req_op; \
    assign bank_req_addr[bank] = RouteAddrWidth'(port.req_addr);

  localparam int unsigned ExtAddrWidth = width_of(ExtDepth);

  `APL_ROUTE_PORT(u_root_port, root_maint, BankRoot, RootAddrWidth, RootWordWidth)
  `APL_ROUTE_PORT(u_short_a_port, short_a_maint, BankShortA, ShortAAddrWidth, ShortWordWidth)
  `APL_ROUTE_PORT(u_short_b_port, short_b_maint, BankShortB, ShortBAddrWidth, ShortWordWidth)
  `APL_ROUTE_PORT(u_result_port, result_maint, BankResult, ResultPtrWidth, ResultEntryWidth)

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_node
    `APL_ROUTE_PORT(u_port, node_maint[stage], BankNode1 + stage - 1, NodePtrWidth, NodeWordWidth)
  end

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext
    if (ExtensionPresent) begin : gen_present
      `APL_ROUTE_PORT(u_port, ext_maint[stage], BankExt2 + stage - ExtFirstStage, ExtAddrWidth,
                      NodeWordWidth)
    end else begin : gen_absent
      // verilator lint_off UNUSEDSIGNAL
      logic unused_responses;
      // verilator lint_on UNUSEDSIGNAL

      assign unused_responses = ^{
        ext_maint[stage].req_ready,
        ext_maint[stage].rsp_valid,
        ext_maint[stage].rsp_op,
        ext_maint[stage].rsp_tag,
        ext_maint[stage].rsp_data,
        ext_maint[stage].rsp_ecc,
        ext_maint[stage].staged,
        ext_maint[stage].commit_done
      };
      assign ext_maint[stage].req_valid = 1'b0;
      assign ext_maint[stage].req_op = MaintRead;
      assign ext_maint[stage].req_addr = '0;
      assign ext_maint[stage].req_data = '0;
      assign ext_maint[stage].req_tag = '0;
    end
  end

  `undef APL_ROUTE_PORT

  // Flatten the allocator ports, node banks first
  `define APL_ROUTE_ALLOC(port, index, addr_w, widen) \
    assign port.alloc_valid = alloc_valid[index]; \
    assign port.alloc_size = alloc_size[index]; \
    assign port.alloc_reserve = alloc_reserve[index]; \
    assign alloc_ready[index] = port.alloc_ready; \
    assign grant_valid[index] = port.grant_valid; \
    assign grant_status[index] = port.grant_status; \
    assign grant_addr[index] = widen(port.grant_addr); \
    assign grant_reserve[index] = port.grant_reserve; \
    assign port.free_valid = free_valid[index]; \
    assign port.free_addr = free_addr[index][addr_w-1:0]; \
    assign port.free_size = free_size[index]; \
    assign free_ready[index] = port.free_ready;

  for (genvar stage = 1; stage <= Stages; stage++) begin : gen_alloc
    `APL_ROUTE_ALLOC(node_alloc[stage], stage - 1, NodePtrWidth, from_node)
  end

  `APL_ROUTE_ALLOC(result_alloc, ResultAllocator, ResultPtrWidth, from_result)

  for (genvar stage = ExtFirstStage; stage <= ExtLastStage; stage++) begin : gen_ext_alloc
    if (ExtensionPresent) begin : gen_present
      `APL_ROUTE_ALLOC(ext_alloc[stage], ExtAllocatorFirst + stage - ExtFirstStage, NodePtrWidth,
                       from_node)
    end else begin : gen_absent
      assign ext_alloc[stage].alloc_valid = 1'b0;
      assign ext_alloc[stage].alloc_size = '0;
      assign ext_alloc[stage].alloc_reserve = 1'b0;
      assign ext_alloc[stage].free_valid = 1'b0;
      assign ext_alloc[stage].free_addr = '0;
      assign ext_alloc[stage].free_size = '0;
    end
  end

  `undef APL_ROUTE_ALLOC

endmodule
