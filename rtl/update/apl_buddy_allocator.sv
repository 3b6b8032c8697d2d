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

  typedef enum logic [3:0] {
    StateInit,
    StateIdle,
    StateChoose,
    StateFindRead,
    StateFindDecode,
    StatePick,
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

  order_t                          op_order;
  logic                            op_reserve;
  logic                            op_release;
  logic       [BlockAddrWidth-1:0] unit_q;
  order_t                          find_order;
  logic                            reserve_used;
  logic                            retry;
  logic                            inject_two;
  order_t                          inject_class;
  order_t                          inject_order;
  logic                            inject_claim;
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

  logic       [        Orders-1:0] sweep_done;
  logic       [        Orders-1:0] any_free;
  logic       [        Orders-1:0] read_enable;
  logic       [        Orders-1:0] read_first;
  logic       [      WordBits-1:0] read_free         [OrderSlots];
  logic       [WordIndexWidth-1:0] word_index        [OrderSlots];
  logic       [    OrderSlots-1:0] read_single;
  logic       [    OrderSlots-1:0] read_double;
  logic       [     CodeWidth-1:0] stored_code       [OrderSlots];
  logic       [     CodeWidth-1:0] inject_code;
  logic       [        Orders-1:0] write_enable;
  logic       [      WordBits-1:0] write_free        [    Orders];
  logic       [        Orders-1:0] write_raw;
  logic       [     CodeWidth-1:0] raw_code;
  logic       [        Orders-1:0] count_up;
  logic       [        Orders-1:0] count_down;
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
  assign request = {
    inject.valid && inject_claim, release_valid, alloc.free_valid, alloc.alloc_valid
  };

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

  assign accept = rst_n && state == StateIdle && chosen_valid;
  assign alloc.alloc_ready = accept && chosen == RequestAlloc;
  assign alloc.free_ready = accept && chosen == RequestFree;
  assign release_ready = accept && chosen == RequestRelease;

  always_ff @(posedge clk) begin
    if (!rst_n) turn <= RequestAlloc;
    else if (accept) turn <= request_e'(chosen + 2'd1);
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

  assign inject.owned   = inject_claim;
  assign inject.done    = state == StateInjectWrite;
  assign inject.skipped = 1'b0;

  // Capture the request, in units of the smallest block
  // An injection keeps its word in the unit address, where the word reads of a free look for it.
  always_ff @(posedge clk) begin
    if (accept) begin
      unique case (chosen)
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

  always_ff @(posedge clk) begin
    if (!rst_n) op_release <= 1'b0;
    else if (accept) op_release <= chosen == RequestRelease;
  end

  assign release_busy = op_release
      && (state == StateFreeRead || state == StateFreeDecode || state == StateFreeWrite);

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
  assign pick_free = read_free[find_order];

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
      logic [BitWidth-1:0] buddy_bit;
      buddy_bit = BitWidth'(unit_q >> order) ^ BitWidth'(1);
      chain_stop[order] = order_t'(order) >= op_order
          && (read_double[order] || order == MAX_ORDER || !read_free[order][buddy_bit]);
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

  // Drive the bitmap ports and counts for the current step
  // Keep the stored word of the injected class only, as the other classes are never injected
  always_ff @(posedge clk) begin
    if (state == StateInjectDecode) inject_code <= stored_code[op_order];
  end

  assign raw_code = inject_code ^ (inject_two ? CodeWidth'(3) : CodeWidth'(1));

  always_comb begin
    read_enable = '0;
    read_first = '0;
    write_enable = '0;
    write_raw = '0;
    count_up = '0;
    count_down = '0;
    report_set = '0;
    report_set_double = '0;

    for (int order = 0; order < Orders; order++) begin
      logic [BitWidth-1:0] own_bit;
      logic in_request;
      logic in_split;

      own_bit = BitWidth'(unit_q >> order);
      in_request = order_t'(order) >= op_order;
      in_split = in_request && order_t'(order) < find_order;
      write_free[order] = read_free[order];

      case (state)
        StateFindRead: begin
          read_enable[order] = order_t'(order) == find_order;
          read_first[order]  = 1'b1;
        end
        StatePick: begin
          if (order_t'(order) == find_order) begin
            write_enable[order] = pick_lose;
            write_free[order] = '0;
            report_set[order] = pick_lose || read_single[order];
            report_set_double[order] = pick_lose;
          end
        end
        StateSplitRead: begin
          if (order_t'(order) == find_order) begin
            write_enable[order] = 1'b1;
            write_free[order][own_bit] = 1'b0;
            count_down[order] = 1'b1;
          end
          read_enable[order] = in_split;
        end
        StateSplitWrite: begin
          if (in_split) begin
            write_enable[order] = 1'b1;
            if (read_double[order]) write_free[order] = '0;
            else write_free[order][own_bit|BitWidth'(1)] = 1'b1;
            count_up[order] = !read_double[order];
            report_set[order] = read_single[order] || read_double[order];
            report_set_double[order] = read_double[order];
          end
        end
        StateFreeRead: read_enable[order] = in_request;
        StateFreeWrite: begin
          if (in_request) begin
            write_enable[order] = 1'b1;
            if (read_double[order]) begin
              write_free[order] = '0;
            end else if (!chain_retire && order_t'(order) < chain_end) begin
              write_free[order][own_bit^BitWidth'(1)] = 1'b0;
              count_down[order] = 1'b1;
            end else if (!chain_retire && order_t'(order) == chain_end) begin
              write_free[order][own_bit] = 1'b1;
              count_up[order] = 1'b1;
            end
            report_set[order] = read_single[order] || read_double[order];
            report_set_double[order] = read_double[order];
          end
        end
        StateInjectRead: read_enable[order] = order_t'(order) == op_order;
        StateInjectWrite: begin
          write_enable[order] = order_t'(order) == op_order;
          write_raw[order] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Place one bitmap per size class
  for (genvar order = 0; order < Orders; order++) begin : gen_class
    localparam int unsigned Words = order_words(order);
    localparam int unsigned WordWidth = width_of(Words);

    logic [WordWidth-1:0] first_word;
    logic [WordWidth-1:0] read_word;
    logic [WordWidth-1:0] read_index;

    assign read_word = read_first[order] ? first_word : WordWidth'(unit_q >> (order + BitWidth));

    apl_buddy_bitmap #(
        .BLOCKS   (order_blocks(order)),
        .INIT_FREE(order == MAX_ORDER)
    ) u_bitmap (
        .clk        (clk),
        .rst_n      (rst_n),
        .sweep_done (sweep_done[order]),
        .any_free   (any_free[order]),
        .first_word (first_word),
        .read       (read_enable[order]),
        .read_word  (read_word),
        .read_free  (read_free[order]),
        .read_index (read_index),
        .read_single(read_single[order]),
        .read_double(read_double[order]),
        .stored_code(stored_code[order]),
        .write      (write_enable[order]),
        .write_free (write_free[order]),
        .write_raw  (write_raw[order]),
        .raw_code   (raw_code)
    );

    assign word_index[order] = WordIndexWidth'(read_index);

    // Count free blocks of the class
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

  // Tie off the classes past the largest
  for (genvar order = Orders; order < OrderSlots; order++) begin : gen_absent
    assign read_free[order]   = '0;
    assign word_index[order]  = '0;
    assign read_single[order] = 1'b0;
    assign read_double[order] = 1'b0;
    assign stored_code[order] = '0;
  end

  // Report counts by size class
  always_comb begin
    free_count = '0;
    for (int order = 0; order < Orders; order++) free_count[MIN_CLASS+order] = count_q[order];
  end

  assign init_done = state != StateInit;

  // Sequence the steps
  always_comb begin
    state_next = state;
    unique case (state)
      StateInit: if (&sweep_done) state_next = StateIdle;
      StateIdle: begin
        if (accept) begin
          unique case (chosen)
            RequestAlloc: state_next = StateChoose;
            RequestFree, RequestRelease: state_next = StateFreeRead;
            RequestInject: state_next = StateInjectRead;
          endcase
        end
      end
      StateChoose: state_next = usable_found ? StateFindRead : StateIdle;
      StateFindRead: state_next = StateFindDecode;
      StateFindDecode: state_next = StatePick;
      StatePick: state_next = pick_lose ? StateReport : StateSplitRead;
      StateSplitRead: begin
        if (find_order != op_order) state_next = StateSplitDecode;
        else if (report_mask != '0) state_next = StateReport;
        else state_next = StateIdle;
      end
      StateSplitDecode: state_next = StateSplitWrite;
      StateFreeRead: state_next = StateFreeDecode;
      StateFreeDecode: state_next = StateFreeWrite;
      StateSplitWrite, StateFreeWrite: begin
        state_next = (report_mask | report_set) != '0 ? StateReport : StateIdle;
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
