// ECC error counters and error log

module apl_error_log
  import apl_pkg::*;
#(
    parameter int unsigned EVENTS = 4,
    localparam int LogCountWidth = $clog2(ErrorLogDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Error sidebands, in ascending table id order with allocators last
    input apl_bank_error_t [EVENTS-1:0] error_event,
    input apl_table_t      [EVENTS-1:0] error_table,

    // Register actions
    input logic pop,
    input logic clear_single,
    input logic clear_double,
    input logic clear_dropped,

    // Register view
    output logic              [              31:0] single_count,
    output logic              [              31:0] double_count,
    output logic              [ LogCountWidth-1:0] entries,
    output logic              [              15:0] dropped,
    output logic                                   head_valid,
    output apl_table_t                             head_table,
    output apl_error_source_e                      head_source,
    output logic              [TableAddrWidth-1:0] head_addr,

    // Interrupt sources
    output logic single_seen,
    output logic double_seen,
    output logic drop_seen
);

  localparam int EventCountWidth = $clog2(EVENTS + 1);
  localparam int ShiftWidth = (EVENTS > 1) ? $clog2(EVENTS) : 1;
  localparam int Levels = (EVENTS > 1) ? $clog2(EVENTS) : 0;
  localparam int Depth = ErrorLogDepth;

  typedef struct packed {
    apl_table_t                table_id;
    apl_error_source_e         source;
    logic [TableAddrWidth-1:0] addr;
  } entry_t;

  typedef struct packed {
    logic                  valid;
    logic [ShiftWidth-1:0] shift;
    entry_t                entry;
  } lane_t;

  logic [EVENTS-1:0] single_hit;
  logic [EVENTS-1:0] double_hit;
  logic [EventCountWidth-1:0] single_events;
  logic [EventCountWidth-1:0] double_events;
  logic [EventCountWidth-1:0] single_events_q;
  logic [EventCountWidth-1:0] double_events_q;
  logic [ShiftWidth-1:0] gaps[EVENTS];
  lane_t [EVENTS-1:0] lanes_q;
  lane_t [EVENTS-1:0] packed_lanes;
  logic [EventCountWidth-1:0] found_q;
  entry_t [Depth-1:0] found_entries_q;

  entry_t [Depth-1:0] log_entries;
  logic [LogCountWidth-1:0] log_count;
  entry_t newest;
  logic popping;
  logic [LogCountWidth-1:0] kept;
  logic skip;
  logic [EventCountWidth-1:0] offered;
  logic [LogCountWidth-1:0] room;
  logic [LogCountWidth-1:0] taken;
  logic [EventCountWidth-1:0] refused;

  // Split events into corrected and uncorrectable
  always_comb begin
    for (int port = 0; port < EVENTS; port++) begin
      single_hit[port] = error_event[port].valid && !error_event[port].double_error;
      double_hit[port] = error_event[port].valid && error_event[port].double_error;
    end
  end

  apl_popcount #(
      .WIDTH(EVENTS)
  ) u_single_count (
      .bits (single_hit),
      .count(single_events)
  );

  apl_popcount #(
      .WIDTH(EVENTS)
  ) u_double_count (
      .bits (double_hit),
      .count(double_events)
  );

  // Count the gaps below each uncorrectable event with a log-depth scan
  always_comb begin
    logic [ShiftWidth-1:0] scan[EVENTS];
    scan[0] = '0;
    for (int port = 1; port < EVENTS; port++) scan[port] = ShiftWidth'(!double_hit[port-1]);
    for (int level = 0; level < Levels; level++) begin
      for (int port = EVENTS - 1; port >= (1 << level); port--) begin
        scan[port] = scan[port] + scan[port-(1<<level)];
      end
    end
    gaps = scan;
  end

  // Register the events with their gaps
  always_ff @(posedge clk) begin
    for (int port = 0; port < EVENTS; port++) begin
      lanes_q[port].shift <= gaps[port];
      lanes_q[port].entry <= '{
          table_id: error_table[port],
          source: error_event[port].source,
          addr: error_event[port].addr
      };
      lanes_q[port].valid <= rst_n && double_hit[port];
    end
    if (!rst_n) begin
      single_events_q <= '0;
      double_events_q <= '0;
    end else begin
      single_events_q <= single_events;
      double_events_q <= double_events;
    end
  end

  // Pack the events to the front, low shift bit first
  // Taking the shift bits from the lowest up keeps the lanes in order and never lets two
  // events meet in one position.
  always_comb begin
    lane_t [EVENTS-1:0] stage;
    lane_t [EVENTS-1:0] next;
    stage = lanes_q;
    for (int level = 0; level < Levels; level++) begin
      for (int position = 0; position < EVENTS; position++) begin
        next[position] = '0;
        if (stage[position].valid && !stage[position].shift[level]) begin
          next[position] = stage[position];
        end
        if (position + (1 << level) < EVENTS) begin
          if (stage[position+(1<<level)].valid && stage[position+(1<<level)].shift[level]) begin
            next[position] = stage[position+(1<<level)];
          end
        end
      end
      stage = next;
    end
    packed_lanes = stage;
  end

  // Register the first entries of the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q <= '0;
    end else begin
      found_q <= double_events_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      found_entries_q[slot] <= (slot < EVENTS) ? packed_lanes[slot].entry : '0;
    end
  end

  // Drop the first entry when it repeats the newest one left in the log
  // Later entries of one cycle come from other tables, so only the first can repeat. A pop in
  // the same cycle goes first, and the entry it removes is no longer in the log.
  assign popping = pop && log_count != '0;
  assign kept = log_count - LogCountWidth'(popping);
  assign skip = found_q != '0 && kept != '0 && found_entries_q[0] == newest;
  assign offered = found_q - EventCountWidth'(skip);
  assign room = LogCountWidth'(Depth) - kept;
  assign taken = (int'(room) < int'(offered)) ? room : LogCountWidth'(int'(offered));
  assign refused = EventCountWidth'(int'(offered) - int'(taken));

  // Shift out the oldest entry and append the new ones behind the kept ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_count <= '0;
    end else begin
      log_count <= kept + taken;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (slot >= int'(kept) && slot < int'(kept) + int'(taken)) begin
        log_entries[slot] <= found_entries_q[slot-int'(kept)+int'(skip)];
      end else if (popping && slot < Depth - 1) begin
        log_entries[slot] <= log_entries[slot+1];
      end
    end
    if (taken != '0) newest <= found_entries_q[int'(taken)-1+int'(skip)];
  end

  assign entries = log_count;
  assign head_valid = log_count != '0;
  assign head_table = log_entries[0].table_id;
  assign head_source = log_entries[0].source;
  assign head_addr = log_entries[0].addr;

  // Count errors and drops, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      single_count <= '0;
      double_count <= '0;
      dropped      <= '0;
    end else begin
      single_count <= saturate32(clear_single ? '0 : single_count, 32'(single_events_q));
      double_count <= saturate32(clear_double ? '0 : double_count, 32'(double_events_q));
      dropped <= 16'(saturate32(clear_dropped ? '0 : 32'(dropped), 32'(refused), 16'hFFFF));
    end
  end

  function automatic logic [31:0] saturate32(input logic [31:0] value, input logic [31:0] increment,
                                             input logic [31:0] limit = '1);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return (sum > {1'b0, limit}) ? limit : sum[31:0];
  endfunction

  assign single_seen = single_events_q != '0;
  assign double_seen = double_events_q != '0;
  assign drop_seen   = refused != '0;

endmodule
