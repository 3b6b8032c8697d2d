// Port mismatches against a library wrapper
module port_child(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  reg [3:0] y;
  always @(posedge clk)
    y <= a;
endmodule

module port_match(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  port_child u_child (
    .a(a),
    .clk(clk),
    .y(y)
  );
endmodule

module port_missing(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  port_child u_child (
    .clk(clk),
    .y(y)
  );
endmodule

module port_extra(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  port_child u_child (
    .a(a),
    .b(a),
    .clk(clk),
    .y(y)
  );
endmodule

module port_empty(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  port_child u_child (
    .a(),
    .clk(clk),
    .y(y)
  );
endmodule

module port_narrow(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  port_child u_child (
    .a(a[2:0]),
    .clk(clk),
    .y(y)
  );
endmodule

module port_wide(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [3:0] y;
  wire [3:0] y;
  wire [5:0] wide;
  port_child u_child (
    .a(a),
    .clk(clk),
    .y(wide)
  );
  assign y = wide[3:0];
endmodule

module port_top(clk, a, y);
  input clk;
  wire clk;
  input [3:0] a;
  wire [3:0] a;
  output [23:0] y;
  wire [23:0] y;
  port_match u_match (
    .a(a),
    .clk(clk),
    .y(y[3:0])
  );
  port_missing u_missing (
    .a(a),
    .clk(clk),
    .y(y[7:4])
  );
  port_extra u_extra (
    .a(a),
    .clk(clk),
    .y(y[11:8])
  );
  port_empty u_empty (
    .a(a),
    .clk(clk),
    .y(y[15:12])
  );
  port_narrow u_narrow (
    .a(a),
    .clk(clk),
    .y(y[19:16])
  );
  port_wide u_wide (
    .a(a),
    .clk(clk),
    .y(y[23:20])
  );
endmodule
