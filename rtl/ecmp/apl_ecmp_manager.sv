// ECMP group manager

module apl_ecmp_manager
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and commits
    apl_command_if.engine command,
    apl_commit_if.engine  commit,

    // Tables
    apl_maint_if.engine group_maint,
    apl_maint_if.engine bucket_maint,
    apl_maint_if.engine next_hop_maint,

    // Bucket pool allocator
          apl_alloc_if.client alloc,
    input logic               frees_pending
);

  // A lookup reads the pool exactly this many cycles after the descriptor, since the pipeline
  // never stalls.
  localparam int unsigned SettleCycles = BucketReadCycle - GroupReadCycle;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  typedef enum logic [4:0] {
    StateIdle,
    StateCheck,
    StateDuplicates,
    StateDescriptorRead,
    StateDescriptorWait,
    StateMapRead,
    StateAllocate,
    StateGrant,
    StateBuild,
    StateStage,
    StateStageWait,
    StateFree,
    StateCommit,
    StateCommitWait,
    StateSettle,
    StateReturn,
    StateAuditRead,
    StateAuditWait
  } state_e;

  // Control state
  typedef struct packed {
    state_e                      state;
    apl_ecmp_port_e              port;
    logic [MapCountWidth-1:0]    issued;
    logic [MapCountWidth-1:0]    answered;
    logic                        wide;
    logic                        bucket_error;
    logic                        add_started;
    logic                        reserve_used;
    logic                        rewrite;
    logic                        unlinks;
    logic                        last;
    apl_table_t                  table_id;
    apl_status_e                 status;
    apl_ecc_e                    ecc;
    logic [SettleWidth-1:0]      settle;
    logic [MemberCountWidth-1:0] members;
  } control_t;

  // Addresses and data of the command
  typedef struct packed {
    logic [PoolPtrWidth-1:0]   old_base;
    logic [PoolPtrWidth-1:0]   new_base;
    logic [PoolPtrWidth-1:0]   write_base;
    logic [MaintAddrWidth-1:0] stage_addr;
    logic [StageDataWidth-1:0] stage_data;
    logic [StageDataWidth-1:0] reply_data;
  } datapath_t;

  logic                                                        out_of_reset;
  control_t                                                    now;
  control_t                                                    next;
  datapath_t                                                   path;
  datapath_t                                                   path_next;

  // Command fields
  logic               [                 7:0]                   opcode;
  logic               [        SeqWidth-1:0]                   seq;
  logic               [                15:0]                   target_field;
  logic                                                        flag_field;
  logic               [                 7:0]                   count_field;
  logic               [                31:0]                   word_field;
  logic               [   CreateMembers-1:0][NextHopWidth-1:0] create_members;
  logic               [  StageDataWidth-1:0]                   audit_data;
  logic               [    NextHopWidth-1:0]                   member;
  logic               [    NextHopWidth-1:0]                   replacement;
  apl_next_hop_word_t                                          next_hop_word;

  // Decoded opcode and checks
  logic                                                        is_next_hop;
  logic                                                        is_create;
  logic                                                        is_delete;
  logic                                                        is_add;
  logic                                                        is_remove;
  logic                                                        is_audit_read;
  logic                                                        is_audit_write;
  logic                                                        is_audit;
  logic                                                        is_member;
  apl_ecmp_port_e                                              audit_port;
  logic                                                        command_bad;

  // Maintenance port in use
  logic                                                        maint_valid;
  apl_maint_op_e                                               maint_op;
  logic               [  MaintAddrWidth-1:0]                   maint_addr;
  logic               [  StageDataWidth-1:0]                   maint_data;
  logic               [   MaintTagWidth-1:0]                   maint_tag;
  logic                                                        maint_ready;
  logic                                                        maint_fire;
  logic                                                        rsp_valid;
  logic               [  StageDataWidth-1:0]                   rsp_data;
  apl_ecc_e                                                    rsp_ecc;
  apl_maint_op_e                                               rsp_op;
  // verilator lint_off UNUSEDSIGNAL
  // A tag carries only the word index within a bucket array.
  logic               [   MaintTagWidth-1:0]                   rsp_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                        read_answer;
  logic                                                        write_answer;
  logic                                                        stage_answer;
  logic                                                        staged;
  logic                                                        commit_done;

  // Group geometry
  logic               [   MapCountWidth-1:0]                   map_words;
  logic               [MemberCountWidth-1:0]                   map_buckets;
  logic               [  SizeClassWidth-1:0]                   size_class;
  // verilator lint_off UNUSEDSIGNAL
  // The member count is taken from the bucket map, never from the stored descriptor.
  apl_group_word_t                                             descriptor;
  // verilator lint_on UNUSEDSIGNAL
  apl_group_word_t                                             new_descriptor;

  // Map and member table
  logic                                                        map_clear;
  logic                                                        pass_start;
  apl_pass_e                                                   pass;
  logic                                                        pass_busy;
  logic                                                        duplicate;
  logic               [MemberCountWidth-1:0]                   member_buckets;
  logic                                                        replacement_present;
  logic               [   MapCountWidth-1:0]                   words_ready;
  apl_bucket_word_t                                            word_data;
  logic                                                        element_valid;
  logic               [    NextHopWidth-1:0]                   element_key;
  logic               [BucketIndexWidth-1:0]                   element_bucket;
  logic                                                        element_last;
  logic                                                        list_busy;
  logic               [MemberCountWidth-1:0]                   distinct;
  logic                                                        pick_start;
  logic                                                        pick_raise;
  logic               [MemberCountWidth-1:0]                   pick_total;
  logic                                                        pick_valid;
  logic               [    NextHopWidth-1:0]                   pick_key;
  logic                                                        give_valid;
  logic               [BucketIndexWidth-1:0]                   give_bucket;
  logic                                                        pick_busy;

  // verilator lint_off UNUSEDSIGNAL
  // Addresses are range checked before use, so their upper bits are zero.
  function automatic logic [MaintAddrWidth-1:0] table_address(input logic [31:0] value);
    return value[MaintAddrWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Refuse commands in a reset cycle, where the idle state would otherwise take one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Latch the command
  assign command.ready = out_of_reset && now.state == StateIdle;

  apl_ecmp_command u_command (
      .clk           (clk),
      .accept        (command.valid && command.ready),
      .fields        (command.fields),
      .command_seq   (command.seq),
      .opcode        (opcode),
      .seq           (seq),
      .target_field  (target_field),
      .flag_field    (flag_field),
      .count_field   (count_field),
      .word_field    (word_field),
      .create_members(create_members),
      .member        (member),
      .replacement   (replacement),
      .next_hop_word (next_hop_word),
      .audit_data    (audit_data),
      .is_next_hop   (is_next_hop),
      .is_create     (is_create),
      .is_delete     (is_delete),
      .is_add        (is_add),
      .is_remove     (is_remove),
      .is_audit_read (is_audit_read),
      .is_audit_write(is_audit_write),
      .is_audit      (is_audit),
      .is_member     (is_member),
      .audit_port    (audit_port),
      .command_bad   (command_bad)
  );

  // Size the group
  assign descriptor = apl_group_word_t'(rsp_data[GroupWordWidth-1:0]);
  assign map_words = now.wide ? MapCountWidth'(MapWords) : MapCountWidth'(NarrowWords);
  assign map_buckets = now.wide ? MemberCountWidth'(WideBuckets) : MemberCountWidth'(NarrowBuckets);
  assign size_class = now.wide ? WideClass : NarrowClass;

  always_comb begin
    new_descriptor.valid = 1'b1;
    new_descriptor.wide = now.wide;
    new_descriptor.members = now.members;
    new_descriptor.bucket_base = path.write_base;
  end

  // Sequence the command
  always_comb begin
    next = now;
    path_next = path;
    map_clear = 1'b0;
    pass_start = 1'b0;
    pass = PassCount;
    pick_start = 1'b0;
    pick_raise = is_remove;
    pick_total = '0;

    case (now.state)
      StateIdle: begin
        if (command.valid && command.ready) next.state = StateCheck;
      end

      StateCheck: begin
        next.status = StatusOk;
        next.ecc = EccClean;
        next.table_id = TableNone;
        next.unlinks = 1'b0;
        next.last = 1'b1;
        next.bucket_error = 1'b0;
        next.add_started = 1'b0;
        next.reserve_used = 1'b0;
        next.rewrite = 1'b0;
        path_next.reply_data = '0;
        map_clear = is_create || is_member;
        if (command_bad) begin
          next.status = StatusBadCommand;
          next.state  = StateCommit;
        end else if (is_next_hop) begin
          next.port = PortNextHop;
          next.table_id = TableNextHop;
          next.state = StateStage;
          path_next.stage_addr = table_address(32'(target_field));
          path_next.stage_data = StageDataWidth'(next_hop_word);
        end else if (is_create) begin
          pass_start = 1'b1;
          pass = PassMembers;
          next.port = PortGroup;
          next.state = StateDuplicates;
        end else if (is_audit) begin
          next.port = audit_port;
          next.table_id = apl_table_t'(target_field[7:0]);
          next.state = is_audit_write ? StateStage : StateAuditRead;
          path_next.stage_addr = table_address(word_field);
          path_next.stage_data = audit_data;
        end else begin
          next.port  = PortGroup;
          next.state = StateDescriptorRead;
        end
      end

      StateDuplicates: begin
        if (!pass_busy && !list_busy) begin
          next.state = StateDescriptorRead;
          if (duplicate) begin
            next.status = StatusBadCommand;
            next.state  = StateCommit;
          end
        end
      end

      StateDescriptorRead: begin
        if (maint_fire) next.state = StateDescriptorWait;
      end

      StateDescriptorWait: begin
        if (read_answer) begin
          path_next.old_base = descriptor.bucket_base;
          next.wide = is_create ? flag_field : descriptor.wide && WideGroups;
          next.members = MemberCountWidth'(count_field);
          next.issued = '0;
          next.answered = '0;
          if (rsp_ecc == EccUncorrectable) begin
            next.status = StatusEccError;
            next.state  = StateCommit;
          end else if (is_create && descriptor.valid) begin
            next.status = StatusExists;
            next.state  = StateCommit;
          end else if (!is_create && !descriptor.valid) begin
            next.status = StatusNotFound;
            next.state  = StateCommit;
          end else if (is_create) begin
            pass_start = 1'b1;
            pass = PassCreate;
            next.state = StateAllocate;
          end else if (is_delete) begin
            next.port = PortGroup;
            next.table_id = TableGroup;
            next.unlinks = 1'b1;
            next.state = StateStage;
            path_next.stage_addr = table_address(32'(target_field));
            path_next.stage_data = '0;
          end else begin
            pass_start = 1'b1;
            pass = PassCount;
            next.port = PortBucket;
            next.state = StateMapRead;
          end
        end
      end

      StateMapRead: begin
        if (maint_fire) next.issued = now.issued + MapCountWidth'(1);
        if (read_answer) begin
          next.answered = now.answered + MapCountWidth'(1);
          if (rsp_ecc == EccUncorrectable) next.bucket_error = 1'b1;
        end

        // Decide once every word is in and counted
        if (now.answered == map_words && !pass_busy && !list_busy) begin
          next.state = StateAllocate;
          if (now.bucket_error) begin
            next.status = StatusEccError;
            next.state  = StateCommit;
          end else if (is_add) begin
            next.members = distinct + MemberCountWidth'(1);
            if (member_buckets != '0) begin
              next.status = StatusExists;
              next.state  = StateCommit;
            end else if (distinct == map_buckets) begin
              next.status = StatusTableFull;
              next.state  = StateCommit;
            end else begin
              pick_start = 1'b1;
              pick_total = now.wide ? WideShares[distinct[BucketIndexWidth-1:0]] :
                  NarrowShares[distinct[BucketIndexWidth-1:0]];
            end
          end else if (is_remove) begin
            next.members = distinct;
            if (member_buckets == '0) begin
              next.status = StatusNotFound;
              next.state  = StateCommit;
            end else if (distinct == '0) begin
              next.status = StatusBadCommand;
              next.state  = StateCommit;
            end else begin
              pick_start = 1'b1;
              pick_total = member_buckets;
              pass_start = 1'b1;
              pass = PassRemove;
            end
          end else begin
            next.members = distinct + MemberCountWidth'(1);
            if (member_buckets == '0) begin
              next.status = StatusNotFound;
              next.state  = StateCommit;
            end else if (replacement_present) begin
              next.status = StatusExists;
              next.state  = StateCommit;
            end else begin
              pass_start = 1'b1;
              pass = PassSwap;
            end
          end
        end
      end

      StateAllocate: begin
        if (alloc.alloc_valid && alloc.alloc_ready) next.state = StateGrant;
      end

      StateGrant: begin
        if (alloc.grant_valid) begin
          path_next.new_base = alloc.grant_addr;
          path_next.write_base = alloc.grant_addr;
          next.reserve_used = alloc.grant_reserve && is_remove;
          next.issued = '0;
          next.answered = '0;
          next.port = PortBucket;
          case (alloc.grant_status)
            GrantOk: next.state = StateBuild;
            GrantPending: next.state = StateAllocate;
            default: begin
              next.status = StatusTableFull;
              next.state  = StateCommit;
            end
          endcase
        end
      end

      StateBuild: begin
        if (is_add && !now.add_started && !pick_busy) begin
          pass_start = 1'b1;
          pass = PassAdd;
          next.add_started = 1'b1;
        end
        if (maint_fire) next.issued = now.issued + MapCountWidth'(1);
        if (write_answer) next.answered = now.answered + MapCountWidth'(1);

        // Commit the descriptor once every word is written
        if (now.answered == map_words) begin
          next.port = PortGroup;
          next.table_id = TableGroup;
          next.unlinks = !is_create && (!now.reserve_used || now.rewrite);
          next.last = !now.reserve_used || now.rewrite;
          next.state = StateStage;
          path_next.stage_addr = table_address(32'(target_field));
          path_next.stage_data = StageDataWidth'(new_descriptor);
        end
      end

      StateStage: begin
        if (maint_fire) next.state = StateStageWait;
      end

      StateStageWait: begin
        if (stage_answer) next.state = now.unlinks ? StateFree : StateCommit;
      end

      StateFree: begin
        if (commit.free_valid && commit.free_ready) next.state = StateCommit;
      end

      StateCommit: begin
        if (commit.req_valid && commit.req_ready) begin
          next.state = now.table_id == TableNone ? StateIdle : StateCommitWait;
        end
      end

      StateCommitWait: begin
        next.settle = SettleWidth'(SettleCycles);
        if (commit_done) begin
          if (now.rewrite) next.state = StateReturn;
          else if (now.reserve_used) next.state = StateSettle;
          else next.state = StateIdle;
        end
      end

      // Give back the reserve by moving the group into its old block again
      StateSettle: begin
        next.settle = now.settle - SettleWidth'(1);
        if (now.settle == '0) begin
          next.issued = '0;
          next.answered = '0;
          next.port = PortBucket;
          next.rewrite = 1'b1;
          next.state = StateBuild;
          path_next.write_base = path.old_base;
        end
      end

      // Wait for the reserve block to come back through deferred free
      StateReturn: begin
        if (!frees_pending) next.state = StateIdle;
      end

      StateAuditRead: begin
        if (maint_fire) next.state = StateAuditWait;
      end

      StateAuditWait: begin
        if (read_answer) begin
          next.state = StateCommit;
          if (is_audit_read) begin
            next.table_id = TableNone;
            next.ecc = rsp_ecc;
            path_next.reply_data = rsp_data;
          end else if (rsp_ecc != EccUncorrectable) begin
            next.table_id = TableNone;
            next.status   = StatusNotRepaired;
          end else begin
            next.state = StateStage;
          end
        end
      end

      default: next.state = StateIdle;
    endcase

    // A failed command commits nothing
    if (next.status != StatusOk) next.table_id = TableNone;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '{
          state: StateIdle,
          port: PortGroup,
          table_id: TableNone,
          status: StatusOk,
          ecc: EccClean,
          last: 1'b1,
          default: '0
      };
    end else begin
      now <= next;
    end
  end

  always_ff @(posedge clk) begin
    path <= path_next;
  end

  // Drive the maintenance port in use
  always_comb begin
    maint_valid = 1'b0;
    maint_op = MaintRead;
    maint_addr = path.stage_addr;
    maint_data = path.stage_data;
    maint_tag = '0;
    case (now.state)
      StateDescriptorRead: begin
        maint_valid = 1'b1;
        maint_addr  = table_address(32'(target_field));
      end
      StateMapRead: begin
        maint_valid = now.issued != map_words;
        maint_addr  = table_address(32'(path.old_base + PoolPtrWidth'(now.issued)));
        maint_tag   = MaintTagWidth'(now.issued);
      end
      StateBuild: begin
        maint_valid = now.issued != map_words && now.issued < words_ready;
        maint_op = MaintWrite;
        maint_addr = table_address(32'(path.write_base + PoolPtrWidth'(now.issued)));
        maint_data = word_data;
        maint_tag = MaintTagWidth'(now.issued);
      end
      StateStage: begin
        maint_valid = 1'b1;
        maint_op = MaintStage;
      end
      StateAuditRead: maint_valid = 1'b1;
      default: ;
    endcase
  end

  apl_ecmp_ports u_ports (
      .group_maint   (group_maint),
      .bucket_maint  (bucket_maint),
      .next_hop_maint(next_hop_maint),
      .port          (now.port),
      .table_id      (now.table_id),
      .maint_valid   (maint_valid),
      .maint_ready   (maint_ready),
      .maint_op      (maint_op),
      .maint_addr    (maint_addr),
      .maint_data    (maint_data),
      .maint_tag     (maint_tag),
      .rsp_valid     (rsp_valid),
      .rsp_op        (rsp_op),
      .rsp_tag       (rsp_tag),
      .rsp_data      (rsp_data),
      .rsp_ecc       (rsp_ecc),
      .staged        (staged),
      .commit_done   (commit_done)
  );

  assign maint_fire   = maint_valid && maint_ready;
  assign read_answer  = rsp_valid && rsp_op == MaintRead;
  assign write_answer = rsp_valid && rsp_op == MaintWrite;
  assign stage_answer = rsp_valid && rsp_op == MaintStage;

  // Bucket map and member table
  apl_ecmp_map u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (map_clear),
      .wide               (now.wide),
      .load_valid         (now.state == StateMapRead && read_answer),
      .load_index         (MapWordWidth'(rsp_tag)),
      .load_word          (rsp_data),
      .pass_start         (pass_start),
      .pass               (pass),
      .create_count       (count_field),
      .create_members     (create_members),
      .member             (member),
      .replacement        (replacement),
      .pass_busy          (pass_busy),
      .member_buckets     (member_buckets),
      .replacement_present(replacement_present),
      .words_ready        (words_ready),
      .element_valid      (element_valid),
      .element_key        (element_key),
      .element_bucket     (element_bucket),
      .element_last       (element_last),
      .pick_valid         (pick_valid),
      .pick_key           (pick_key),
      .give_valid         (give_valid),
      .give_bucket        (give_bucket),
      .word_index         (MapWordWidth'(now.issued)),
      .word_data          (word_data)
  );

  apl_ecmp_members u_members (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (map_clear),
      .element_valid (element_valid),
      .element_key   (element_key),
      .element_bucket(element_bucket),
      .element_last  (element_last),
      .list_busy     (list_busy),
      .distinct      (distinct),
      .duplicate     (duplicate),
      .pick_start    (pick_start),
      .pick_raise    (pick_raise),
      .pick_total    (pick_total),
      .pick_valid    (pick_valid),
      .pick_key      (pick_key),
      .give_valid    (give_valid),
      .give_bucket   (give_bucket),
      .pick_busy     (pick_busy)
  );

  // File the unlinked bucket array with the commit
  assign commit.free_valid = now.state == StateFree;
  assign commit.free = '{
          allocator: AllocatorIdWidth'(BucketAllocator),
          addr: BlockAddrWidth'(now.rewrite ? path.new_base : path.old_base),
          size_class: size_class
      };

  // Request the commit only while the bank holds the word it will write
  assign commit.req_valid = now.state == StateCommit && staged;
  assign commit.req_table = now.table_id;
  assign commit.req_unlinks = now.unlinks && now.status == StatusOk;
  assign commit.req_completion = '{
          data: path.reply_data,
          reserved: '0,
          ecc: now.ecc,
          status: now.status,
          opcode: apl_opcode_e'(opcode),
          seq: seq
      };
  assign commit.req_last = now.last;

  // Ask the pool for the new bucket array
  assign alloc.alloc_valid = now.state == StateAllocate;
  assign alloc.alloc_size = size_class;
  assign alloc.alloc_reserve = is_remove;

  // Every block goes back through deferred free, never straight to the allocator
  assign alloc.free_valid = 1'b0;
  assign alloc.free_addr = '0;
  assign alloc.free_size = '0;

endmodule
