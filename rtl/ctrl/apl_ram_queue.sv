// Queue with its head in the RAM output

module apl_ram_queue #(
    parameter int WIDTH = 256,
    parameter int DEPTH = 32,
    // Write each entry to the RAM one cycle after its push, from a register, so that no macro
    // write pin is timed from the ports. The head then sees an entry one cycle later.
    parameter bit WRITE_REGISTER = 1'b0,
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

  localparam int PointerWidth = $clog2(DEPTH);

  logic push;
  logic pop;
  logic load;
  logic write_valid;
  logic [PointerWidth-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic refresh;
  logic [PointerWidth-1:0] read_address;
  logic [CountWidth-1:0] unread;
  logic [CountWidth-1:0] count_next;

  // Check parameters
  if (DEPTH < 2 || DEPTH != 2 ** PointerWidth) begin : gen_depth_check
    $error("apl_ram_queue needs a power-of-two DEPTH of at least 2, got %0d", DEPTH);
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Register the RAM write
  // The valid bit is reset, because a push taken at the edge that starts a reset would otherwise
  // be written after it and counted as a head entry.
  if (WRITE_REGISTER) begin : gen_write_register
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_valid <= 1'b0;
      end else begin
        write_valid <= push;
      end
    end

    always_ff @(posedge clk) begin
      write_address <= write_pointer;
      write_data    <= in_data;
    end
  end else begin : gen_write_direct
    assign write_valid   = push;
    assign write_address = write_pointer;
    assign write_data    = in_data;
  end

  // Load the next entry into the RAM output once the head is free
  // The RAM output register is the head. A waiting head is read again in every cycle, because a
  // macro's read data is not defined while it is not enabled. Only entries already written count
  // as unread, so a load never reads the word being written in the same cycle.
  assign load = unread != '0 && (!out_valid || pop);
  assign refresh = out_valid && !pop;
  assign read_address = load ? read_pointer : read_pointer - PointerWidth'(1);

  apl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_address),
      .wdata(write_data),
      .re   (load || refresh),
      .raddr(read_address),
      .rdata(out_data)
  );

  // Track occupancy, counting an entry from its push
  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count + CountWidth'(1);
    if (!push && pop) count_next = count - CountWidth'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      unread        <= '0;
      count         <= '0;
      out_valid     <= 1'b0;
      in_ready      <= 1'b0;
    end else begin
      if (push) write_pointer <= write_pointer + PointerWidth'(1);
      if (load) read_pointer <= read_pointer + PointerWidth'(1);
      if (write_valid && !load) unread <= unread + CountWidth'(1);
      if (!write_valid && load) unread <= unread - CountWidth'(1);
      if (load) out_valid <= 1'b1;
      else if (pop) out_valid <= 1'b0;
      count    <= count_next;
      in_ready <= count_next != CountWidth'(DEPTH);
    end
  end

endmodule
