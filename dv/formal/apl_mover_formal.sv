// Make-before-break visibility harness

module apl_mover_formal
  import apl_pkg::*;
#(
    parameter  int unsigned ENTRY_W    = 4,
    parameter  int unsigned SLOTS      = 4,
    parameter  int unsigned BUCKET_W   = 2,
    parameter  int unsigned MAX_MOVES  = 8,
    parameter  bit          RELOCATE   = 1'b0,
    parameter  bit          SLICED     = 1'b0,
    localparam int unsigned IndexWidth = BUCKET_W,
    localparam int unsigned SlotWidth  = $clog2(SLOTS),
    localparam int unsigned MoveWidth  = $clog2(MAX_MOVES + 1),
    localparam int unsigned UnitSlots  = SLICED ? 1 : SLOTS,
    localparam int unsigned QueueDepth = 2
) (
    input logic clk,

    // Update unit
    input logic                                 start,
    input logic [MoveWidth-1:0]                 moves,
    input logic [  MAX_MOVES:0]                 plan_table,
    input logic [  MAX_MOVES:0][IndexWidth-1:0] plan_bucket,
    input logic [  MAX_MOVES:0][ SlotWidth-1:0] plan_slot,
    input logic [  ENTRY_W-1:0]                 item,
    input logic                                 relocations_done,
    input logic                                 relocation_error,

    // Bank: grant of a free slot, RAM access, answer
    input logic                                  grant,
    input logic                                  access,
    input logic                                  answer,
    input logic     [UnitSlots-1:0][ENTRY_W-1:0] answer_data,
    input apl_ecc_e                              answer_ecc,

    // Entry under watch and the entry it displaces, chosen at the start
    input logic [MoveWidth-1:0] watch_position,
    input logic [  ENTRY_W-1:0] watch_entry,
    input logic [  ENTRY_W-1:0] next_entry
);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef entry_t [UnitSlots-1:0] word_t;

  typedef struct packed {
    logic   write;
    logic   stage;
    logic   accessed;
    logic   old_hit;
    logic   new_hit;
    entry_t old_entry;
    entry_t new_entry;
  } request_t;

  typedef struct packed {
    logic                  table_sel;
    logic [IndexWidth-1:0] bucket;
    logic [SlotWidth-1:0]  slot;
  } location_t;

  logic                                                     rst_n = 1'b0;
  logic                                                     past_valid = 1'b0;
  logic                                                     busy;
  logic                                                     error;
  logic                                                     armed;
  logic          [           MoveWidth-1:0]                 held_moves;
  logic          [             MAX_MOVES:0]                 held_table;
  logic          [             MAX_MOVES:0][IndexWidth-1:0] held_bucket;
  logic          [             MAX_MOVES:0][ SlotWidth-1:0] held_slot;
  entry_t                                                   held_item;
  location_t                                                old_location;
  location_t                                                new_location;
  entry_t                                                   watched;
  entry_t                                                   old_entry;
  entry_t                                                   new_entry;
  logic                                                     visible;
  logic                                                     moved;
  logic                                                     ended;
  logic          [           SlotWidth-1:0]                 req_slot;
  logic                                                     moved_valid;
  entry_t                                                   moved_entry;
  logic                                                     moved_table;
  logic          [          IndexWidth-1:0]                 moved_bucket;
  logic          [           SlotWidth-1:0]                 moved_slot;
  logic                                                     busy_past;
  logic                                                     moved_past;
  logic                                                     req_valid;
  logic                                                     req_ready;
  logic                                                     req_way;
  apl_maint_op_e                                            req_op;
  logic          [          IndexWidth-1:0]                 req_bucket;
  word_t                                                    req_data;
  logic                                                     rsp_valid;
  word_t                                                    rsp_data;
  request_t                                                 first;
  request_t                                                 second;
  request_t                                                 first_next;
  request_t                                                 second_next;
  request_t                                                 accessed;
  logic          [$clog2(QueueDepth+1)-1:0]                 queued;
  logic                                                     push;
  logic                                                     pop;
  logic                                                     access_fire;
  logic                                                     access_second;
  logic                                                     old_word;
  logic                                                     new_word;
  logic                                                     answer_old_word;
  logic                                                     answer_new_word;
  logic          [           SlotWidth-1:0]                 old_unit;
  logic          [           SlotWidth-1:0]                 new_unit;
  logic                                                     read_lost;
  logic                                                     write_lost;
  request_t                                                 incoming;

  // Hold reset for the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end

  // Latch the plan and the watched locations at the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (start && !busy) begin
      armed <= 1'b1;
      held_moves <= moves;
      held_table <= plan_table;
      held_bucket <= plan_bucket;
      held_slot <= plan_slot;
      held_item <= item;
      watched <= watch_entry;
      old_location <= '{
          plan_table[watch_position],
          plan_bucket[watch_position],
          plan_slot[watch_position]
      };
      new_location <= '{
          plan_table[watch_position+1'b1],
          plan_bucket[watch_position+1'b1],
          plan_slot[watch_position+1'b1]
      };
    end
  end

  // Keep the plan to the planner's rules
  // Consecutive positions lie in different tables and no position repeats, which the planner
  // checker asserts in simulation.
  always_comb begin
    if (rst_n) begin
      assume (!start || busy || int'(moves) <= MAX_MOVES);
      assume (!start || busy || watch_position < moves);
      assume (!start || busy || watch_entry != '0);
      assume (!start || busy || next_entry != watch_entry && item != watch_entry);
      for (int index = 1; index <= MAX_MOVES; index++) begin
        assume (!start || busy || index > int'(moves) || plan_table[index] != plan_table[index-1]);
      end
      for (int first = 0; first < MAX_MOVES; first++) begin
        for (int second = first + 1; second <= MAX_MOVES; second++) begin
          assume (!start || busy || second > int'(moves)
                  || {plan_table[first], plan_bucket[first], plan_slot[first]}
                  != {plan_table[second], plan_bucket[second], plan_slot[second]});
        end
      end
      assume (!busy || moves == held_moves && plan_table == held_table
              && plan_bucket == held_bucket && plan_slot == held_slot && item == held_item);
    end
  end

  apl_mover #(
      .ENTRY_T  (entry_t),
      .SLOTS    (SLOTS),
      .BUCKET_W (BUCKET_W),
      .MAX_MOVES(MAX_MOVES),
      .RELOCATE (RELOCATE),
      .SLICED   (SLICED)
  ) u_mover (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .moves           (moves),
      .plan_table      (plan_table),
      .plan_bucket     (plan_bucket),
      .plan_slot       (plan_slot),
      .item            (item),
      .busy            (busy),
      .error           (error),
      .relocations_done(relocations_done),
      .relocation_error(relocation_error),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req_table       (req_way),
      .req_op          (req_op),
      .req_bucket      (req_bucket),
      .req_slot        (req_slot),
      .req_data        (req_data),
      .rsp_valid       (rsp_valid),
      .rsp_data        (rsp_data),
      .rsp_ecc         (answer_ecc),
      .moved_valid     (moved_valid),
      .moved_entry     (moved_entry),
      .moved_table     (moved_table),
      .moved_bucket    (moved_bucket),
      .moved_slot      (moved_slot)
  );

  // Accept a request in a granted slot while the bank has room
  assign req_ready = grant && int'(queued) < QueueDepth;
  assign push = req_valid && req_ready;

  // Match a watched slot by its word, and by its slot where the port carries one slot
  assign old_word = req_way == old_location.table_sel && req_bucket == old_location.bucket
      && (!SLICED || req_slot == old_location.slot);
  assign new_word = req_way == new_location.table_sel && req_bucket == new_location.bucket
      && (!SLICED || req_slot == new_location.slot);
  assign old_unit = SLICED ? '0 : old_location.slot;
  assign new_unit = SLICED ? '0 : new_location.slot;

  // Note what a write does to the watched locations, a stage counting as committed at once
  always_comb begin
    incoming = '0;
    incoming.write = req_op != MaintRead;
    incoming.stage = req_op == MaintStage;
    incoming.old_hit = old_word;
    incoming.new_hit = new_word;
    incoming.old_entry = req_data[old_unit];
    incoming.new_entry = req_data[new_unit];
  end

  // Perform the oldest request not yet performed at the RAM
  assign access_second = queued == 2'd2 && first.accessed;
  assign access_fire = access && queued != '0 && !(access_second ? second.accessed : first.accessed);
  assign accessed = access_second ? second : first;

  // Answer in order, strictly after the RAM access
  assign pop = answer && queued != '0 && first.accessed;
  assign rsp_valid = pop;
  assign answer_old_word = first.old_hit && answer_ecc != EccUncorrectable;
  assign answer_new_word = first.new_hit && answer_ecc != EccUncorrectable;

  always_comb begin
    rsp_data = answer_data;
    if (answer_old_word) rsp_data[old_unit] = first.old_entry;
    if (answer_new_word) rsp_data[new_unit] = first.new_entry;
  end

  // Keep the watched entry out of every other slot, as a rule sits in one slot only
  // A whole-word write of the host build replaces every lane, so its answer is always clean.
  always_comb begin
    if (rst_n && armed) begin
      for (int unit = 0; unit < UnitSlots; unit++) assume (answer_data[unit] != watched);
    end
    if (rst_n && !SLICED) assume (!pop || !first.write || answer_ecc != EccUncorrectable);
  end

  // Take a read's view of the watched locations at its RAM access
  always_comb begin
    first_next  = first;
    second_next = second;
    if (access_fire && !access_second) begin
      first_next.accessed = 1'b1;
      if (!first.write) begin
        first_next.old_entry = old_entry;
        first_next.new_entry = new_entry;
      end
    end
    if (access_fire && access_second) begin
      second_next.accessed = 1'b1;
      if (!second.write) begin
        second_next.old_entry = old_entry;
        second_next.new_entry = new_entry;
      end
    end
    if (pop) begin
      first_next  = second_next;
      second_next = '0;
    end
    if (push && (queued == 2'd0 || queued == 2'd1 && pop)) first_next = incoming;
    else if (push) second_next = incoming;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start && !busy) begin
      queued <= '0;
      first  <= '0;
      second <= '0;
    end else begin
      queued <= queued + 2'(push) - 2'(pop);
      first  <= first_next;
      second <= second_next;
    end
  end

  // Keep the watched locations of the modelled RAM
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      old_entry <= watch_entry;
      new_entry <= next_entry;
    end else if (access_fire && accessed.write) begin
      if (accessed.old_hit) old_entry <= accessed.old_entry;
      if (accessed.new_hit) new_entry <= accessed.new_entry;
    end
  end

  // Check that a lookup reading both homes finds the watched entry
  assign visible = old_entry == watched || new_entry == watched;

  always_ff @(posedge clk) begin
    if (past_valid && armed) assert (visible);
  end

  // Note the uncorrectable answers of a chain
  // The clear's own answer comes after the error and a stage's answer never stops the chain, so
  // neither counts.
  always_ff @(posedge clk) begin
    busy_past  <= busy;
    moved_past <= u_mover.moved_any;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start && !busy) read_lost <= 1'b0;
    else if (pop && !first.write && answer_ecc == EccUncorrectable) read_lost <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start && !busy) write_lost <= 1'b0;
    else if (pop && first.write && !first.stage && answer_ecc == EccUncorrectable && !error) begin
      write_lost <= 1'b1;
    end
  end

  // Note the acknowledgement of the watched entry's move
  always_ff @(posedge clk) begin
    if (!rst_n || start && !busy) begin
      moved <= 1'b0;
    end else if (pop && first.write && first.new_hit && first.new_entry == watched
                 && answer_ecc != EccUncorrectable) begin
      moved <= 1'b1;
    end
  end

  // Check the placement a chain leaves, stopped or not
  // A stopped chain reports the error, and the watched entry stays in exactly one home. That is
  // the new one only if its move was acknowledged without an uncorrectable answer.
  assign ended = past_valid && armed && busy_past && !busy;

  always_ff @(posedge clk) begin
    if (ended) begin
      assert (error || !read_lost && !write_lost);
      assert (error || moved);
      assert ((old_entry == watched) != moved);
      assert ((new_entry == watched) == moved);
    end
  end

  // Reach a finished longest chain and a chain stopped by a read after a move
  always_ff @(posedge clk) begin
    if (ended) begin
      cover (!error && int'(held_moves) == MAX_MOVES);
      cover (error && moved_past && read_lost);
    end
  end

  // Reach the clear of a slot write answered as uncorrectable, which only a sliced bank reports
  if (SLICED) begin : gen_write_lost_cover
    always_ff @(posedge clk) begin
      if (ended) cover (error && write_lost && !read_lost);
    end
  end

endmodule
