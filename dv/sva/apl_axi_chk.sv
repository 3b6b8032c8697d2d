// AXI4 slave port checker

module apl_axi_chk #(
    parameter int ID_WIDTH   = 4,
    parameter int ADDR_WIDTH = 16,
    parameter int DATA_WIDTH = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    ID_WIDTH-1:0] awid,
    input logic [  ADDR_WIDTH-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    awvalid,
    input logic                    awready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic [DATA_WIDTH/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    wvalid,
    input logic                    wready,
    input logic [    ID_WIDTH-1:0] bid,
    input logic [             1:0] bresp,
    input logic                    bvalid,
    input logic                    bready,
    input logic [    ID_WIDTH-1:0] arid,
    input logic [  ADDR_WIDTH-1:0] araddr,
    input logic [             7:0] arlen,
    input logic [             2:0] arsize,
    input logic [             1:0] arburst,
    input logic                    arvalid,
    input logic                    arready,
    input logic [    ID_WIDTH-1:0] rid,
    input logic [  DATA_WIDTH-1:0] rdata,
    input logic [             1:0] rresp,
    input logic                    rlast,
    input logic                    rvalid,
    input logic                    rready
);

  // Skip the evaluation at time 0, where random initial values can fake a clock edge
  // before the testbench drives reset
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || $time == 0);

  logic write_open;
  logic write_done;
  logic [ID_WIDTH-1:0] write_id;
  logic read_open;
  logic [8:0] read_left;
  logic [ID_WIDTH-1:0] read_id;

  // Hold every valid until ready, with its payload
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AW changed before its handshake");

  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("W changed before its handshake");

  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("B changed before its handshake");

  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("AR changed before its handshake");

  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else $error("R changed before its handshake");

  // Close every handshake in reset
  assert property (disable iff ($time == 0) !rst_n |-> !awready && !wready && !bvalid && !arready
      && !rvalid)
  else $error("AXI4 handshake output high in reset");

  // Keep slave outputs known
  assert property (!$isunknown({awready, wready, bvalid, arready, rvalid}))
  else $error("AXI4 handshake output is unknown");

  // Track the write burst and its response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      write_done <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        write_open <= 1'b1;
        write_id   <= awid;
      end
      if (wvalid && wready && wlast) begin
        write_open <= 1'b0;
        write_done <= 1'b1;
      end
      if (bvalid && bready) write_done <= 1'b0;
    end
  end

  assert property (wvalid && wready |-> write_open)
  else $error("W beat accepted outside a burst");

  assert property (bvalid |-> write_done && bid == write_id)
  else $error("B before the last W beat or with the wrong ID");

  // Return exactly awlen + 1 read beats, the last with rlast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      read_left <= '0;
    end else begin
      if (arvalid && arready) begin
        read_open <= 1'b1;
        read_left <= {1'b0, arlen} + 9'd1;
        read_id   <= arid;
      end else if (rvalid && rready) begin
        read_left <= read_left - 9'd1;
        if (rlast) read_open <= 1'b0;
      end
    end
  end

  assert property (rvalid |-> read_open && rid == read_id)
  else $error("R beat outside a burst or with the wrong ID");

  assert property (rvalid |-> rlast == (read_left == 9'd1))
  else $error("rlast on the wrong beat");

  assert property (arvalid && arready |-> !read_open)
  else $error("read burst accepted while another is open");

endmodule
