// Synchronous FIFO

module apl_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam int FlopLimit = 4096;

  logic push;
  logic pop;
  logic load;
  logic [CountWidth-1:0] count_next;

  // Check parameters
  if (DEPTH < 2) begin : gen_depth_check
    $error("apl_fifo needs DEPTH of at least 2, got %0d", DEPTH);
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign load = !out_valid || out_ready;

  // Track occupancy
  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count + CountWidth'(1);
    if (!push && pop) count_next = count - CountWidth'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      in_ready <= 1'b0;
    end else begin
      count    <= count_next;
      in_ready <= count_next != CountWidth'(DEPTH);
    end
  end

  if (DEPTH * WIDTH <= FlopLimit) begin : gen_flop
    // Size the array one short, because the output register holds the oldest entry
    localparam int MemDepth = DEPTH - 1;
    localparam int PointerWidth = (MemDepth > 1) ? $clog2(MemDepth) : 1;

    logic [WIDTH-1:0] mem[MemDepth];
    logic [PointerWidth-1:0] write_pointer;
    logic [PointerWidth-1:0] read_pointer;
    logic mem_empty;

    function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer);
      return (pointer == PointerWidth'(MemDepth - 1)) ? '0 : pointer + PointerWidth'(1);
    endfunction

    // Infer an empty array from count, because only the oldest entry sits outside it
    assign mem_empty = count < CountWidth'(2);

    // Move pointers and output flag
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        out_valid     <= 1'b0;
      end else begin
        if (push && !(load && mem_empty)) write_pointer <= advance(write_pointer);
        if (load && !mem_empty) read_pointer <= advance(read_pointer);
        if (load) out_valid <= push || !mem_empty;
      end
    end

    // Store input, bypassing the array when it is empty
    always_ff @(posedge clk) begin
      if (push && !(load && mem_empty)) mem[write_pointer] <= in_data;
      if (load && !mem_empty) out_data <= mem[read_pointer];
      else if (load && push) out_data <= in_data;
    end

  end else begin : gen_ram
    localparam int AddrWidth = $clog2(DEPTH);

    logic [AddrWidth-1:0] write_pointer;
    logic [AddrWidth-1:0] read_pointer;
    logic [CountWidth-1:0] ram_count;
    logic ram_empty;
    logic ram_write;
    logic ram_read;
    logic [WIDTH-1:0] ram_rdata;
    logic read_pending;
    logic spare_valid;
    logic [WIDTH-1:0] spare_data;
    logic [1:0] stage_count;
    logic stage_room;
    logic bypass;
    logic incoming_valid;
    logic [WIDTH-1:0] incoming_data;

    function automatic logic [AddrWidth-1:0] advance(logic [AddrWidth-1:0] pointer);
      return (pointer == AddrWidth'(DEPTH - 1)) ? '0 : pointer + AddrWidth'(1);
    endfunction

    // Count output, spare and pending read
    assign stage_count = 2'(out_valid) + 2'(spare_valid) + 2'(read_pending);

    // Let a pop free a stage slot in the same cycle to keep full rate. This puts out_ready on the
    // RAM enable path.
    assign stage_room = stage_count < 2'd2 || (stage_count == 2'd2 && pop);

    // Prefetch from the RAM, or bypass it when nothing older waits
    assign ram_empty = ram_count == '0;
    assign ram_read = !ram_empty && stage_room;
    assign bypass = push && ram_empty && !read_pending && stage_room;
    assign ram_write = push && !bypass;
    assign incoming_valid = read_pending || bypass;
    assign incoming_data = read_pending ? ram_rdata : in_data;

    // Reads only take words counted a cycle earlier and cannot meet the write of the same word.
    apl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_pointer),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(read_pointer),
        .rdata(ram_rdata)
    );

    // Move pointers and stage flags
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        ram_count     <= '0;
        read_pending  <= 1'b0;
        spare_valid   <= 1'b0;
        out_valid     <= 1'b0;
      end else begin
        if (ram_write) write_pointer <= advance(write_pointer);
        if (ram_read) read_pointer <= advance(read_pointer);
        if (ram_write && !ram_read) ram_count <= ram_count + CountWidth'(1);
        if (!ram_write && ram_read) ram_count <= ram_count - CountWidth'(1);
        read_pending <= ram_read;
        if (load) begin
          out_valid   <= spare_valid || incoming_valid;
          spare_valid <= spare_valid && incoming_valid;
        end else if (incoming_valid) begin
          spare_valid <= 1'b1;
        end
      end
    end

    // Shift data through spare and output
    always_ff @(posedge clk) begin
      if (load && spare_valid) out_data <= spare_data;
      else if (load && incoming_valid) out_data <= incoming_data;
      if (incoming_valid && (spare_valid || !load)) spare_data <= incoming_data;
    end
  end

endmodule
