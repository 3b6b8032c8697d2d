// Single-port RAM

module apl_ram_sp
  import apl_macro_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  localparam apl_macro_kind_e Kind = MacroSinglePort;

  if (DEPTH * WIDTH <= FlopLimit) begin : gen_flop
    logic [WIDTH-1:0] mem[DEPTH];

    // Access flop array
    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) rdata <= mem[addr];
    end

  end else begin : gen_macro
    localparam int Macro = pick_macro(Kind, DEPTH, WIDTH);
    localparam int MacroDepth = macro_depth(Kind, Macro);
    localparam int MacroWidth = macro_width(Kind, Macro);
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int RowSlots = 2 ** RowWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [Columns*MacroWidth-1:0] macro_wdata;
    logic [RowWidth-1:0] row;
    // verilator lint_off UNUSEDSIGNAL
    // Pad bits of the last column and the spare slot of a single row are never read.
    logic [Columns*MacroWidth-1:0] row_rdata[RowSlots];
    // verilator lint_on UNUSEDSIGNAL

    // Split address into row and macro word
    if (Rows > 1) begin : gen_rows
      assign row = addr[AddrWidth-1:MacroAddrWidth];
      assign macro_addr = addr[MacroAddrWidth-1:0];
    end else begin : gen_single_row
      assign row = '0;
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr};
    end

    assign macro_wdata = {{(Columns * MacroWidth - WIDTH) {1'b0}}, wdata};

    // Tile macros
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic select;

      assign select = en && row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = macro_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Macro)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          2: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          4: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          5: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          6: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
          default:
          begin : gen_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rdata),
                .addr_in(macro_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (select)
            );
          end
        endcase
      end
    end

    // Tie off row slots past the last row
    for (genvar r = Rows; r < RowSlots; r++) begin : gen_empty_row
      assign row_rdata[r] = '0;
    end

    // Select the row read last cycle
    if (Rows > 1) begin : gen_row_mux
      logic [RowWidth-1:0] row_q;

      always_ff @(posedge clk) begin
        if (en) row_q <= row;
      end

      assign rdata = row_rdata[row_q][WIDTH-1:0];
    end else begin : gen_row_pass
      assign rdata = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
