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

    // One pulse per command handed to an engine or completed by the dispatcher
    input logic dispatched,

    // Register view
    output logic [CountWidth-1:0] count,
    output logic [CountWidth-1:0] space,
    output logic [  SeqWidth-1:0] next_seq
);

  logic push;
  logic [DescriptorWidth-1:0] stamped;
  logic [CountWidth-1:0] count_next;
  // verilator lint_off UNUSEDSIGNAL
  // The RAM queue never holds more than count, so its own ready and count are not needed.
  logic queue_ready;
  logic [CountWidth-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  assign push = push_valid && push_ready;

  // Stamp the sequence number over the software value
  always_comb begin
    stamped = push_descriptor;
    stamped[DescriptorSeqLsb+:SeqWidth] = next_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (push) begin
      next_seq <= next_seq + SeqWidth'(1);
    end
  end

  // Write the register files from a register. Fed from the ports, their 1,024 write pins need a
  // hold buffer each and crowd the routing of the layout unit.
  apl_ram_queue #(
      .WIDTH         (DescriptorWidth),
      .DEPTH         (CommandQueueDepth),
      .WRITE_REGISTER(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (stamped),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_descriptor),
      .count    (queue_count)
  );

  // Count each descriptor from its push until its dispatch
  // The dispatcher's skid buffer holds up to two descriptors read from the RAM queue, and they
  // still take queue slots, so that CMD_SPACE and the push ready cover them.
  always_comb begin
    count_next = count;
    if (push && !dispatched) count_next = count + CountWidth'(1);
    if (!push && dispatched) count_next = count - CountWidth'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count      <= '0;
      push_ready <= 1'b0;
    end else begin
      count      <= count_next;
      push_ready <= count_next != CountWidth'(CommandQueueDepth);
    end
  end

  assign space = CountWidth'(CommandQueueDepth) - count;

endmodule
