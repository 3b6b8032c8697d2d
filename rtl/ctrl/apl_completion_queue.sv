// Completion queue

module apl_completion_queue
  import apl_pkg::*;
#(
    localparam int CountWidth = $clog2(CompletionQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Post from the commit sequencer
    input  logic            post_valid,
    output logic            post_ready,
    input  apl_completion_t post_record,

    // Oldest record, to the completion window
    output logic            head_valid,
    input  logic            head_pop,
    output apl_completion_t head_record,

    // Register view and interrupt source
    output logic [CountWidth-1:0] count,
    output logic [  SeqWidth-1:0] next_seq
);

  // Count posts, which follow sequence order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (post_valid && post_ready) begin
      next_seq <= next_seq + SeqWidth'(1);
    end
  end

  apl_ram_queue #(
      .WIDTH(CompletionWidth),
      .DEPTH(CompletionQueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (post_valid),
      .in_ready (post_ready),
      .in_data  (post_record),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_record),
      .count    (count)
  );

endmodule
