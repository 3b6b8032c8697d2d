// Command queue

module apl_command_queue
  import apl_pkg::*;
#(
    localparam int CountWidth = $clog2(CommandQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Push from the command window
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [DescriptorWidth-1:0] push_descriptor,

    // Oldest descriptor, to the dispatcher
    output logic                       head_valid,
    input  logic                       head_ready,
    output logic [DescriptorWidth-1:0] head_descriptor,

    // Register view
    output logic [CountWidth-1:0] count,
    output logic [CountWidth-1:0] space,
    output logic [  SeqWidth-1:0] next_seq
);

  localparam int unsigned SeqLsb = 16;
  localparam int unsigned PointerWidth = $clog2(CommandQueueDepth);

  logic push;
  logic pop;
  logic load;
  logic [DescriptorWidth-1:0] stamped;
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic [CountWidth-1:0] unread;
  logic [CountWidth-1:0] count_next;

  assign push = push_valid && push_ready;
  assign pop  = head_valid && head_ready;

  // Stamp the sequence number over the software value
  always_comb begin
    stamped = push_descriptor;
    stamped[SeqLsb+:SeqWidth] = next_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (push) begin
      next_seq <= next_seq + SeqWidth'(1);
    end
  end

  // Load the next descriptor into the RAM output once the head is free
  // The RAM output register is the head, so it must hold between reads. A push into an empty
  // queue reaches the head one cycle after its write.
  assign load = unread != '0 && (!head_valid || pop);

  apl_ram_1r1w #(
      .DEPTH(CommandQueueDepth),
      .WIDTH(DescriptorWidth)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(write_pointer),
      .wdata(stamped),
      .re   (load),
      .raddr(read_pointer),
      .rdata(head_descriptor)
  );

  // Track occupancy, head included
  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count + CountWidth'(1);
    if (!push && pop) count_next = count - CountWidth'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      unread        <= '0;
      count         <= '0;
      head_valid    <= 1'b0;
      push_ready    <= 1'b0;
    end else begin
      if (push) write_pointer <= write_pointer + PointerWidth'(1);
      if (load) read_pointer <= read_pointer + PointerWidth'(1);
      if (push && !load) unread <= unread + CountWidth'(1);
      if (!push && load) unread <= unread - CountWidth'(1);
      if (load) head_valid <= 1'b1;
      else if (pop) head_valid <= 1'b0;
      count      <= count_next;
      push_ready <= count_next != CountWidth'(CommandQueueDepth);
    end
  end

  assign space = CountWidth'(CommandQueueDepth) - count;

endmodule
