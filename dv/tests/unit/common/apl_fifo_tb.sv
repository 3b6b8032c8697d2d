// FIFO, skid buffer and RAM queue testbench wrapper

module apl_fifo_tb (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 3:0] select,
    input  logic        in_valid,
    output logic        in_ready,
    input  logic [71:0] in_data,
    output logic        out_valid,
    input  logic        out_ready,
    output logic [71:0] out_data,
    output logic [ 8:0] count
);

  localparam int Fifos = 6;
  localparam int FifoWidths[Fifos] = '{8, 16, 32, 64, 72, 40};
  localparam int FifoDepths[Fifos] = '{2, 5, 16, 128, 100, 256};
  localparam int SkidWidth = 24;
  localparam int Queues = 3;
  localparam int QueueWidths[Queues] = '{72, 72, 16};
  localparam int QueueDepths[Queues] = '{64, 64, 4};
  localparam bit QueueRegisters[Queues] = '{1'b0, 1'b1, 1'b1};
  localparam int Lanes = Fifos + 1 + Queues;

  logic lane_in_ready[Lanes];
  logic lane_out_valid[Lanes];
  logic [71:0] lane_out_data[Lanes];
  logic [8:0] lane_count[Lanes];

  // Place every FIFO shape, driving only the selected one
  for (genvar lane = 0; lane < Fifos; lane++) begin : gen_fifo
    localparam int Width = FifoWidths[lane];
    localparam int Depth = FifoDepths[lane];

    logic [Width-1:0] data;
    logic [$clog2(Depth+1)-1:0] level;

    apl_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid && select == 4'(lane)),
        .in_ready (lane_in_ready[lane]),
        .in_data  (in_data[Width-1:0]),
        .out_valid(lane_out_valid[lane]),
        .out_ready(out_ready && select == 4'(lane)),
        .out_data (data),
        .count    (level)
    );

    assign lane_out_data[lane] = {{(72 - Width) {1'b0}}, data};
    assign lane_count[lane] = {{(9 - $bits(level)) {1'b0}}, level};
  end

  // Place the skid buffer last
  logic [SkidWidth-1:0] skid_data;

  apl_skid #(
      .WIDTH(SkidWidth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && select == 4'(Fifos)),
      .in_ready (lane_in_ready[Fifos]),
      .in_data  (in_data[SkidWidth-1:0]),
      .out_valid(lane_out_valid[Fifos]),
      .out_ready(out_ready && select == 4'(Fifos)),
      .out_data (skid_data)
  );

  assign lane_out_data[Fifos] = {{(72 - SkidWidth) {1'b0}}, skid_data};
  assign lane_count[Fifos] = '0;

  // Place the RAM queues after the skid buffer
  for (genvar queue = 0; queue < Queues; queue++) begin : gen_queue
    localparam int Lane = Fifos + 1 + queue;
    localparam int Width = QueueWidths[queue];
    localparam int Depth = QueueDepths[queue];

    logic [Width-1:0] data;
    logic [$clog2(Depth+1)-1:0] level;

    apl_ram_queue #(
        .WIDTH         (Width),
        .DEPTH         (Depth),
        .WRITE_REGISTER(QueueRegisters[queue])
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid && select == 4'(Lane)),
        .in_ready (lane_in_ready[Lane]),
        .in_data  (in_data[Width-1:0]),
        .out_valid(lane_out_valid[Lane]),
        .out_ready(out_ready && select == 4'(Lane)),
        .out_data (data),
        .count    (level)
    );

    assign lane_out_data[Lane] = {{(72 - Width) {1'b0}}, data};
    assign lane_count[Lane] = {{(9 - $bits(level)) {1'b0}}, level};
  end

  // Show the selected instance
  always_comb begin
    in_ready  = 1'b0;
    out_valid = 1'b0;
    out_data  = '0;
    count     = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (select == 4'(lane)) begin
        in_ready  = lane_in_ready[lane];
        out_valid = lane_out_valid[lane];
        out_data  = lane_out_data[lane];
        count     = lane_count[lane];
      end
    end
  end

endmodule
