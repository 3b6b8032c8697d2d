// ECMP member list

module apl_ecmp_members
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Elements from the map, the last one starts the sort
    input logic                        element_valid,
    input logic [    NextHopWidth-1:0] element_key,
    input logic [BucketIndexWidth-1:0] element_bucket,
    input logic                        element_last,

    // Member list
    output logic                        list_busy,
    output logic [MemberCountWidth-1:0] distinct,
    output logic                        duplicate,

    // Reassignment picks
    input  logic                        pick_start,
    input  logic                        pick_raise,
    input  logic [MemberCountWidth-1:0] pick_total,
    output logic                        pick_valid,
    output logic [    NextHopWidth-1:0] pick_key,
    output logic                        give_valid,
    output logic [BucketIndexWidth-1:0] give_bucket,
    output logic                        pick_busy
);

  localparam int unsigned Entries = EcmpMaxBuckets;
  localparam int unsigned EntryWidth = BucketIndexWidth;
  localparam int unsigned DigitWidth = 4;
  localparam int unsigned Digits = 2 ** DigitWidth;
  localparam int unsigned Passes = NextHopWidth / DigitWidth;
  localparam int unsigned PassWidth = $clog2(Passes);

  typedef enum logic [2:0] {
    ListIdle,
    ListLoad,
    ListPrefix,
    ListScatter,
    ListRuns,
    ListClose,
    ListPicks
  } list_state_e;

  typedef struct packed {
    logic [NextHopWidth-1:0] key;
    logic [EntryWidth-1:0]   bucket;
  } element_t;

  typedef struct packed {
    logic [NextHopWidth-1:0]     key;
    logic [MemberCountWidth-1:0] count;
    logic [EntryWidth-1:0]       start;
  } entry_t;

  list_state_e                                              state;
  logic        [       PassWidth-1:0]                       pass;
  logic                                                     source_half;
  logic        [MemberCountWidth-1:0]                       loaded;
  logic        [MemberCountWidth-1:0]                       position;
  logic        [      DigitWidth-1:0]                       prefix_digit;
  logic        [MemberCountWidth-1:0]                       prefix_sum;
  logic        [          Digits-1:0][MemberCountWidth-1:0] digit_counts;
  logic        [          Digits-1:0][MemberCountWidth-1:0] offsets;

  // Element RAM
  logic                                                     element_write;
  logic        [        EntryWidth:0]                       element_write_addr;
  element_t                                                 element_write_data;
  logic                                                     element_read;
  logic        [        EntryWidth:0]                       element_read_addr;
  element_t                                                 element_read_data;

  // Member RAM
  logic                                                     entry_write;
  logic        [      EntryWidth-1:0]                       entry_write_addr;
  entry_t                                                   entry_write_data;
  logic                                                     entry_read;
  logic        [      EntryWidth-1:0]                       entry_read_addr;
  entry_t                                                   entry_read_data;

  // Read pipelines
  logic                                                     element_wait;
  logic                                                     element_ready;
  element_t                                                 element_held;
  logic        [      EntryWidth-1:0]                       wait_position;
  logic        [      EntryWidth-1:0]                       held_position;
  logic                                                     entry_wait;
  logic                                                     entry_ready;
  entry_t                                                   entry_held;
  logic        [      EntryWidth-1:0]                       wait_index;
  logic        [      EntryWidth-1:0]                       held_index;

  // Sort and run walk
  logic        [      DigitWidth-1:0]                       digit;
  logic        [      DigitWidth-1:0]                       next_digit;
  logic                                                     scatter;
  logic                                                     issue_done;
  logic                                                     reads_empty;
  logic                                                     run_open;
  entry_t                                                   run;
  logic        [MemberCountWidth-1:0]                       longest;
  logic        [MemberCountWidth-1:0]                       shortest;
  logic                                                     new_run;

  // Picks
  logic                                                     raise;
  logic        [MemberCountWidth-1:0]                       level;
  logic        [MemberCountWidth-1:0]                       picks_left;
  logic        [      EntryWidth-1:0]                       walk_index;
  logic                                                     walk_issue;
  logic                                                     pick_fire;
  logic                                                     walk_end;
  logic                                                     give_wait;
  logic                                                     give_ready;
  logic                                                     picks_empty;

  // Step through the list states
  assign reads_empty = !element_wait && !element_ready && !entry_wait && !entry_ready;
  assign issue_done  = position == loaded;
  assign picks_empty = reads_empty && !give_wait && !give_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ListIdle;
    end else if (clear) begin
      state <= ListLoad;
    end else begin
      case (state)
        ListLoad: if (element_last) state <= ListPrefix;
        ListPrefix: if (prefix_digit == DigitWidth'(Digits - 1)) state <= ListScatter;
        ListScatter: begin
          if (issue_done && reads_empty) begin
            state <= pass == PassWidth'(Passes - 1) ? ListRuns : ListPrefix;
          end
        end
        ListRuns: if (issue_done && reads_empty) state <= ListClose;
        ListClose: state <= ListIdle;
        ListPicks: if (picks_left == '0 && picks_empty) state <= ListIdle;
        default: if (pick_start) state <= ListPicks;
      endcase
    end
  end

  assign list_busy = state != ListIdle && state != ListPicks;
  assign pick_busy = state == ListPicks;

  // Count the loaded elements and the issued reads
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      loaded      <= '0;
      position    <= '0;
      pass        <= '0;
      source_half <= 1'b0;
    end else begin
      if (state == ListLoad && element_valid) loaded <= loaded + MemberCountWidth'(1);
      if (state == ListPrefix) position <= '0;
      if ((state == ListScatter || state == ListRuns) && !issue_done) begin
        position <= position + MemberCountWidth'(1);
      end
      if (state == ListScatter && issue_done && reads_empty) begin
        pass        <= pass + PassWidth'(1);
        source_half <= !source_half;
        position    <= '0;
      end
    end
  end

  // Turn the digit counts into offsets, one digit per cycle
  assign digit = element_held.key[DigitWidth*pass+:DigitWidth];
  assign next_digit = DigitWidth'(element_held.key >> (DigitWidth * (32'(pass) + 1)));
  assign scatter = state == ListScatter && element_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prefix_digit <= '0;
      prefix_sum   <= '0;
      digit_counts <= '0;
    end else if (state == ListPrefix) begin
      offsets[prefix_digit]      <= prefix_sum;
      digit_counts[prefix_digit] <= '0;
      prefix_sum                 <= prefix_sum + digit_counts[prefix_digit];
      prefix_digit               <= prefix_digit + DigitWidth'(1);
    end else begin
      prefix_sum <= '0;
      if (state == ListLoad && element_valid) begin
        digit_counts[element_key[DigitWidth-1:0]] <=
            digit_counts[element_key[DigitWidth-1:0]] + MemberCountWidth'(1);
      end
      if (scatter) begin
        offsets[digit] <= offsets[digit] + MemberCountWidth'(1);
        if (pass != PassWidth'(Passes - 1)) begin
          digit_counts[next_digit] <= digit_counts[next_digit] + MemberCountWidth'(1);
        end
      end
    end
  end

  // Drive the element RAM
  always_comb begin
    element_write = 1'b0;
    element_write_addr = {1'b0, loaded[EntryWidth-1:0]};
    element_write_data = '{key: element_key, bucket: element_bucket};
    element_read = 1'b0;
    element_read_addr = {source_half, position[EntryWidth-1:0]};
    if (state == ListLoad) begin
      element_write = element_valid;
    end else if (scatter) begin
      element_write = 1'b1;
      element_write_addr = {!source_half, offsets[digit][EntryWidth-1:0]};
      element_write_data = element_held;
    end
    if (state == ListScatter || state == ListRuns) begin
      element_read = !issue_done;
    end else if (pick_fire && !raise) begin
      element_read = 1'b1;
      element_read_addr = {source_half, entry_held.start + EntryWidth'(entry_held.count - 1'b1)};
    end
  end

  apl_ram_1r1w #(
      .DEPTH(2 * Entries),
      .WIDTH($bits(element_t))
  ) u_elements (
      .clk  (clk),
      .we   (element_write),
      .waddr(element_write_addr),
      .wdata(element_write_data),
      .re   (element_read),
      .raddr(element_read_addr),
      .rdata(element_read_data)
  );

  // Register every RAM read before use
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      element_wait  <= 1'b0;
      element_ready <= 1'b0;
      give_wait     <= 1'b0;
      give_ready    <= 1'b0;
    end else begin
      element_wait  <= element_read && state != ListPicks;
      element_ready <= element_wait;
      give_wait     <= element_read && state == ListPicks;
      give_ready    <= give_wait;
    end
  end

  always_ff @(posedge clk) begin
    wait_position <= position[EntryWidth-1:0];
    if (element_wait || give_wait) element_held <= element_read_data;
    if (element_wait) held_position <= wait_position;
  end

  assign give_valid = give_ready;
  assign give_bucket = element_held.bucket;

  // Close a run when the key changes, and the last run once every element is in
  assign new_run = state == ListRuns && element_ready && (!run_open || element_held.key != run.key);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run_open  <= 1'b0;
      distinct  <= '0;
      duplicate <= 1'b0;
      longest   <= '0;
      shortest  <= '1;
    end else if (state == ListRuns || state == ListClose) begin
      if ((new_run || state == ListClose) && run_open) begin
        distinct  <= distinct + MemberCountWidth'(1);
        duplicate <= duplicate || run.count > MemberCountWidth'(1);
        if (run.count > longest) longest <= run.count;
        if (run.count < shortest) shortest <= run.count;
      end
      if (element_ready) run_open <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (new_run) begin
      run.key   <= element_held.key;
      run.count <= MemberCountWidth'(1);
      run.start <= held_position;
    end else if (state == ListRuns && element_ready) begin
      run.count <= run.count + MemberCountWidth'(1);
    end
  end

  // Walk the list once per level, from the longest run down for an add and from the shortest up
  // for a remove
  // A pick writes its entry two cycles after the read, so a list of one or two entries waits for
  // the write before it reads the entry again.
  assign walk_issue = state == ListPicks && picks_left != '0 &&
      (walk_index != '0 || distinct > MemberCountWidth'(2) || !entry_wait && !entry_ready);
  assign pick_fire = state == ListPicks && entry_ready && picks_left != '0 &&
      entry_held.count == level;
  assign walk_end = entry_ready && MemberCountWidth'(held_index) == distinct - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      raise      <= 1'b0;
      level      <= '0;
      picks_left <= '0;
      walk_index <= '0;
    end else if (state == ListIdle && pick_start) begin
      raise      <= pick_raise;
      level      <= pick_raise ? shortest : longest;
      picks_left <= pick_total;
      walk_index <= '0;
    end else if (state == ListPicks) begin
      if (walk_issue) begin
        walk_index <= MemberCountWidth'(walk_index) == distinct - 1'b1 ? '0 :
            walk_index + EntryWidth'(1);
      end
      if (pick_fire) picks_left <= picks_left - MemberCountWidth'(1);
      if (walk_end) level <= raise ? level + MemberCountWidth'(1) : level - MemberCountWidth'(1);
    end
  end

  // Write a closed run, or a picked entry with its count moved by one
  always_comb begin
    entry_write = 1'b0;
    entry_write_addr = distinct[EntryWidth-1:0];
    entry_write_data = run;
    if ((new_run || state == ListClose) && run_open) begin
      entry_write = 1'b1;
    end else if (pick_fire) begin
      entry_write = 1'b1;
      entry_write_addr = held_index;
      entry_write_data = entry_held;
      entry_write_data.count = raise ? entry_held.count + MemberCountWidth'(1) :
          entry_held.count - MemberCountWidth'(1);
    end
  end

  assign entry_read = walk_issue;
  assign entry_read_addr = walk_index;

  apl_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH($bits(entry_t))
  ) u_list (
      .clk  (clk),
      .we   (entry_write),
      .waddr(entry_write_addr),
      .wdata(entry_write_data),
      .re   (entry_read),
      .raddr(entry_read_addr),
      .rdata(entry_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_wait  <= 1'b0;
      entry_ready <= 1'b0;
    end else begin
      entry_wait  <= entry_read;
      entry_ready <= entry_wait;
    end
  end

  always_ff @(posedge clk) begin
    wait_index <= walk_index;
    if (entry_wait) begin
      entry_held <= entry_read_data;
      held_index <= wait_index;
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
    if (pick_fire) pick_key <= entry_held.key;
  end

endmodule
