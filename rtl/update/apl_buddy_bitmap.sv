// Buddy free bitmaps of one allocator

module apl_buddy_bitmap
  import apl_pkg::*;
#(
    parameter int unsigned UNITS = 64,
    parameter int unsigned ORDERS = 5,
    localparam int unsigned WordBits = 64,
    localparam int unsigned OrderSlots = 2 ** SizeClassWidth,
    localparam int unsigned WordIndexWidth = TableAddrWidth - SizeClassWidth,
    localparam int unsigned CodeWidth = WordBits + secded_check_bits(WordBits)
) (
    input logic clk,
    input logic rst_n,

    // Init sweep, address k in cycle k
    output logic sweep_done,

    // Lowest word with a free block, by order
    output logic [    OrderSlots-1:0] any_free,
    output logic [WordIndexWidth-1:0] first_word[OrderSlots],

    // Word access, a read or a write in one cycle
    input logic                      read,
    input logic                      write,
    input logic [SizeClassWidth-1:0] order,
    input logic [WordIndexWidth-1:0] word,
    input logic [      WordBits-1:0] write_free,
    input logic                      write_raw,
    input logic [     CodeWidth-1:0] raw_code,

    // Word read in the cycle before, corrected and in free polarity
    output logic                      read_valid,
    output logic [SizeClassWidth-1:0] read_order,
    output logic [WordIndexWidth-1:0] read_index,
    output logic [      WordBits-1:0] read_free,
    output logic                      read_single,
    output logic                      read_double,

    // Stored word with its check bits, in the cycle after the read
    output logic [CodeWidth-1:0] stored_code
);

  typedef logic [SizeClassWidth-1:0] order_t;

  function automatic int unsigned order_blocks(input int unsigned index);
    return UNITS >> index;
  endfunction

  function automatic int unsigned order_words(input int unsigned index);
    return (order_blocks(index) + WordBits - 1) / WordBits;
  endfunction

  function automatic int unsigned order_base(input int unsigned index);
    int unsigned base = 0;
    for (int unsigned lower = 0; lower < index; lower++) base += order_words(lower);
    return base;
  endfunction

  localparam int unsigned TotalWords = order_base(ORDERS);
  localparam int unsigned WordAddrWidth = width_of(TotalWords);

  // Round the RAM up to 64 words, the shallowest macro, because a smaller bitmap would otherwise be
  // built from flops and the set has sixteen of them.
  localparam int unsigned MacroWords = 64;
  localparam int unsigned RamWords = TotalWords < MacroWords ? MacroWords : TotalWords;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);

  logic                        sweep;
  logic   [ WordAddrWidth-1:0] sweep_addr;
  logic   [ WordAddrWidth-1:0] word_addr;
  logic                        ram_enable;
  logic                        ram_write;
  logic   [  RamAddrWidth-1:0] ram_addr;
  logic   [      WordBits-1:0] stored;
  logic   [     CodeWidth-1:0] encoded;
  logic   [     CodeWidth-1:0] ram_wdata;
  logic   [     CodeWidth-1:0] ram_rdata;
  logic   [      WordBits-1:0] decoded;
  logic                        single_error;
  logic                        double_error;
  logic                        read_p1;
  order_t                      order_p1;
  logic   [WordIndexWidth-1:0] word_p1;
  logic   [        ORDERS-1:0] word_free;

  // Mask the bits past the last block of an order, which the inverted order would show as free
  function automatic logic [WordBits-1:0] valid_bits(input order_t index,
                                                     input logic [WordIndexWidth-1:0] position);
    logic [WordBits-1:0] bits = '1;
    for (int unsigned slot = 0; slot < ORDERS; slot++) begin
      if (index == order_t'(slot) && order_blocks(
              slot
          ) % WordBits != 0 && position == WordIndexWidth'(order_words(
              slot
          ) - 1)) begin
        bits = (WordBits'(1) << (order_blocks(slot) % WordBits)) - 1;
      end
    end
    return bits;
  endfunction

  // Place the orders one after another in the RAM
  always_comb begin
    word_addr = '0;
    for (int unsigned slot = 0; slot < ORDERS; slot++) begin
      if (order == order_t'(slot))
        word_addr = WordAddrWidth'(order_base(slot)) + WordAddrWidth'(word);
    end
  end

  // Sweep every word after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      sweep_done <= 1'b0;
    end else if (sweep) begin
      sweep_addr <= sweep_addr + WordAddrWidth'(1);
      sweep_done <= sweep_addr == WordAddrWidth'(TotalWords - 1);
    end
  end

  assign sweep = !sweep_done;

  // Drive the RAM port
  assign ram_enable = sweep || read || write;
  assign ram_write = sweep || write;
  assign ram_addr = RamAddrWidth'(sweep ? sweep_addr : word_addr);

  // Store the largest order inverted (1 taken), so that the zero words of the init sweep leave
  // every block of it free and every smaller block taken.
  assign stored = order == order_t'(ORDERS - 1) ? ~write_free : write_free;

  apl_secded_enc #(
      .DATA_W(WordBits)
  ) u_encode (
      .data(stored),
      .code(encoded)
  );

  always_comb begin
    if (sweep) ram_wdata = '0;
    else if (write_raw) ram_wdata = raw_code;
    else ram_wdata = encoded;
  end

  apl_ram_sp #(
      .DEPTH(RamWords),
      .WIDTH(CodeWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Correct the read word
  apl_secded_dec #(
      .DATA_W(WordBits)
  ) u_decode (
      .code        (ram_rdata),
      .data        (decoded),
      .single_error(single_error),
      .double_error(double_error)
  );

  assign stored_code = ram_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) read_p1 <= 1'b0;
    else read_p1 <= read && !sweep;
  end

  always_ff @(posedge clk) begin
    if (read) begin
      order_p1 <= order;
      word_p1  <= word;
    end
  end

  assign read_valid = read_p1;
  assign read_order = order_p1;
  assign read_index = word_p1;
  assign read_free = (order_p1 == order_t'(ORDERS - 1) ? ~decoded : decoded) & valid_bits(
      order_p1, word_p1
  );
  assign read_single = single_error;
  assign read_double = double_error;

  // Keep one summary bit per word and search each order for its lowest free word
  for (genvar slot = 0; slot < ORDERS; slot++) begin : gen_order
    localparam int unsigned Words = order_words(slot);
    localparam int unsigned WordWidth = width_of(Words);
    localparam int unsigned Groups = (Words + WordBits - 1) / WordBits;

    logic [    Words-1:0] summary;
    logic [WordWidth-1:0] lowest;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        summary <= {Words{slot == ORDERS - 1}};
      end else if (write && !write_raw && order == order_t'(slot)) begin
        summary[WordWidth'(word)] <= |write_free;
      end
    end

    assign word_free[slot] = |summary;

    // Search through a group level when the summary is wider than a word
    if (Groups == 1) begin : gen_flat_search
      logic                 word_found;
      logic [WordWidth-1:0] word_first;

      apl_prio_enc #(
          .WIDTH(Words)
      ) u_word_search (
          .request(summary),
          .found  (word_found),
          .index  (word_first)
      );

      always_ff @(posedge clk) begin
        if (!rst_n) lowest <= '0;
        else lowest <= word_found ? word_first : '0;
      end
    end else begin : gen_group_search
      localparam int unsigned GroupIndexWidth = $clog2(Groups);
      localparam int unsigned BitWidth = $clog2(WordBits);

      logic [Groups*WordBits-1:0] summary_padded;
      logic [         Groups-1:0] group_free;
      logic                       group_found;
      logic [GroupIndexWidth-1:0] group_first;
      logic [GroupIndexWidth-1:0] group_q;
      logic                       bit_found;
      logic [       BitWidth-1:0] bit_first;

      if (Groups * WordBits == Words) begin : gen_full
        assign summary_padded = summary;
      end else begin : gen_pad
        assign summary_padded = {{(Groups * WordBits - Words) {1'b0}}, summary};
      end

      always_comb begin
        for (int group = 0; group < Groups; group++) begin
          group_free[group] = |summary_padded[group*WordBits+:WordBits];
        end
      end

      apl_prio_enc #(
          .WIDTH(Groups)
      ) u_group_search (
          .request(group_free),
          .found  (group_found),
          .index  (group_first)
      );

      apl_prio_enc #(
          .WIDTH(WordBits)
      ) u_bit_search (
          .request(summary_padded[group_q*WordBits+:WordBits]),
          .found  (bit_found),
          .index  (bit_first)
      );

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          group_q <= '0;
          lowest  <= '0;
        end else begin
          group_q <= group_found ? group_first : '0;
          lowest  <= bit_found ? {group_q, bit_first} : '0;
        end
      end
    end

    assign first_word[slot] = WordIndexWidth'(lowest);
  end

  // Tie off the orders past the largest
  for (genvar slot = ORDERS; slot < OrderSlots; slot++) begin : gen_absent
    assign first_word[slot] = '0;
  end

  always_comb begin
    any_free = '0;
    any_free[ORDERS-1:0] = word_free;
  end

endmodule
