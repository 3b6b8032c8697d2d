// RAM testbench wrapper

module apl_ram_tb (
    input  logic         clk,
    input  logic [  2:0] sp_select,
    input  logic         sp_en,
    input  logic         sp_we,
    input  logic [ 12:0] sp_addr,
    input  logic [199:0] sp_wdata,
    output logic [199:0] sp_rdata,
    input  logic [  2:0] tp_select,
    input  logic         tp_we,
    input  logic [  8:0] tp_waddr,
    input  logic [137:0] tp_wdata,
    input  logic         tp_re,
    input  logic [  8:0] tp_raddr,
    output logic [137:0] tp_rdata
);

  localparam int SinglePorts = 5;
  localparam int SingleDepths[SinglePorts] = '{64, 4096, 512, 8192, 300};
  localparam int SingleWidths[SinglePorts] = '{32, 39, 200, 80, 40};
  localparam int TwoPorts = 6;
  localparam int TwoPortDepths[TwoPorts] = '{16, 128, 200, 512, 40, 32};
  localparam int TwoPortWidths[TwoPorts] = '{32, 64, 100, 72, 138, 138};

  logic [199:0] sp_lane_rdata[SinglePorts];
  logic [137:0] tp_lane_rdata[TwoPorts];

  // Place every single-port shape, enabling only the selected one
  for (genvar lane = 0; lane < SinglePorts; lane++) begin : gen_sp
    localparam int Depth = SingleDepths[lane];
    localparam int Width = SingleWidths[lane];
    localparam int AddrWidth = $clog2(Depth);

    logic [Width-1:0] rdata;

    apl_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk  (clk),
        .en   (sp_en && sp_select == 3'(lane)),
        .we   (sp_we),
        .addr (sp_addr[AddrWidth-1:0]),
        .wdata(sp_wdata[Width-1:0]),
        .rdata(rdata)
    );

    assign sp_lane_rdata[lane] = {{(200 - Width) {1'b0}}, rdata};
  end

  // Place every two-port shape, enabling only the selected one
  for (genvar lane = 0; lane < TwoPorts; lane++) begin : gen_tp
    localparam int Depth = TwoPortDepths[lane];
    localparam int Width = TwoPortWidths[lane];
    localparam int AddrWidth = $clog2(Depth);

    logic [Width-1:0] rdata;

    apl_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_ram (
        .clk  (clk),
        .we   (tp_we && tp_select == 3'(lane)),
        .waddr(tp_waddr[AddrWidth-1:0]),
        .wdata(tp_wdata[Width-1:0]),
        .re   (tp_re && tp_select == 3'(lane)),
        .raddr(tp_raddr[AddrWidth-1:0]),
        .rdata(rdata)
    );

    assign tp_lane_rdata[lane] = {{(138 - Width) {1'b0}}, rdata};
  end

  // Show the selected read data
  always_comb begin
    sp_rdata = '0;
    tp_rdata = '0;
    for (int lane = 0; lane < SinglePorts; lane++) begin
      if (sp_select == 3'(lane)) sp_rdata = sp_lane_rdata[lane];
    end
    for (int lane = 0; lane < TwoPorts; lane++) begin
      if (tp_select == 3'(lane)) tp_rdata = tp_lane_rdata[lane];
    end
  end

endmodule
