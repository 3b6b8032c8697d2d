// Cuckoo placement planner

module apl_cuckoo_plan #(
    parameter int unsigned BUCKET_W = 9,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned MAX_MOVES = 8
) (
    input logic clk,
    input logic rst_n,

    // Plan request
    input  logic                start_valid,
    output logic                start_ready,
    input  logic                start_chain,
    input  logic [BUCKET_W-1:0] start_home0,
    input  logic [BUCKET_W-1:0] start_home1,

    // Bucket read
    output logic                read_valid,
    input  logic                read_ready,
    output logic                read_table,
    output logic [BUCKET_W-1:0] read_bucket,

    // Bucket contents, in read order
    input logic                           rsp_valid,
    input logic                           rsp_error,
    input logic [SLOTS-1:0]               rsp_used,
    input logic [SLOTS-1:0][BUCKET_W-1:0] rsp_other_home,

    // Plan result
    output logic                                              done,
    output logic                                              plan_found,
    output logic                                              plan_error,
    output logic [$clog2(MAX_MOVES+1)-1:0]                    plan_moves,
    output logic [            MAX_MOVES:0]                    plan_table,
    output logic [            MAX_MOVES:0][     BUCKET_W-1:0] plan_bucket,
    output logic [            MAX_MOVES:0][$clog2(SLOTS)-1:0] plan_slot
);

  localparam int unsigned Slots = SLOTS;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned MoveWidth = $clog2(MAX_MOVES + 1);
  localparam int unsigned Positions = MAX_MOVES + 1;

  typedef logic [Slots-1:0][BUCKET_W-1:0] home_list_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateProbe,
    StateChain
  } state_e;

  state_e                     state;
  logic                       chain_mode;
  logic                       direction;
  logic       [MoveWidth-1:0] step;
  logic       [          1:0] probe_issued;
  logic                       probe_second;
  logic                       read_pending;
  logic                       error_seen;
  logic       [ BUCKET_W-1:0] home0;
  logic       [ BUCKET_W-1:0] home1;
  logic       [    Slots-1:0] first_used;
  home_list_t                 victim_homes;
  home_list_t                 second_homes;

  logic       [    Slots-1:0] free_slots;
  logic                       any_free;
  logic       [SlotWidth-1:0] lowest_free;
  logic       [SlotWidth-1:0] first_free_slot;
  logic       [SlotWidth-1:0] victim_slot;
  logic                       repeated;
  logic                       read_fire;
  logic                       next_table;
  logic                       previous_table;
  logic       [SlotWidth-1:0] previous_slot;

  // Find the lowest free slot of a bucket
  function automatic logic [SlotWidth-1:0] first_free(input logic [Slots-1:0] used);
    logic [SlotWidth-1:0] slot = '0;
    for (int index = Slots - 1; index >= 0; index--) begin
      if (!used[index]) slot = SlotWidth'(index);
    end
    return slot;
  endfunction

  assign free_slots = ~rsp_used;
  assign any_free = |free_slots;
  assign lowest_free = first_free(rsp_used);
  assign first_free_slot = first_free(first_used);
  assign read_fire = read_valid && read_ready;
  assign start_ready = state == StateIdle;

  // Take the victim slot of the step after this one
  assign victim_slot = SlotWidth'(step);
  // Select the position before the step without indexing past the chain
  always_comb begin
    previous_table = 1'b0;
    previous_slot  = '0;
    for (int index = 0; index < MAX_MOVES; index++) begin
      if (MoveWidth'(index + 1) == step) begin
        previous_table = plan_table[index];
        previous_slot  = plan_slot[index];
      end
    end
  end

  assign next_table = ~previous_table;

  // Compare the next victim with every position already in the chain
  always_comb begin
    repeated = 1'b0;
    for (int index = 0; index < Positions; index++) begin
      if (MoveWidth'(index) < step && plan_table[index] == next_table &&
          plan_bucket[index] == read_bucket && plan_slot[index] == victim_slot) begin
        repeated = 1'b1;
      end
    end
  end

  // Issue probe reads of h0 and h1, then one chain read at a time
  // The h1 read waits for the h0 answer, because a buffered bank can answer out of order with
  // the other table's bank, and the answers share one path.
  always_comb begin
    read_valid  = 1'b0;
    read_table  = 1'b0;
    read_bucket = home0;
    if (state == StateProbe &&
        (probe_issued == 2'd0 || (probe_issued == 2'd1 && probe_second))) begin
      read_valid  = 1'b1;
      read_table  = probe_issued[0];
      read_bucket = probe_issued[0] ? home1 : home0;
    end else if (state == StateChain) begin
      read_valid  = !read_pending;
      read_table  = next_table;
      read_bucket = victim_homes[previous_slot];
    end
  end

  // Sequence the search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StateIdle;
      chain_mode <= 1'b0;
      direction <= 1'b0;
      step <= '0;
      probe_issued <= '0;
      probe_second <= 1'b0;
      read_pending <= 1'b0;
      error_seen <= 1'b0;
      home0 <= '0;
      home1 <= '0;
      first_used <= '0;
      victim_homes <= '0;
      second_homes <= '0;
      done <= 1'b0;
      plan_found <= 1'b0;
      plan_error <= 1'b0;
      plan_moves <= '0;
      plan_table <= '0;
      plan_bucket <= '0;
      plan_slot <= '0;
    end else begin
      done <= 1'b0;
      if (read_fire) read_pending <= 1'b1;

      case (state)
        StateIdle: begin
          if (start_valid) begin
            state <= StateProbe;
            chain_mode <= start_chain;
            home0 <= start_home0;
            home1 <= start_home1;
            probe_issued <= '0;
            probe_second <= 1'b0;
            error_seen <= 1'b0;
            plan_found <= 1'b0;
            plan_error <= 1'b0;
            plan_moves <= '0;
          end
        end

        StateProbe: begin
          if (read_fire) probe_issued <= probe_issued + 2'd1;

          // Keep h0 until h1 has answered
          if (rsp_valid && !probe_second) begin
            probe_second <= 1'b1;
            first_used   <= rsp_used;
            victim_homes <= rsp_other_home;
            error_seen   <= rsp_error;
          end

          // Decide on step 1 once both buckets are known
          if (rsp_valid && probe_second) begin
            read_pending <= 1'b0;
            second_homes <= rsp_other_home;
            if (error_seen || rsp_error) begin
              state <= StateIdle;
              done <= 1'b1;
              plan_error <= 1'b1;
            end else if (!(&first_used)) begin
              state <= StateIdle;
              done <= 1'b1;
              plan_found <= 1'b1;
              plan_table[0] <= 1'b0;
              plan_bucket[0] <= home0;
              plan_slot[0] <= first_free_slot;
            end else if (any_free) begin
              state <= StateIdle;
              done <= 1'b1;
              plan_found <= 1'b1;
              plan_table[0] <= 1'b1;
              plan_bucket[0] <= home1;
              plan_slot[0] <= lowest_free;
            end else if (!chain_mode) begin
              state <= StateIdle;
              done  <= 1'b1;
            end else begin
              state <= StateChain;
              direction <= 1'b0;
              step <= MoveWidth'(1);
              plan_table[0] <= 1'b0;
              plan_bucket[0] <= home0;
              plan_slot[0] <= '0;
            end
          end
        end

        StateChain: begin
          if (rsp_valid) begin
            read_pending <= 1'b0;
            if (rsp_error) begin
              state <= StateIdle;
              done <= 1'b1;
              plan_error <= 1'b1;
            end else if (any_free) begin
              state <= StateIdle;
              done <= 1'b1;
              plan_found <= 1'b1;
              plan_moves <= step;
              plan_table[step] <= next_table;
              plan_bucket[step] <= read_bucket;
              plan_slot[step] <= lowest_free;
            end else if (step == MoveWidth'(MAX_MOVES) || repeated) begin
              // Restart from h1 once, reusing its probe contents
              if (!direction) begin
                direction <= 1'b1;
                step <= MoveWidth'(1);
                victim_homes <= second_homes;
                plan_table[0] <= 1'b1;
                plan_bucket[0] <= home1;
                plan_slot[0] <= '0;
              end else begin
                state <= StateIdle;
                done  <= 1'b1;
              end
            end else begin
              step <= step + 1'b1;
              victim_homes <= rsp_other_home;
              plan_table[step] <= next_table;
              plan_bucket[step] <= read_bucket;
              plan_slot[step] <= victim_slot;
            end
          end
        end

        default: state <= StateIdle;
      endcase
    end
  end

endmodule
