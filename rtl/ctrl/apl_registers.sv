// AXI4-Lite registers

module apl_registers
  import apl_pkg::*;
#(
    parameter int unsigned ERROR_EVENTS = 4,
    localparam int BlockAllocators = Allocators,
    localparam int SizeClasses = 6,
    localparam int FreeCountWidth = 20,
    localparam int CommandCountWidth = $clog2(CommandQueueDepth + 1),
    localparam int CompletionCountWidth = $clog2(CompletionQueueDepth + 1),
    localparam int DeferredCountWidth = $clog2(DeferredFreeDepth + 1),
    localparam int RuleCountWidth = $clog2(AclRules + 1),
    localparam int OverflowCountWidth = $clog2(AclOverflow + 1)
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite write
    // verilator lint_off UNUSEDSIGNAL
    // Registers are word aligned, so the byte offset bits are ignored.
    input  logic [11:0] s_axil_awaddr,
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
    // verilator lint_off UNUSEDSIGNAL
    input  logic [11:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq,

    // Block status
    input logic                            init_done,
    input logic                            idle,
    input logic [   CommandCountWidth-1:0] command_space,
    input logic [            SeqWidth-1:0] command_next_seq,
    input logic [CompletionCountWidth-1:0] completion_count,
    input logic [            SeqWidth-1:0] completion_next_seq,

    // Epoch state
          apl_epoch_if.observer                          epoch,
    input logic                 [DeferredCountWidth-1:0] deferred_level,
    input logic                                          epoch_hold,

    // Error sidebands and allocators
    input apl_bank_error_t [ERROR_EVENTS-1:0] error_event,
    input apl_table_t [ERROR_EVENTS-1:0] error_table,
    input logic [BlockAllocators-1:0][SizeClasses-1:0][FreeCountWidth-1:0] free_count,
    input logic [BlockAllocators-1:0] alloc_lost,

    // ACL use counts
    input logic [    RuleCountWidth-1:0] acl_rules_used,
    input logic [OverflowCountWidth-1:0] acl_overflow_used,

    // Lookup settings
    output apl_action_e                              miss_action,
    output logic            [  NextHopDataWidth-1:0] miss_data,
    output apl_acl_action_t                          acl_default_action,
    output logic            [ScrubIntervalWidth-1:0] scrub_interval,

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

  localparam int WordWidth = 10;
  localparam int IrqBits = 6;
  localparam int LogCountWidth = $clog2(ErrorLogDepth + 1);
  localparam int ProgressWidth = $clog2(init_depth() + 1);
  localparam logic [31:0] IdValue = 32'h4150_4C4D;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Word offsets of the register map
  localparam logic [WordWidth-1:0] AddrId = WordWidth'(12'h000 >> 2);
  localparam logic [WordWidth-1:0] AddrVersion = WordWidth'(12'h004 >> 2);
  localparam logic [WordWidth-1:0] AddrVrfCount = WordWidth'(12'h010 >> 2);
  localparam logic [WordWidth-1:0] AddrResultDepth = WordWidth'(12'h014 >> 2);
  localparam logic [WordWidth-1:0] AddrHostBuckets = WordWidth'(12'h018 >> 2);
  localparam logic [WordWidth-1:0] AddrNextHopDepth = WordWidth'(12'h01C >> 2);
  localparam logic [WordWidth-1:0] AddrEcmpGroups = WordWidth'(12'h020 >> 2);
  localparam logic [WordWidth-1:0] AddrEcmpMaxBuckets = WordWidth'(12'h024 >> 2);
  localparam logic [WordWidth-1:0] AddrAclGroups = WordWidth'(12'h028 >> 2);
  localparam logic [WordWidth-1:0] AddrAclBuckets = WordWidth'(12'h02C >> 2);
  localparam logic [WordWidth-1:0] AddrAclRules = WordWidth'(12'h030 >> 2);
  localparam logic [WordWidth-1:0] AddrAclOverflow = WordWidth'(12'h034 >> 2);
  localparam logic [WordWidth-1:0] AddrLatency = WordWidth'(12'h038 >> 2);
  localparam logic [WordWidth-1:0] AddrQueues = WordWidth'(12'h03C >> 2);
  localparam logic [WordWidth-1:0] AddrNodeDepth = WordWidth'(12'h040 >> 2);
  localparam logic [WordWidth-1:0] AddrStatus = WordWidth'(12'h080 >> 2);
  localparam logic [WordWidth-1:0] AddrInitProgress = WordWidth'(12'h084 >> 2);
  localparam logic [WordWidth-1:0] AddrCmdSpace = WordWidth'(12'h090 >> 2);
  localparam logic [WordWidth-1:0] AddrCmdNextSeq = WordWidth'(12'h094 >> 2);
  localparam logic [WordWidth-1:0] AddrCplCount = WordWidth'(12'h098 >> 2);
  localparam logic [WordWidth-1:0] AddrCplNextSeq = WordWidth'(12'h09C >> 2);
  localparam logic [WordWidth-1:0] AddrIrqStatus = WordWidth'(12'h0A0 >> 2);
  localparam logic [WordWidth-1:0] AddrIrqEnable = WordWidth'(12'h0A4 >> 2);
  localparam logic [WordWidth-1:0] AddrEccSingle = WordWidth'(12'h0B0 >> 2);
  localparam logic [WordWidth-1:0] AddrEccDouble = WordWidth'(12'h0B4 >> 2);
  localparam logic [WordWidth-1:0] AddrErrlogStatus = WordWidth'(12'h0B8 >> 2);
  localparam logic [WordWidth-1:0] AddrErrlogHead = WordWidth'(12'h0BC >> 2);
  localparam logic [WordWidth-1:0] AddrErrlogPop = WordWidth'(12'h0C0 >> 2);
  localparam logic [WordWidth-1:0] AddrEpoch = WordWidth'(12'h0C4 >> 2);
  localparam logic [WordWidth-1:0] AddrAllocLost = WordWidth'(12'h0C8 >> 2);
  localparam logic [WordWidth-1:0] AddrMissAction = WordWidth'(12'h0D0 >> 2);
  localparam logic [WordWidth-1:0] AddrMissData = WordWidth'(12'h0D4 >> 2);
  localparam logic [WordWidth-1:0] AddrAclDefaultAction = WordWidth'(12'h0D8 >> 2);
  localparam logic [WordWidth-1:0] AddrAclDefaultIndex = WordWidth'(12'h0DC >> 2);
  localparam logic [WordWidth-1:0] AddrScrubInterval = WordWidth'(12'h0E0 >> 2);
  localparam logic [WordWidth-1:0] AddrAclRulesUsed = WordWidth'(12'h0E4 >> 2);
  localparam logic [WordWidth-1:0] AddrAclOverflowUsed = WordWidth'(12'h0E8 >> 2);
  localparam logic [WordWidth-1:0] AddrEccInject = WordWidth'(12'h0F0 >> 2);
  localparam logic [WordWidth-1:0] AddrEccInjectAddr = WordWidth'(12'h0F4 >> 2);
  localparam logic [WordWidth-1:0] AddrExtDepth = WordWidth'(12'h0F8 >> 2);
  localparam logic [WordWidth-1:0] AddrAnchorBuckets = WordWidth'(12'h0FC >> 2);
  localparam logic [WordWidth-1:0] AddrFreeCount = WordWidth'(12'h400 >> 2);
  localparam int unsigned AllocatorSlots = 2 ** AllocatorIdWidth;
  localparam logic [WordWidth-1:0] AddrFreeCountEnd = AddrFreeCount + WordWidth'(8 * BlockAllocators);

  // Interrupt bits
  localparam int IrqCompletion = 0;
  localparam int IrqInitDone = 1;
  localparam int IrqEccSingle = 2;
  localparam int IrqEccDouble = 3;
  localparam int IrqLogDrop = 4;
  localparam int IrqAllocLost = 5;

  // Deepest table RAM, the length of the init sweep
  function automatic int unsigned init_depth();
    int unsigned depths[13] = '{
        ExtDepth,
        ExtensionPresent ? AnchorBuckets : 0,
        RootDepth,
        ShortADepth,
        ShortBDepth,
        max_node_depth(),
        ResultDepth,
        HostBuckets,
        EcmpGroups,
        PoolWords,
        NextHopDepth,
        AclRules,
        AclBuckets
    };
    int unsigned deepest = 0;
    foreach (depths[index]) if (depths[index] > deepest) deepest = depths[index];
    return deepest;
  endfunction

  // Size classes each allocator has, eight bits per allocator id
  // Ids past the build's allocators have no classes, so the word decode never selects past the
  // arrays in a build without the extension allocators.
  function automatic logic [AllocatorSlots-1:0][7:0] class_masks();
    logic [AllocatorSlots-1:0][7:0] masks = '0;
    for (int allocator = 0; allocator < BlockAllocators; allocator++) begin
      if (allocator == RuleAllocator) masks[allocator] = 8'b0000_0000;
      else if (allocator == BucketAllocator) masks[allocator] = 8'b0011_1000;
      else if (allocator == ResultAllocator) masks[allocator] = 8'b0011_1111;
      else masks[allocator] = 8'b0001_1111;
    end
    return masks;
  endfunction

  function automatic logic [15:0][31:0] node_depth_words();
    logic [15:0][31:0] words = '0;
    for (int stage = 1; stage <= Stages; stage++) words[stage-1] = NodeDepth[stage];
    return words;
  endfunction

  localparam logic [AllocatorSlots-1:0][7:0] ClassMask = class_masks();
  localparam logic [15:0][31:0] NodeDepthWords = node_depth_words();

  function automatic logic [31:0] with_strobes(input logic [31:0] value, input logic [31:0] data,
                                               input logic [3:0] strobes);
    logic [31:0] result;
    result = value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobes[lane]) result[8*lane+:8] = data[8*lane+:8];
    end
    return result;
  endfunction

  logic aw_full;
  logic w_full;
  logic [WordWidth-1:0] aw_word;
  logic [31:0] w_data;
  logic [3:0] w_strobes;
  logic write;
  logic b_valid;
  logic ar_full;
  logic [WordWidth-1:0] ar_word;
  logic r_valid;
  logic [31:0] read_data;
  logic [AllocatorSlots-1:0][7:0][FreeCountWidth-1:0] free_words;
  logic [AllocatorIdWidth-1:0] free_allocator;

  logic init_seen;
  logic [ProgressWidth-1:0] init_progress;
  logic [SeqWidth-1:0] seq_seen;
  logic completion_pending;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_shown;
  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_events;
  logic [BlockAllocators-1:0] alloc_lost_bits;
  logic [31:0] miss_data_reg;
  logic [1:0] miss_action_reg;
  logic [31:0] acl_action_reg;
  logic [31:0] acl_index_reg;
  logic [ScrubIntervalWidth-1:0] scrub_reg;
  logic inject_go;
  logic inject_skipped;
  logic [1:0] inject_bits;
  logic [4:0] inject_lane;
  logic [TableIdWidth-1:0] inject_target;
  logic inject_allocator;
  logic [TableAddrWidth-1:0] inject_addr;
  logic inject_start;
  logic inject_target_ok;
  logic [31:0] inject_word;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved and read-only bits of a write to ECC_INJECT are dropped.
  logic [31:0] inject_merged;
  // verilator lint_on UNUSEDSIGNAL

  logic write_strobed;
  logic log_pop;
  logic clear_single;
  logic clear_double;
  logic clear_dropped;
  logic [31:0] single_count;
  logic [31:0] double_count;
  logic [LogCountWidth-1:0] log_entries;
  logic [15:0] log_dropped;
  logic log_head_valid;
  apl_table_t log_head_table;
  apl_error_source_e log_head_source;
  logic [TableAddrWidth-1:0] log_head_addr;
  logic single_seen;
  logic double_seen;
  logic drop_without_pop;
  logic drop_with_pop;
  logic open;

  // Close every handshake while in reset
  // The open flag keeps a reset cycle closed even when rst_n rises within it, and rst_n closes
  // the cycle whose ending edge resets the block.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else begin
      open <= 1'b1;
    end
  end

  assign s_axil_awready = !aw_full && open && rst_n;
  assign s_axil_wready = !w_full && open && rst_n;
  assign s_axil_bvalid = b_valid && open && rst_n;
  assign s_axil_bresp = 2'b00;
  assign s_axil_arready = !ar_full && !r_valid && open && rst_n;
  assign s_axil_rvalid = r_valid && open && rst_n;
  assign s_axil_rresp = 2'b00;

  // Hold address and data until both have arrived
  assign write = aw_full && w_full && !b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_full <= 1'b1;
      else if (write) aw_full <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_full <= 1'b1;
      else if (write) w_full <= 1'b0;
      if (write) b_valid <= 1'b1;
      else if (s_axil_bready) b_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_word <= s_axil_awaddr[11:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strobes <= s_axil_wstrb;
    end
  end

  // Register the read address, then the read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_full <= 1'b1;
      else if (ar_full) ar_full <= 1'b0;
      if (ar_full) r_valid <= 1'b1;
      else if (s_axil_rready) r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) ar_word <= s_axil_araddr[11:2];
    if (ar_full) s_axil_rdata <= read_data;
  end

  // Decode register actions of a write
  assign write_strobed = write && w_strobes != '0;
  assign log_pop = write && aw_word == AddrErrlogPop && w_strobes[0] && w_data[0];
  assign clear_single = write_strobed && aw_word == AddrEccSingle;
  assign clear_double = write_strobed && aw_word == AddrEccDouble;
  assign clear_dropped = write_strobed && aw_word == AddrErrlogStatus;

  // Track init
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      init_progress <= '0;
    end else begin
      init_seen <= init_done;
      if (init_progress != ProgressWidth'(init_depth()))
        init_progress <= init_progress + ProgressWidth'(1);
    end
  end

  // Detect completions from the sequence count
  // COMPLETION is taken from CPL_NEXT_SEQ, which leaves a flop and advances once per post, and is
  // shown in the cycle the count moves. This keeps the commit sequencer's post logic out of the
  // register block.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_seen <= '0;
    end else begin
      seq_seen <= completion_next_seq;
    end
  end

  assign completion_pending = completion_next_seq != seq_seen;

  // Collect interrupt sources
  // A source event in the cycle of a write-1-to-clear sets its bit again.
  always_comb begin
    irq_events = '0;
    irq_events[IrqInitDone] = init_done && !init_seen;
    irq_events[IrqEccSingle] = single_seen;
    irq_events[IrqEccDouble] = double_seen;
    irq_events[IrqLogDrop] = log_pop ? drop_with_pop : drop_without_pop;
    irq_events[IrqAllocLost] = |alloc_lost;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      alloc_lost_bits <= '0;
    end else begin
      if (write && aw_word == AddrIrqStatus && w_strobes[0]) begin
        irq_status <= (irq_shown & ~w_data[IrqBits-1:0]) | irq_events;
      end else begin
        irq_status <= irq_shown | irq_events;
      end
      if (write && aw_word == AddrIrqEnable && w_strobes[0]) irq_enable <= w_data[IrqBits-1:0];
      alloc_lost_bits <= alloc_lost_bits | alloc_lost;
    end
  end

  assign irq_shown = irq_status | IrqBits'(completion_pending) << IrqCompletion;
  assign irq = |(irq_shown & irq_enable) && rst_n;

  // Hold the lookup settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_action_reg <= ActionDrop;
      miss_data_reg <= '0;
      acl_action_reg <= '0;
      acl_index_reg <= '0;
      scrub_reg <= '0;
    end else if (write) begin
      case (aw_word)
        AddrMissAction: begin
          if (w_strobes[0] && w_data[1:0] != 2'd3) miss_action_reg <= w_data[1:0];
        end
        AddrMissData: miss_data_reg <= with_strobes(miss_data_reg, w_data, w_strobes);
        AddrAclDefaultAction: begin
          acl_action_reg <= with_strobes(acl_action_reg, w_data, w_strobes) & 32'hFFFF_000F;
        end
        AddrAclDefaultIndex: begin
          acl_index_reg <= with_strobes(acl_index_reg, w_data, w_strobes) & 32'h3FFF_0FFF;
        end
        AddrScrubInterval: begin
          scrub_reg <= ScrubIntervalWidth'(with_strobes(32'(scrub_reg), w_data, w_strobes));
        end
        default: ;
      endcase
    end
  end

  assign miss_action = apl_action_e'(miss_action_reg);
  assign miss_data = miss_data_reg;
  assign acl_default_action = '{
          counter_valid: acl_action_reg[3],
          counter: acl_index_reg[16+:CounterWidth],
          policer_valid: acl_action_reg[2],
          policer: acl_index_reg[PolicerWidth-1:0],
          redirect: acl_action_reg[16+:NextHopWidth],
          action: apl_acl_action_e'(acl_action_reg[1:0])
      };
  assign scrub_interval = scrub_reg;

  // Start an injection only where it can complete
  // Bits values 0 and 3, flop tables and absent targets inject nothing, so GO is not left set.
  assign inject_merged = with_strobes(inject_word, w_data, w_strobes);

  always_comb begin
    if (inject_merged[24]) begin
      inject_target_ok = int'(inject_merged[21:16]) < BlockAllocators
          && int'(inject_merged[21:16]) != RuleAllocator;
    end else begin
      inject_target_ok = inject_merged[21:16] <= TableRule
          || (inject_merged[21:16] >= TableAclBucket0
              && int'(inject_merged[21:16]) < int'(TableAclBucket0) + 2 * AclGroups)
          || (ExtensionPresent && inject_merged[21:16] >= TableAnchorWay0
              && inject_merged[21:16] <= TableExt16 && inject_merged[21:16] != TableAnchorStash);
    end
    inject_start = write && aw_word == AddrEccInject && !inject_go && w_strobes[0]
        && inject_merged[0] && (inject_merged[3:2] == 2'd1 || inject_merged[3:2] == 2'd2)
        && inject_target_ok;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_go <= 1'b0;
      inject_skipped <= 1'b0;
      inject_bits <= '0;
      inject_lane <= '0;
      inject_target <= '0;
      inject_allocator <= 1'b0;
      inject_addr <= '0;
    end else if (inject_go) begin
      if (ecc_inject_done) begin
        inject_go <= 1'b0;
        inject_skipped <= ecc_inject_skipped;
      end
    end else if (write && aw_word == AddrEccInject) begin
      inject_go <= inject_start;
      if (w_strobes[0] && w_data[0]) inject_skipped <= 1'b0;
      inject_bits <= inject_merged[3:2];
      inject_lane <= inject_merged[12:8];
      inject_target <= inject_merged[21:16];
      inject_allocator <= inject_merged[24];
    end else if (write && aw_word == AddrEccInjectAddr) begin
      inject_addr <= TableAddrWidth'(with_strobes(32'(inject_addr), w_data, w_strobes));
    end
  end

  assign inject_word = {
    7'd0,
    inject_allocator,
    2'd0,
    inject_target,
    3'd0,
    inject_lane,
    4'd0,
    inject_bits,
    inject_skipped,
    inject_go
  };

  assign ecc_inject_valid = inject_go;
  assign ecc_inject_bits = inject_bits;
  assign ecc_inject_lane = inject_lane;
  assign ecc_inject_target = inject_target;
  assign ecc_inject_allocator = inject_allocator;
  assign ecc_inject_addr = inject_addr;

  // Error counters and log
  apl_error_log #(
      .EVENTS(ERROR_EVENTS)
  ) u_error_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .error_event     (error_event),
      .error_table     (error_table),
      .pop             (log_pop),
      .clear_single    (clear_single),
      .clear_double    (clear_double),
      .clear_dropped   (clear_dropped),
      .single_count    (single_count),
      .double_count    (double_count),
      .entries         (log_entries),
      .dropped         (log_dropped),
      .head_valid      (log_head_valid),
      .head_table      (log_head_table),
      .head_source     (log_head_source),
      .head_addr       (log_head_addr),
      .single_seen     (single_seen),
      .double_seen     (double_seen),
      .drop_without_pop(drop_without_pop),
      .drop_with_pop   (drop_with_pop)
  );

  // Pad the free counts to eight classes per allocator
  always_comb begin
    free_words = '0;
    for (int allocator = 0; allocator < BlockAllocators; allocator++) begin
      for (int size_class = 0; size_class < SizeClasses; size_class++) begin
        free_words[allocator][size_class] = free_count[allocator][size_class];
      end
    end
  end

  // Name the allocator of a free count word
  assign free_allocator = ar_word[7:3];

  // Select the read data
  always_comb begin
    read_data = '0;
    case (ar_word)
      AddrId: read_data = IdValue;
      AddrVersion: read_data = VersionValue;
      AddrVrfCount: read_data = VrfCount;
      AddrResultDepth: read_data = ResultDepth;
      AddrHostBuckets: read_data = HostBuckets;
      AddrNextHopDepth: read_data = NextHopDepth;
      AddrEcmpGroups: read_data = EcmpGroups;
      AddrEcmpMaxBuckets: read_data = EcmpMaxBuckets;
      AddrAclGroups: read_data = AclGroups;
      AddrAclBuckets: read_data = AclBuckets;
      AddrAclRules: read_data = AclRules;
      AddrAclOverflow: read_data = AclOverflow;
      AddrLatency: read_data = LookupLatency;
      AddrQueues: begin
        read_data = {
          8'(ErrorLogDepth), 8'(DeferredFreeDepth), 8'(CompletionQueueDepth), 8'(CommandQueueDepth)
        };
      end
      // IDLE waits for init, so STATUS reads its reset value of 0 until then.
      AddrStatus: read_data = {30'd0, idle && init_seen, init_seen};
      AddrInitProgress: read_data = 32'(init_progress);
      AddrCmdSpace: read_data = 32'(command_space);
      AddrCmdNextSeq: read_data = 32'(command_next_seq);
      AddrCplCount: read_data = 32'(completion_count);
      AddrCplNextSeq: read_data = 32'(completion_next_seq);
      AddrIrqStatus: read_data = 32'(irq_shown);
      AddrIrqEnable: read_data = 32'(irq_enable);
      AddrEccSingle: read_data = single_count;
      AddrEccDouble: read_data = double_count;
      AddrErrlogStatus: read_data = {log_dropped, 11'd0, log_entries};
      AddrErrlogHead: begin
        if (log_head_valid) begin
          read_data = {1'b1, 3'd0, log_head_source, log_head_table, log_head_addr};
        end
      end
      AddrEpoch: begin
        read_data = {7'd0, epoch_hold, 1'b0, deferred_level, 8'd0, epoch.busy, 2'd0, epoch.current};
      end
      AddrAllocLost: read_data = 32'(alloc_lost_bits);
      AddrMissAction: read_data = 32'(miss_action_reg);
      AddrMissData: read_data = miss_data_reg;
      AddrAclDefaultAction: read_data = acl_action_reg;
      AddrAclDefaultIndex: read_data = acl_index_reg;
      AddrScrubInterval: read_data = 32'(scrub_reg);
      AddrAclRulesUsed: read_data = 32'(acl_rules_used);
      AddrAclOverflowUsed: read_data = 32'(acl_overflow_used);
      AddrEccInject: read_data = inject_word;
      AddrEccInjectAddr: read_data = 32'(inject_addr);
      AddrExtDepth: read_data = ExtDepth;
      AddrAnchorBuckets: read_data = ExtensionPresent ? AnchorBuckets : 0;
      default: ;
    endcase

    // Node bank depths and free counts, by word index
    if (ar_word >= AddrNodeDepth && ar_word < AddrNodeDepth + WordWidth'(Stages)) begin
      read_data = NodeDepthWords[ar_word[3:0]];
    end
    if (ar_word >= AddrFreeCount && ar_word < AddrFreeCountEnd &&
        ClassMask[free_allocator][ar_word[2:0]]) begin
      read_data = 32'(free_words[free_allocator][ar_word[2:0]]);
    end
  end

endmodule
