// Buddy free bitmap of one size class

module apl_buddy_bitmap
  import apl_pkg::*;
#(
    parameter int unsigned BLOCKS = 64,
    parameter bit INIT_FREE = 1'b0,
    localparam int unsigned WordBits = 64,
    localparam int unsigned Words = (BLOCKS + WordBits - 1) / WordBits,
    localparam int unsigned WordWidth = width_of(Words),
    localparam int unsigned CodeWidth = WordBits + secded_check_bits(WordBits)
) (
    input logic clk,
    input logic rst_n,

    // Init sweep, address k in cycle k
    output logic sweep_done,

    // Lowest word with a free block
    output logic                 any_free,
    output logic [WordWidth-1:0] first_word,

    // Word read, registered two cycles later in free polarity
    input  logic                 read,
    input  logic [WordWidth-1:0] read_word,
    output logic [ WordBits-1:0] read_free,
    output logic [WordWidth-1:0] read_index,
    output logic                 read_single,
    output logic                 read_double,

    // Stored word with its check bits, in the cycle after the read
    output logic [CodeWidth-1:0] stored_code,

    // Write of the word read last
    input logic                 write,
    input logic [ WordBits-1:0] write_free,
    input logic                 write_raw,
    input logic [CodeWidth-1:0] raw_code
);

  localparam int unsigned Groups = (Words + WordBits - 1) / WordBits;
  localparam int unsigned TailBlocks = BLOCKS % WordBits;

  logic [    Words-1:0] summary;

  logic                 sweep;
  logic [WordWidth-1:0] sweep_word;
  logic                 ram_enable;
  logic                 ram_write;
  logic [WordWidth-1:0] ram_addr;
  logic [ WordBits-1:0] stored;
  logic [CodeWidth-1:0] encoded;
  logic [CodeWidth-1:0] ram_wdata;
  logic [CodeWidth-1:0] ram_rdata;
  logic [ WordBits-1:0] decoded;
  logic                 single_error;
  logic                 double_error;
  logic                 read_p1;
  logic [WordWidth-1:0] read_word_p1;

  // Mask the bits past the last block, which the inverted class would otherwise show as free
  function automatic logic [WordBits-1:0] valid_bits(input logic [WordWidth-1:0] word);
    if (TailBlocks != 0 && word == WordWidth'(Words - 1)) return (WordBits'(1) << TailBlocks) - 1;
    return '1;
  endfunction

  // Sweep every word after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_word <= '0;
      sweep_done <= 1'b0;
    end else if (sweep) begin
      sweep_word <= sweep_word + WordWidth'(1);
      sweep_done <= sweep_word == WordWidth'(Words - 1);
    end
  end

  assign sweep = !sweep_done;

  assign any_free = |summary;

  // Search the lowest free word, through a group level when the summary is wider than a word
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
      if (!rst_n) first_word <= '0;
      else first_word <= word_found ? word_first : '0;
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
        group_q    <= '0;
        first_word <= '0;
      end else begin
        group_q    <= group_found ? group_first : '0;
        first_word <= bit_found ? {group_q, bit_first} : '0;
      end
    end
  end

  // Drive the RAM port
  assign ram_enable = sweep || read || write;
  assign ram_write  = sweep || write;

  always_comb begin
    if (sweep) ram_addr = sweep_word;
    else if (read) ram_addr = read_word;
    else ram_addr = read_index;
  end

  // Store the class inverted (1 taken) when it starts free, so that the zero words of the init
  // sweep leave every block of it free.
  assign stored = INIT_FREE ? ~write_free : write_free;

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
      .DEPTH(Words),
      .WIDTH(CodeWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Correct and register the read word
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
    if (read) read_word_p1 <= read_word;
  end

  always_ff @(posedge clk) begin
    if (read_p1) begin
      read_free   <= (INIT_FREE ? ~decoded : decoded) & valid_bits(read_word_p1);
      read_index  <= read_word_p1;
      read_single <= single_error;
      read_double <= double_error;
    end
  end

  // Keep one summary bit per word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary <= {Words{INIT_FREE}};
    end else if (write && !write_raw) begin
      summary[read_index] <= |write_free;
    end
  end

endmodule
