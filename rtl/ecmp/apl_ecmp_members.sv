// ECMP member table

module apl_ecmp_members
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Key operations, one per cycle, results two cycles later
    input  logic                                  op_valid,
    input  apl_member_op_e                        op,
    input  logic           [    NextHopWidth-1:0] op_key,
    output logic                                  result_hit,
    output logic           [MemberCountWidth-1:0] distinct,

    // Reassignment picks
    input  logic                        pick_start,
    input  logic                        pick_raise,
    input  logic [MemberCountWidth-1:0] pick_total,
    output logic                        pick_valid,
    output logic [    NextHopWidth-1:0] pick_key,
    output logic                        pick_busy
);

  localparam int unsigned Entries = EcmpMaxBuckets;
  localparam int unsigned EntryWidth = $clog2(Entries);

  typedef enum logic [1:0] {
    PickIdle,
    PickSearch,
    PickLoad,
    PickRun
  } pick_state_e;

  // Valid entries sit from entry 0 upwards and hold distinct keys in ascending order
  logic           [         Entries-1:0]                       valid;
  logic           [         Entries-1:0][    NextHopWidth-1:0] keys;
  logic           [         Entries-1:0][MemberCountWidth-1:0] counts;
  logic           [         Entries-1:0]                       pending;

  logic                                                        key_valid;
  apl_member_op_e                                              key_op;
  logic           [    NextHopWidth-1:0]                       key;
  logic           [         Entries-1:0]                       equal;
  logic           [         Entries-1:0]                       above;
  logic           [         Entries-1:0]                       kept;
  logic                                                        present;
  logic                                                        insert;
  logic                                                        take;
  logic                                                        append;
  logic           [         Entries-1:0]                       touched;
  logic                                                        step_up;
  logic           [MemberCountWidth-1:0]                       touched_count;
  logic           [MemberCountWidth-1:0]                       stepped_count;

  pick_state_e                                                 pick_state;
  logic                                                        raise;
  logic           [MemberCountWidth-1:0]                       level;
  logic           [MemberCountWidth-1:0]                       search_bit;
  logic           [MemberCountWidth-1:0]                       remaining;
  logic           [         Entries-1:0]                       bit_match;
  logic           [         Entries-1:0]                       narrowed;
  logic           [         Entries-1:0]                       level_match;
  logic                                                        pick_found;
  logic           [      EntryWidth-1:0]                       pick_index;
  logic           [         Entries-1:0]                       picked;
  logic                                                        level_done;
  logic                                                        pick_fire;

  // Register the key
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else begin
      key_valid <= op_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      key_op <= op;
      key    <= op_key;
    end
  end

  // Compare the key with every entry
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_compare
    assign equal[entry] = valid[entry] && keys[entry] == key;
    assign above[entry] = !valid[entry] || key < keys[entry];
    assign kept[entry]  = equal[entry] && counts[entry] != '0;
  end

  assign present = |equal;
  assign insert  = key_valid && key_op == MemberInsert;
  assign take    = key_valid && key_op == MemberTake;
  assign append  = insert && !present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_hit <= 1'b0;
    end else begin
      result_hit <= insert ? present : |kept;
    end
  end

  // Count the distinct keys
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid    <= '0;
      distinct <= '0;
    end else if (append) begin
      valid    <= {valid[Entries-2:0], 1'b1};
      distinct <= distinct + MemberCountWidth'(1);
    end
  end

  // Step the one count that a key operation or a pick changes
  // Key operations and picks never meet, so a single adder serves every entry.
  assign touched = insert ? equal : take ? kept : pick_fire ? picked : '0;
  assign step_up = insert || (pick_fire && raise);

  always_comb begin
    touched_count = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      touched_count |= touched[entry] ? counts[entry] : '0;
    end
  end

  assign stepped_count = step_up ? touched_count + MemberCountWidth'(1) :
      touched_count - MemberCountWidth'(1);

  // Insert by shifting the entries above the key up by one
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_cell
    logic                        shift;
    logic [    NextHopWidth-1:0] below_key;
    logic [MemberCountWidth-1:0] below_count;

    if (entry == 0) begin : gen_bottom
      assign shift       = 1'b0;
      assign below_key   = key;
      assign below_count = MemberCountWidth'(1);
    end else begin : gen_upper
      assign shift       = above[entry-1];
      assign below_key   = keys[entry-1];
      assign below_count = counts[entry-1];
    end

    always_ff @(posedge clk) begin
      if (append && above[entry]) begin
        keys[entry]   <= shift ? below_key : key;
        counts[entry] <= shift ? below_count : MemberCountWidth'(1);
      end else if (touched[entry]) begin
        counts[entry] <= stepped_count;
      end
    end
  end

  // Narrow the entries to the extreme count one bit at a time, from the top bit
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_level
    assign bit_match[entry]   = |(counts[entry] & search_bit) != raise;
    assign level_match[entry] = valid[entry] && counts[entry] == level;
  end

  assign narrowed = pending & bit_match;

  // Pick the lowest key at the current level
  apl_prio_enc #(
      .WIDTH(Entries)
  ) u_pick_select (
      .request(pending),
      .found  (pick_found),
      .index  (pick_index)
  );

  assign picked = Entries'(1) << pick_index;
  assign level_done = (pending & ~picked) == '0;
  assign pick_fire = pick_state == PickRun && pick_found;
  assign pick_busy = pick_state != PickIdle;

  // Walk the levels
  // A remove takes from the lowest level upwards and an add from the highest downwards. Every
  // entry of a level is picked before the next level is loaded, so a level holds exactly the
  // entries whose count equals it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pick_state <= PickIdle;
      pending    <= '0;
    end else begin
      case (pick_state)
        PickIdle: begin
          if (pick_start) begin
            pick_state <= pick_total == '0 ? PickIdle : PickSearch;
            pending    <= valid;
          end
        end
        PickSearch: begin
          if (|narrowed) pending <= narrowed;
          if (search_bit[0]) pick_state <= PickRun;
        end
        PickLoad: begin
          pending    <= level_match;
          pick_state <= PickRun;
        end
        default: begin
          pending <= pending & ~picked;
          if (pick_fire && remaining == MemberCountWidth'(1)) begin
            pick_state <= PickIdle;
          end else if (level_done) begin
            pick_state <= PickLoad;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raise      <= 1'b0;
      level      <= '0;
      search_bit <= '0;
      remaining  <= '0;
    end else if (pick_state == PickIdle && pick_start) begin
      raise      <= pick_raise;
      level      <= '0;
      search_bit <= {1'b1, (MemberCountWidth - 1)'(0)};
      remaining  <= pick_total;
    end else if (pick_state == PickSearch) begin
      if ((|narrowed) != raise) level <= level | search_bit;
      search_bit <= search_bit >> 1;
    end else if (pick_state == PickRun) begin
      if (level_done) level <= raise ? level + MemberCountWidth'(1) : level - MemberCountWidth'(1);
      if (pick_fire) remaining <= remaining - MemberCountWidth'(1);
    end
  end

  // Hand the picked key of a remove to the map
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pick_fire && raise;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) pick_key <= keys[pick_index];
  end

endmodule
