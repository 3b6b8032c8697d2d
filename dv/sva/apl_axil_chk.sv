// AXI4-Lite slave port checker

module apl_axil_chk #(
    parameter int ADDR_WIDTH = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ADDR_WIDTH-1:0] awaddr,
    input logic                  awvalid,
    input logic                  awready,
    input logic [          31:0] wdata,
    input logic [           3:0] wstrb,
    input logic                  wvalid,
    input logic                  wready,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [ADDR_WIDTH-1:0] araddr,
    input logic                  arvalid,
    input logic                  arready,
    input logic [          31:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rvalid,
    input logic                  rready
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic [1:0] addresses;
  logic [1:0] data;
  logic [1:0] reads;

  // Hold every valid until ready, with its payload
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr))
  else $error("AW changed before its handshake");

  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb}))
  else $error("W changed before its handshake");

  assert property (bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("B changed before its handshake");

  assert property (arvalid && !arready |=> arvalid && $stable(araddr))
  else $error("AR changed before its handshake");

  assert property (rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
  else $error("R changed before its handshake");

  // Close every handshake in reset
  assert property (disable iff ($time == 0) !rst_n |-> !awready && !wready && !bvalid && !arready
      && !rvalid)
  else $error("AXI4-Lite handshake output high in reset");

  // Count requests waiting for their response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addresses <= '0;
      data <= '0;
      reads <= '0;
    end else begin
      addresses <= addresses + 2'(awvalid && awready) - 2'(bvalid && bready);
      data <= data + 2'(wvalid && wready) - 2'(bvalid && bready);
      reads <= reads + 2'(arvalid && arready) - 2'(rvalid && rready);
    end
  end

  // Answer each request once, always OKAY
  assert property (bvalid |-> addresses != '0 && data != '0 && bresp == 2'b00)
  else $error("write response without a request");

  assert property (rvalid |-> reads != '0 && rresp == 2'b00)
  else $error("read response without a request");

  assert property (addresses <= 2'd2 && data <= 2'd2 && reads <= 2'd1)
  else $error("too many requests accepted ahead of their responses");

endmodule
