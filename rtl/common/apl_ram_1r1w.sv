// Two-port RAM, one read and one write

module apl_ram_1r1w
  import apl_macro_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata
);

  localparam apl_macro_kind_e Kind = MacroRegisterFile;

  if (DEPTH * WIDTH <= FlopLimit) begin : gen_flop
    logic [WIDTH-1:0] mem[DEPTH];

    // Access flop array
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
      if (re) rdata <= mem[raddr];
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

    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [Columns*MacroWidth-1:0] macro_wdata;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    // verilator lint_off UNUSEDSIGNAL
    // Pad bits of the last column and the spare slot of a single row are never read.
    logic [Columns*MacroWidth-1:0] row_rdata[RowSlots];
    // verilator lint_on UNUSEDSIGNAL

    // Split addresses into row and macro word
    if (Rows > 1) begin : gen_rows
      assign write_row = waddr[AddrWidth-1:MacroAddrWidth];
      assign read_row = raddr[AddrWidth-1:MacroAddrWidth];
      assign macro_waddr = waddr[MacroAddrWidth-1:0];
      assign macro_raddr = raddr[MacroAddrWidth-1:0];
    end else begin : gen_single_row
      assign write_row = '0;
      assign read_row = '0;
      assign macro_waddr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, waddr};
      assign macro_raddr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, raddr};
    end

    assign macro_wdata = {{(Columns * MacroWidth - WIDTH) {1'b0}}, wdata};

    // Tile register files
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic write_select;
      logic read_select;

      assign write_select = we && write_row == RowWidth'(r);
      assign read_select  = re && read_row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = macro_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Macro)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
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
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (re) read_row_q <= read_row;
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : gen_row_pass
      assign rdata = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
