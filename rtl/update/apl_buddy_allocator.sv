// Buddy allocator

module apl_buddy_allocator
  import apl_pkg::*;
#(
    parameter int unsigned ALLOCATOR_ID = 0,
    parameter int unsigned UNITS = 64,
    parameter int unsigned MIN_CLASS = 0,
    parameter int unsigned MAX_ORDER = 4,
    parameter int unsigned ADDR_W = width_of(UNITS << MIN_CLASS),
    localparam int unsigned SizeClasses = 6,
    localparam int unsigned FreeCountWidth = 20
) (
    input logic clk,
    input logic rst_n,

    // Client requests, grants and frees
          apl_alloc_if.allocator alloc,
    input logic                  frees_pending,

    // Frees released from deferred free
    input  logic                      release_valid,
    output logic                      release_ready,
    input  logic [BlockAddrWidth-1:0] release_addr,
    input  logic [SizeClassWidth-1:0] release_size,
    output logic                      release_busy,

    // Error injection into bitmap words
    apl_inject_if.target inject,

    // Status
    output logic                                                  init_done,
    output logic            [SizeClasses-1:0][FreeCountWidth-1:0] free_count,
    output logic                                                  word_lost,
    output apl_bank_error_t                                       error
);

  localparam int unsigned Orders = MAX_ORDER + 1;
  localparam int unsigned OrderSlots = 2 ** SizeClassWidth;
  localparam int unsigned WordBits = 64;
  localparam int unsigned BitWidth = $clog2(WordBits);
  localparam int unsigned CodeWidth = WordBits + secded_check_bits(WordBits);
  localparam int unsigned WordIndexWidth = TableAddrWidth - SizeClassWidth;

  typedef enum logic [1:0] {
    RequestAlloc,
    RequestFree,
    RequestRelease,
    RequestInject
  } request_e;

  typedef enum logic [4:0] {
    StateInit,
    StateIdle,
    StateChoose,
    StateFindRead,
    StateFindDecode,
    StatePick,
    StateSplitTake,
    StateSplitRead,
    StateSplitDecode,
    StateSplitWrite,
    StateFreeRead,
    StateFreeDecode,
    StateFreeWrite,
    StateInjectRead,
    StateInjectDecode,
    StateInjectWrite,
    StateReport
  } state_e;

  typedef logic [SizeClassWidth-1:0] order_t;

  function automatic int unsigned order_blocks(input int unsigned order);
    return UNITS >> order;
  endfunction

  function automatic int unsigned order_words(input int unsigned order);
    return (order_blocks(order) + WordBits - 1) / WordBits;
  endfunction

  state_e                          state;
  state_e                          state_next;
  logic       [               3:0] request;
  logic                            chosen_valid;
  request_e                        chosen;
  request_e                        turn;
  logic                            accept;
  request_e                        offer;
  logic                            offer_idle;
  logic                            release_busy_next;

  order_t                          op_order;
  logic                            op_reserve;
  logic                            op_release;
  logic                            op_release_next;
  logic       [BlockAddrWidth-1:0] unit_q;
  order_t                          find_order;
  logic                            reserve_used;
  logic                            retry;
  logic                            inject_two;
  order_t                          inject_class;
  order_t                          inject_order;
  logic                            inject_claim;
  logic                            inject_owned;
  logic                            inject_taken;
  logic                            inject_request;
  logic                            inject_done;
  logic       [WordIndexWidth-1:0] inject_word;

  logic       [    OrderSlots-1:0] usable;
  logic                            usable_found;
  order_t                          usable_first;
  logic       [      WordBits-1:0] pick_free;
  logic                            pick_found;
  logic       [      BitWidth-1:0] pick_bit;
  logic                            pick_lose;
  logic       [    OrderSlots-1:0] chain_stop;
  logic                            chain_found;
  order_t                          chain_end;
  logic                            chain_retire;

  logic                            grant_valid;
  apl_grant_e                      grant_status;
  logic                            grant_reserve;

  logic       [    OrderSlots-1:0] report_mask;
  logic       [    OrderSlots-1:0] report_double;
  logic       [    OrderSlots-1:0] report_set;
  logic       [    OrderSlots-1:0] report_set_double;
  logic                            report_found;
  order_t                          report_first;
  logic                            report_last;

  order_t                          step;
  logic                            step_last;
  logic       [WordIndexWidth-1:0] step_word;
  logic                            sweep_done;
  logic       [    OrderSlots-1:0] any_free;
  logic       [WordIndexWidth-1:0] first_word        [OrderSlots];
  logic                            word_read;
  logic                            word_write;
  order_t                          word_order;
  logic       [WordIndexWidth-1:0] word_address;
  logic                            bitmap_valid;
  order_t                          bitmap_order;
  logic       [WordIndexWidth-1:0] bitmap_index;
  logic       [      WordBits-1:0] bitmap_free;
  logic                            bitmap_single;
  logic                            bitmap_double;
  logic       [      WordBits-1:0] read_free         [OrderSlots];
  logic       [WordIndexWidth-1:0] word_index        [OrderSlots];
  logic       [    OrderSlots-1:0] read_single;
  logic       [    OrderSlots-1:0] read_double;
  logic       [     CodeWidth-1:0] stored_code;
  logic       [     CodeWidth-1:0] inject_code;
  logic       [      WordBits-1:0] write_free;
  logic       [      WordBits-1:0] selected_free;
  logic       [      WordBits-1:0] change_mask;
  logic       [      BitWidth-1:0] change_bit;
  logic                            change;
  logic                            change_set;
  logic                            write_clear;
  logic       [      BitWidth-1:0] buddy_bit;
  logic       [    OrderSlots-1:0] buddy_free;
  logic                            write_raw;
  logic       [     CodeWidth-1:0] raw_code;
  // verilator lint_off UNUSEDSIGNAL
  // The orders past the largest have no count.
  logic       [    OrderSlots-1:0] count_up;
  logic       [    OrderSlots-1:0] count_down;
  // verilator lint_on UNUSEDSIGNAL
  logic       [FreeCountWidth-1:0] count_q           [    Orders];

  // Check parameters
  localparam int unsigned LargestBlocks = order_blocks(MAX_ORDER);
  localparam int unsigned SmallestWords = order_words(0);
  localparam int unsigned TableWords = UNITS << MIN_CLASS;
  localparam bit ShapeOk = Orders + MIN_CLASS <= SizeClasses && LargestBlocks << MAX_ORDER == UNITS
      && SmallestWords <= WordBits * WordBits;
  localparam bit AddressOk = ADDR_W >= width_of(TableWords) && ADDR_W < BlockAddrWidth;

  if (!ShapeOk || !AddressOk) begin : gen_parameter_check
    $error(
        "apl_buddy_allocator: unsupported UNITS %0d, MIN_CLASS %0d, MAX_ORDER %0d, ADDR_W %0d",
        UNITS,
        MIN_CLASS,
        MAX_ORDER,
        ADDR_W
    );
  end

  // Take one requester at a time, round robin
  assign inject_request = inject_owned && !inject_taken;

  assign request = {inject_request, release_valid, alloc.free_valid, alloc.alloc_valid};

  always_comb begin
    request_e candidate;
    chosen_valid = 1'b0;
    chosen = RequestAlloc;
    for (int offset = 0; offset < 4; offset++) begin
      candidate = request_e'(turn + 2'(offset));
      if (!chosen_valid && request[candidate]) begin
        chosen_valid = 1'b1;
        chosen = candidate;
      end
    end
  end

  // Offer the port chosen in the previous cycle, or the release port when none asked
  // The release port is the default so that the deferred-free queue still drains one entry per
  // cycle across allocators.
  always_ff @(posedge clk) begin
    if (!rst_n) offer <= RequestRelease;
    else offer <= chosen_valid ? chosen : RequestRelease;
  end

  // Gate the readies with rst_n, because state and offer keep their old values in the cycle in
  // which rst_n falls.
  assign offer_idle = rst_n && state == StateIdle;
  assign accept = offer_idle && request[offer];
  assign alloc.alloc_ready = offer_idle && offer == RequestAlloc;
  assign alloc.free_ready = offer_idle && offer == RequestFree;
  assign release_ready = offer_idle && offer == RequestRelease;

  always_ff @(posedge clk) begin
    if (!rst_n) turn <= RequestAlloc;
    else if (accept) turn <= request_e'(offer + 2'd1);
  end

  // Claim an injection aimed at one of the bitmap words, which have one lane each
  assign inject_class = inject.addr[TableAddrWidth-1-:SizeClassWidth];
  assign inject_order = inject_class - order_t'(MIN_CLASS);
  assign inject_word  = inject.addr[WordIndexWidth-1:0];

  always_comb begin
    inject_claim = 1'b0;
    for (int order = 0; order < Orders; order++) begin
      logic [WordIndexWidth-1:0] words;
      words = WordIndexWidth'(order_words(order));
      if (inject_order == order_t'(order) && inject_word < words) inject_claim = 1'b1;
    end
    inject_claim = inject_claim && inject.allocator && inject.lane == '0
        && inject.table_id == apl_table_t'(ALLOCATOR_ID);
  end

  // Register the answer
  // Mark a granted injection taken until its request falls, because the request stays valid while
  // the registered done climbs the fan-out, and a second grant would flip the bits back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_owned <= 1'b0;
      inject_taken <= 1'b0;
      inject_done  <= 1'b0;
    end else begin
      inject_owned <= inject.valid && inject_claim;
      inject_done  <= state == StateInjectDecode;
      if (state_next == StateInjectRead) inject_taken <= 1'b1;
      else if (!inject_owned) inject_taken <= 1'b0;
    end
  end

  assign inject.owned         = inject_owned;
  assign inject.done          = inject_done;
  assign inject.skipped       = 1'b0;
  assign inject.owned_latency = InjectLatencyWidth'(1);

  // Capture the request, in units of the smallest block
  // An injection keeps its word in the unit address, where the word reads of a free look for it.
  always_ff @(posedge clk) begin
    if (accept) begin
      unique case (offer)
        RequestAlloc: begin
          op_order <= (alloc.alloc_size > order_t'(MIN_CLASS)) ?
              alloc.alloc_size - order_t'(MIN_CLASS) : '0;
          op_reserve <= alloc.alloc_reserve;
        end
        RequestFree: begin
          op_order <= alloc.free_size - order_t'(MIN_CLASS);
          unit_q   <= BlockAddrWidth'(alloc.free_addr) >> MIN_CLASS;
        end
        RequestRelease: begin
          op_order <= release_size - order_t'(MIN_CLASS);
          unit_q   <= release_addr >> MIN_CLASS;
        end
        RequestInject: begin
          op_order   <= inject_order;
          unit_q     <= BlockAddrWidth'({inject_word, BitWidth'(0)} << inject_order);
          inject_two <= inject.flip_count == 2'd2;
        end
      endcase
    end else if (state == StatePick && !pick_lose) begin
      unit_q <= BlockAddrWidth'({word_index[find_order], pick_bit} << find_order);
    end
  end

  assign op_release_next = accept ? offer == RequestRelease : op_release;

  always_ff @(posedge clk) begin
    if (!rst_n) op_release <= 1'b0;
    else op_release <= op_release_next;
  end

  // Register release busy from the next state
  assign release_busy_next = op_release_next
      && (state_next == StateFreeRead || state_next == StateFreeDecode
          || state_next == StateFreeWrite);

  always_ff @(posedge clk) begin
    if (!rst_n) release_busy <= 1'b0;
    else release_busy <= release_busy_next;
  end

  // Choose the smallest class with a free block, keeping the last largest block for the reserve
  always_comb begin
    usable = '0;
    for (int order = 0; order < Orders; order++) begin
      usable[order] = any_free[order] && order_t'(order) >= op_order
          && (order != MAX_ORDER || op_reserve || count_q[MAX_ORDER] > FreeCountWidth'(1));
    end
  end

  apl_prio_enc #(
      .WIDTH(OrderSlots)
  ) u_class_search (
      .request(usable),
      .found  (usable_found),
      .index  (usable_first)
  );

  always_ff @(posedge clk) begin
    if (state == StateChoose) begin
      find_order <= usable_first;
      reserve_used <= usable_first == order_t'(MAX_ORDER)
          && count_q[MAX_ORDER] == FreeCountWidth'(1);
    end
  end

  // Pick the lowest free block of the word found
  assign pick_free = selected_free;

  apl_prio_enc #(
      .WIDTH(WordBits)
  ) u_block_search (
      .request(pick_free),
      .found  (pick_found),
      .index  (pick_bit)
  );

  // Treat a word that its summary bit calls free but that decodes to no free block as lost. Only
  // an error of three or more bits that decodes as clean can cause it.
  assign pick_lose = read_double[find_order] || !pick_found;

  // Follow the merge chain of a free up to the first class whose buddy is taken
  always_comb begin
    chain_stop = '0;
    for (int order = 0; order < Orders; order++) begin
      chain_stop[order] = order_t'(order) >= op_order
          && (read_double[order] || order == MAX_ORDER || !buddy_free[order]);
    end
  end

  apl_prio_enc #(
      .WIDTH(OrderSlots)
  ) u_chain_search (
      .request(chain_stop),
      .found  (chain_found),
      .index  (chain_end)
  );

  assign chain_retire = !chain_found || read_double[chain_end];

  // Walk the orders of a split or a free one word per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (accept) begin
      unique case (offer)
        RequestFree: step <= alloc.free_size - order_t'(MIN_CLASS);
        RequestRelease: step <= release_size - order_t'(MIN_CLASS);
        RequestAlloc, RequestInject: step <= inject_order;
      endcase
    end else if (state == StatePick || state == StateSplitDecode || state == StateFreeDecode) begin
      step <= op_order;
    end else if (state == StateSplitRead || state == StateSplitWrite || state == StateFreeRead
                 || state == StateFreeWrite) begin
      step <= step + order_t'(1);
    end
  end

  always_comb begin
    if (state == StateFreeRead || state == StateFreeWrite) begin
      step_last = step == order_t'(MAX_ORDER);
    end else begin
      step_last = step + order_t'(1) == find_order;
    end
  end

  assign step_word = WordIndexWidth'(unit_q >> (32'(step) + BitWidth));

  assign buddy_bit = BitWidth'(unit_q >> bitmap_order) ^ BitWidth'(1);

  // Keep the stored word for an injection
  always_ff @(posedge clk) begin
    if (state == StateInjectDecode) inject_code <= stored_code;
  end

  assign raw_code = inject_code ^ (inject_two ? CodeWidth'(3) : CodeWidth'(1));

  // Drive the bitmap port and the counts for the current step
  // Every write changes at most one bit of the word read last for its order, so one decoder
  // serves the take, the split and both ends of a merge.
  always_comb begin
    logic [BitWidth-1:0] own_bit;

    word_read = 1'b0;
    word_write = 1'b0;
    word_order = step;
    word_address = step_word;
    write_clear = 1'b0;
    change = 1'b0;
    change_set = 1'b0;
    write_raw = 1'b0;
    count_up = '0;
    count_down = '0;
    report_set = '0;
    report_set_double = '0;
    own_bit = BitWidth'(unit_q >> step);
    change_bit = own_bit;

    case (state)
      StateFindRead: begin
        word_read = 1'b1;
        word_order = find_order;
        word_address = first_word[find_order];
      end
      StatePick: begin
        word_write = pick_lose;
        word_order = find_order;
        word_address = word_index[find_order];
        write_clear = 1'b1;
        report_set[find_order] = pick_lose || read_single[find_order];
        report_set_double[find_order] = pick_lose;
      end
      StateSplitTake: begin
        word_write = 1'b1;
        word_order = find_order;
        word_address = word_index[find_order];
        change = 1'b1;
        change_bit = BitWidth'(unit_q >> find_order);
        count_down[find_order] = 1'b1;
      end
      StateSplitRead, StateFreeRead: word_read = 1'b1;
      StateSplitWrite: begin
        word_write = 1'b1;
        write_clear = read_double[step];
        change = 1'b1;
        change_set = 1'b1;
        change_bit = own_bit | BitWidth'(1);
        count_up[step] = !read_double[step];
        report_set[step] = read_single[step] || read_double[step];
        report_set_double[step] = read_double[step];
      end
      StateFreeWrite: begin
        word_write  = 1'b1;
        write_clear = read_double[step];
        if (!chain_retire && step < chain_end) begin
          change = 1'b1;
          change_bit = own_bit ^ BitWidth'(1);
          count_down[step] = !read_double[step];
        end else if (!chain_retire && step == chain_end) begin
          change = 1'b1;
          change_set = 1'b1;
          count_up[step] = !read_double[step];
        end
        report_set[step] = read_single[step] || read_double[step];
        report_set_double[step] = read_double[step];
      end
      StateInjectRead: word_read = 1'b1;
      StateInjectWrite: begin
        word_write = 1'b1;
        write_raw  = 1'b1;
      end
      default: ;
    endcase
  end

  assign selected_free = read_free[word_order];
  assign change_mask   = change ? WordBits'(1) << change_bit : '0;

  always_comb begin
    if (write_clear) write_free = '0;
    else if (change_set) write_free = selected_free | change_mask;
    else write_free = selected_free & ~change_mask;
  end

  // Hold every order's free bitmap in one RAM
  apl_buddy_bitmap #(
      .UNITS (UNITS),
      .ORDERS(Orders)
  ) u_bitmap (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_done (sweep_done),
      .any_free   (any_free),
      .first_word (first_word),
      .read       (word_read),
      .write      (word_write),
      .order      (word_order),
      .word       (word_address),
      .write_free (write_free),
      .write_raw  (write_raw),
      .raw_code   (raw_code),
      .read_valid (bitmap_valid),
      .read_order (bitmap_order),
      .read_index (bitmap_index),
      .read_free  (bitmap_free),
      .read_single(bitmap_single),
      .read_double(bitmap_double),
      .stored_code(stored_code)
  );

  for (genvar order = 0; order < Orders; order++) begin : gen_class
    // Keep the last word read of each order, and the bit of the buddy of a free
    always_ff @(posedge clk) begin
      if (bitmap_valid && bitmap_order == order_t'(order)) begin
        buddy_free[order]  <= bitmap_free[buddy_bit];
        read_free[order]   <= bitmap_free;
        word_index[order]  <= bitmap_index;
        read_single[order] <= bitmap_single;
        read_double[order] <= bitmap_double;
      end
    end

    // Count free blocks of the order
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[order] <= (order == MAX_ORDER) ? FreeCountWidth'(order_blocks(order)) : '0;
      end else if (count_up[order]) begin
        count_q[order] <= count_q[order] + FreeCountWidth'(1);
      end else if (count_down[order]) begin
        count_q[order] <= count_q[order] - FreeCountWidth'(1);
      end
    end
  end

  // Tie off the orders past the largest
  for (genvar order = Orders; order < OrderSlots; order++) begin : gen_absent
    assign buddy_free[order]  = 1'b0;
    assign read_free[order]   = '0;
    assign word_index[order]  = '0;
    assign read_single[order] = 1'b0;
    assign read_double[order] = 1'b0;
  end

  // Report counts by size class
  always_comb begin
    free_count = '0;
    for (int order = 0; order < Orders; order++) free_count[MIN_CLASS+order] = count_q[order];
  end

  // Report init from a flop, as the state leaves StateInit
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= state_next != StateInit;
  end

  // Sequence the steps
  always_comb begin
    state_next = state;
    unique case (state)
      StateInit: if (sweep_done) state_next = StateIdle;
      StateIdle: begin
        if (accept) begin
          unique case (offer)
            RequestAlloc: state_next = StateChoose;
            RequestFree, RequestRelease: state_next = StateFreeRead;
            RequestInject: state_next = StateInjectRead;
          endcase
        end
      end
      StateChoose: state_next = usable_found ? StateFindRead : StateIdle;
      StateFindRead: state_next = StateFindDecode;
      StateFindDecode: state_next = StatePick;
      StatePick: state_next = pick_lose ? StateReport : StateSplitTake;
      StateSplitTake: begin
        if (find_order != op_order) state_next = StateSplitRead;
        else if (report_mask != '0) state_next = StateReport;
        else state_next = StateIdle;
      end
      StateSplitRead: if (step_last) state_next = StateSplitDecode;
      StateSplitDecode: state_next = StateSplitWrite;
      StateFreeRead: if (step_last) state_next = StateFreeDecode;
      StateFreeDecode: state_next = StateFreeWrite;
      StateSplitWrite, StateFreeWrite: begin
        if (step_last) state_next = (report_mask | report_set) != '0 ? StateReport : StateIdle;
      end
      StateInjectRead: state_next = StateInjectDecode;
      StateInjectDecode: state_next = StateInjectWrite;
      StateInjectWrite: state_next = StateIdle;
      StateReport: begin
        if (report_last) state_next = retry ? StateChoose : StateIdle;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state <= StateInit;
    else state <= state_next;
  end

  // Search again after losing the word that the search found
  always_ff @(posedge clk) begin
    if (!rst_n || accept) retry <= 1'b0;
    else if (state == StatePick) retry <= pick_lose;
  end

  // Grant in the cycle after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
    end else begin
      grant_valid <= (state == StateChoose && !usable_found) || (state == StatePick && !pick_lose);
    end
  end

  always_ff @(posedge clk) begin
    if (state == StateChoose) begin
      grant_status  <= frees_pending ? GrantPending : GrantFull;
      grant_reserve <= 1'b0;
    end else if (state == StatePick) begin
      grant_status  <= GrantOk;
      grant_reserve <= reserve_used;
    end
  end

  assign alloc.grant_valid   = grant_valid;
  assign alloc.grant_status  = grant_status;
  assign alloc.grant_reserve = grant_reserve;
  assign alloc.grant_addr    = ADDR_W'(unit_q << MIN_CLASS);

  // Report corrected and lost words one per cycle, lowest class first
  apl_prio_enc #(
      .WIDTH(OrderSlots)
  ) u_report_search (
      .request(report_mask),
      .found  (report_found),
      .index  (report_first)
  );

  assign report_last = (report_mask & ~(OrderSlots'(1) << report_first)) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_mask <= '0;
    end else if (state == StateReport) begin
      report_mask[report_first] <= 1'b0;
    end else begin
      report_mask <= report_mask | report_set;
    end
  end

  always_ff @(posedge clk) begin
    for (int order = 0; order < OrderSlots; order++) begin
      if (report_set[order]) report_double[order] <= report_set_double[order];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
    end else begin
      error.valid <= state == StateReport && report_found;
      if (state == StateReport) begin
        error.double_error <= report_double[report_first];
        error.source <= SourceAllocator;
        error.addr <= {order_t'(MIN_CLASS) + report_first, word_index[report_first]};
      end
    end
  end

  assign word_lost = error.valid && error.double_error;

endmodule
