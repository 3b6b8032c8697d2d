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
    output logic drop_without_pop,
    output logic drop_with_pop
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
  logic skip;
  logic last_skip;
  logic [EventCountWidth-1:0] offered;
  logic [EventCountWidth-1:0] offered_pop;
  logic [LogCountWidth-1:0] room;
  logic [LogCountWidth-1:0] room_pop;
  logic [LogCountWidth-1:0] taken;
  logic [LogCountWidth-1:0] taken_pop;
  logic [EventCountWidth-1:0] refused;
  logic [EventCountWidth-1:0] refused_pop;
  entry_t [Depth:0] merged;
  entry_t [Depth-1:0] merged_pop;
  entry_t newest_next;
  entry_t newest_pop;
  logic [15:0] dropped_next;
  logic [15:0] dropped_pop;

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
  // Every next state is formed for both pop outcomes from flops, and the late pop only selects.
  // A pop goes ahead of the cycle's entries, so popping a one-entry log switches the skip off.
  assign popping = pop && log_count != '0;
  assign skip = found_q != '0 && log_count != '0 && found_entries_q[0] == newest;
  assign last_skip = skip && log_count == LogCountWidth'(1);
  assign offered = found_q - EventCountWidth'(skip);
  assign offered_pop = last_skip ? found_q : offered;
  assign room = LogCountWidth'(Depth) - log_count;
  assign room_pop = room + LogCountWidth'(log_count != '0);
  assign taken = (int'(room) < int'(offered)) ? room : LogCountWidth'(offered);
  assign taken_pop = (int'(room_pop) < int'(offered_pop)) ? room_pop : LogCountWidth'(offered_pop);
  assign refused = offered - EventCountWidth'(taken);
  assign refused_pop = offered_pop - EventCountWidth'(taken_pop);

  // Append behind the kept entries, with one slot past the end for the pop
  // Within the log depth the room bound never cuts the run of new entries, so the offered count
  // alone places them.
  always_comb begin
    for (int slot = 0; slot <= Depth; slot++) begin
      if (slot >= int'(log_count) && slot < int'(log_count) + int'(offered)) begin
        merged[slot] = found_entries_q[slot-int'(log_count)+int'(skip)];
      end else if (slot < Depth) begin
        merged[slot] = log_entries[slot];
      end else begin
        merged[slot] = '0;
      end
    end
  end

  // Shift the merged log down one slot for the pop
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (last_skip && slot < EVENTS) merged_pop[slot] = found_entries_q[slot];
      else merged_pop[slot] = merged[slot+1];
    end
  end

  assign newest_next = (taken != '0) ? found_entries_q[int'(taken)-1+int'(skip)] : newest;
  assign newest_pop = (taken_pop != '0)
      ? found_entries_q[int'(taken_pop)-1+int'(skip && !last_skip)] : newest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_count <= '0;
    end else if (popping) begin
      log_count <= log_count - LogCountWidth'(1) + taken_pop;
    end else begin
      log_count <= log_count + taken;
    end
  end

  always_ff @(posedge clk) begin
    log_entries <= popping ? merged_pop : merged[Depth-1:0];
    newest <= popping ? newest_pop : newest_next;
  end

  assign entries = log_count;
  assign head_valid = log_count != '0;
  assign head_table = log_entries[0].table_id;
  assign head_source = log_entries[0].source;
  assign head_addr = log_entries[0].addr;

  // Count errors and drops, saturating
  assign dropped_next = 16'(saturate32(32'(dropped), 32'(refused), 16'hFFFF));
  assign dropped_pop = 16'(saturate32(32'(dropped), 32'(refused_pop), 16'hFFFF));

  // Each sum is formed before the clear is known, so that the clear only selects.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      single_count <= '0;
      double_count <= '0;
      dropped      <= '0;
    end else begin
      single_count <= clear_single ? 32'(single_events_q) : saturate32(
          single_count, 32'(single_events_q)
      );
      double_count <= clear_double ? 32'(double_events_q) : saturate32(
          double_count, 32'(double_events_q)
      );
      if (clear_dropped) dropped <= 16'(popping ? refused_pop : refused);
      else dropped <= popping ? dropped_pop : dropped_next;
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
  assign drop_without_pop = refused != '0;
  assign drop_with_pop = refused_pop != '0;

endmodule
