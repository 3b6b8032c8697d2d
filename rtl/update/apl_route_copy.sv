// Route array copier

module apl_route_copy
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Old array, read into the buffer
    input  logic                      read_start,
    input  logic [   BankIdWidth-1:0] bank,
    input  logic [RouteAddrWidth-1:0] old_base,
    input  logic [CopyCountWidth-1:0] count,
    output logic                      read_done,
    output logic                      ecc_error,

    // New array, one word inserted or removed at position
    input  logic                      write_start,
    input  logic [RouteAddrWidth-1:0] new_base,
    input  logic                      insert,
    input  logic [CopyIndexWidth-1:0] position,
    input  logic [     WordWidth-1:0] value,
    output logic                      write_done,

    output logic                               copy_valid,
    input  logic                               copy_taken,
    output logic          [   BankIdWidth-1:0] copy_bank,
    output apl_maint_op_e                      copy_op,
    output logic          [RouteAddrWidth-1:0] copy_addr,
    output logic          [     WordWidth-1:0] copy_data,
    output logic          [ MaintTagWidth-1:0] copy_tag,

    input logic                         read_valid,
    input logic     [MaintTagWidth-1:0] read_tag,
    input logic     [    WordWidth-1:0] read_data,
    input apl_ecc_e                     read_ecc
);

  localparam int unsigned HighDepth = NodeArrayMax;
  localparam int unsigned HighIndexWidth = $clog2(HighDepth);

  typedef enum logic [1:0] {
    CopyIdle,
    CopyRead,
    CopyFetch,
    CopyWrite
  } copy_state_e;

  copy_state_e                        state;
  logic        [  CopyCountWidth-1:0] issued;
  logic        [  CopyCountWidth-1:0] received;
  logic        [  CopyCountWidth-1:0] written;
  logic        [  CopyCountWidth-1:0] total;
  logic        [  CopyIndexWidth-1:0] source;
  logic        [  CopyIndexWidth-1:0] source_next;
  logic        [  CopyIndexWidth-1:0] source_after;
  logic                               copy_response;
  logic        [  CopyIndexWidth-1:0] response_index;
  logic                               inserting;
  logic                               advance;
  logic                               buffer_read;
  logic        [  CopyIndexWidth-1:0] buffer_addr;
  logic        [ResultEntryWidth-1:0] low_word;
  logic        [   HighWordWidth-1:0] high_word;

  assign copy_response  = read_valid && read_tag[MaintTagWidth-1:CopyIndexWidth] == {TagCopy, 1'b0};
  assign response_index = read_tag[CopyIndexWidth-1:0];

  // Read the old array, every read in flight at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CopyIdle;
    end else begin
      case (state)
        CopyIdle: begin
          if (read_start) state <= CopyRead;
          if (write_start) state <= CopyFetch;
        end
        CopyRead:  if (issued == count && received == count) state <= CopyIdle;
        CopyFetch: state <= CopyWrite;
        CopyWrite: if (written == total) state <= CopyIdle;
        default:   state <= CopyIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == CopyIdle && read_start) begin
      issued    <= '0;
      received  <= '0;
      copy_addr <= old_base;
      ecc_error <= 1'b0;
    end

    if (state == CopyRead) begin
      if (copy_valid && copy_taken) begin
        issued    <= issued + 1'b1;
        copy_addr <= copy_addr + 1'b1;
      end
      if (copy_response) begin
        received <= received + 1'b1;
        if (read_ecc == EccUncorrectable) ecc_error <= 1'b1;
      end
    end

    if (state == CopyIdle && write_start) begin
      copy_addr <= new_base;
      written   <= '0;
      total     <= insert ? count + 1'b1 : count - 1'b1;
    end

    if (advance) begin
      written   <= written + 1'b1;
      copy_addr <= copy_addr + 1'b1;
    end
  end

  assign read_done  = state == CopyRead && issued == count && received == count;
  assign write_done = state == CopyWrite && written == total;

  // Keep the old words in the buffer
  // Only child arrays are copied above index 15, so the node fields need half the depth.
  apl_ram_1r1w #(
      .DEPTH(CopyDepth),
      .WIDTH(ResultEntryWidth)
  ) u_low (
      .clk  (clk),
      .we   (copy_response),
      .waddr(response_index),
      .wdata(read_data[ResultEntryWidth-1:0]),
      .re   (buffer_read),
      .raddr(buffer_addr),
      .rdata(low_word)
  );

  apl_ram_1r1w #(
      .DEPTH(HighDepth),
      .WIDTH(HighWordWidth)
  ) u_high (
      .clk  (clk),
      .we   (copy_response && response_index < CopyIndexWidth'(HighDepth)),
      .waddr(response_index[HighIndexWidth-1:0]),
      .wdata(read_data[WordWidth-1:ResultEntryWidth]),
      .re   (buffer_read),
      .raddr(buffer_addr[HighIndexWidth-1:0]),
      .rdata(high_word)
  );

  // Walk the old words, skipping the removed one or pausing at the inserted one
  always_comb begin
    source_after = source_next + 1'b1;
    if (!insert && source_after == position) source_after = source_after + 1'b1;
  end

  assign inserting = insert && written[CopyIndexWidth-1:0] == position;
  assign advance = state == CopyWrite && copy_taken;
  assign buffer_read = (state == CopyFetch) || (advance && !inserting);
  assign buffer_addr = (state == CopyFetch) ? source : source_next;

  always_ff @(posedge clk) begin
    if (state == CopyIdle && write_start) begin
      source <= (!insert && position == '0) ? CopyIndexWidth'(1) : '0;
      source_next <= (!insert && position == '0) ? CopyIndexWidth'(2) :
          (!insert && position == CopyIndexWidth'(1)) ? CopyIndexWidth'(2) : CopyIndexWidth'(1);
    end else if (advance && !inserting) begin
      source <= source_next;
      source_next <= source_after;
    end
  end

  // Drive the requests
  assign copy_valid = (state == CopyRead && issued != count) ||
      (state == CopyWrite && written != total);
  assign copy_bank = bank;
  assign copy_op = (state == CopyRead) ? MaintRead : MaintWrite;
  assign copy_data = inserting ? value : {high_word, low_word};
  assign copy_tag = (state == CopyRead) ? route_tag(TagCopy, issued) : route_tag(TagWrite, '0);

endmodule
