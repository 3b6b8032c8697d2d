// Cuckoo move execution

module apl_mover
  import apl_pkg::*;
#(
    parameter  type         ENTRY_T   = logic                 [7:0],
    parameter  int unsigned SLOTS     = 4,
    parameter  int unsigned BUCKET_W  = 9,
    parameter  int unsigned MAX_MOVES = 8,
    parameter  bit          RELOCATE  = 1'b0,
    parameter  bit          SLICED    = 1'b0,
    localparam int unsigned SlotWidth = $clog2(SLOTS),
    localparam int unsigned MoveWidth = $clog2(MAX_MOVES + 1),
    localparam int unsigned UnitSlots = SLICED ? 1 : SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Plan to execute, position 0 taking the item
    input  logic                                  start,
    input  logic   [MoveWidth-1:0]                moves,
    input  logic   [  MAX_MOVES:0]                plan_table,
    input  logic   [  MAX_MOVES:0][ BUCKET_W-1:0] plan_bucket,
    input  logic   [  MAX_MOVES:0][SlotWidth-1:0] plan_slot,
    input  ENTRY_T                                item,
    output logic                                  busy,
    output logic                                  error,

    // Table updates of the moved entries, waited for before the stage when RELOCATE is set
    input logic relocations_done,
    input logic relocation_error,

    // One request at a time on either table
    output logic                          req_valid,
    input  logic                          req_ready,
    output logic                          req_table,
    output apl_maint_op_e                 req_op,
    output logic          [ BUCKET_W-1:0] req_bucket,
    output logic          [SlotWidth-1:0] req_slot,
    output ENTRY_T        [UnitSlots-1:0] req_data,
    input  logic                          rsp_valid,
    input  ENTRY_T        [UnitSlots-1:0] rsp_data,
    input  apl_ecc_e                      rsp_ecc,

    // Moved entries and their new slots
    output logic                   moved_valid,
    output ENTRY_T                 moved_entry,
    output logic                   moved_table,
    output logic   [ BUCKET_W-1:0] moved_bucket,
    output logic   [SlotWidth-1:0] moved_slot
);

  typedef enum logic [3:0] {
    StateIdle,
    StateReadTarget,
    StateReadSource,
    StateWait,
    StateWrite,
    StateWriteWait,
    StateDrain,
    StateStage,
    StateStageWait,
    StateClear,
    StateClearWait
  } state_e;

  state_e                 state;
  logic   [MoveWidth-1:0] step;
  logic   [          1:0] reads_open;
  logic                   target_loaded;
  logic                   fault;
  ENTRY_T [UnitSlots-1:0] target_word;
  ENTRY_T [UnitSlots-1:0] source_word;
  ENTRY_T [UnitSlots-1:0] write_word;
  logic   [SlotWidth-1:0] write_slot;
  logic                   write_lost;
  logic                   current_table;
  logic   [ BUCKET_W-1:0] current_bucket;
  logic   [SlotWidth-1:0] current_slot;
  logic                   moved_any;
  logic                   previous_table;
  logic   [ BUCKET_W-1:0] previous_bucket;
  logic   [SlotWidth-1:0] previous_slot;
  logic                   req_fire;
  state_e                 last_move_next;

  assign req_fire = req_valid && req_ready;
  assign busy = state != StateIdle;
  assign moved_any = step != moves;
  assign last_move_next = RELOCATE ? StateDrain : StateStage;

  // Check the answer of a slot write, which keeps the other slots' lanes as they were and can
  // find a double error there. A whole-word write replaces every lane.
  assign write_lost = SLICED && rsp_ecc == EccUncorrectable;

  // Pick an entry of the word that travels on the port
  function automatic int unsigned unit_of(input logic [SlotWidth-1:0] slot);
    return SLICED ? 0 : int'(slot);
  endfunction

  // Select the positions at and before the step without indexing past the chain
  always_comb begin
    current_table = plan_table[0];
    current_bucket = plan_bucket[0];
    current_slot = plan_slot[0];
    previous_table = plan_table[0];
    previous_bucket = plan_bucket[0];
    previous_slot = plan_slot[0];
    for (int index = 0; index <= MAX_MOVES; index++) begin
      if (MoveWidth'(index) == step) begin
        current_table  = plan_table[index];
        current_bucket = plan_bucket[index];
        current_slot   = plan_slot[index];
      end
      if (MoveWidth'(index + 1) == step) begin
        previous_table  = plan_table[index];
        previous_bucket = plan_bucket[index];
        previous_slot   = plan_slot[index];
      end
    end
  end

  // Copy the victim at position step - 1 into position step, or the item into position 0
  assign moved_entry = source_word[unit_of(previous_slot)];
  assign write_slot  = state == StateStage ? plan_slot[0] : current_slot;

  always_comb begin
    write_word = target_word;
    if (state == StateStage) write_word[unit_of(write_slot)] = item;
    else if (state == StateClear) write_word[unit_of(write_slot)] = '0;
    else write_word[unit_of(write_slot)] = moved_entry;
  end

  // Drive the table port
  always_comb begin
    req_valid = 1'b0;
    req_op = MaintRead;
    req_table = current_table;
    req_bucket = current_bucket;
    req_slot = write_slot;
    req_data = write_word;
    case (state)
      StateReadTarget: req_valid = 1'b1;
      StateReadSource: begin
        req_valid  = reads_open == 2'd0;
        req_table  = previous_table;
        req_bucket = previous_bucket;
        req_slot   = previous_slot;
      end
      StateWrite, StateClear: begin
        req_valid = 1'b1;
        req_op = MaintWrite;
      end
      StateStage: begin
        req_valid = 1'b1;
        req_op = MaintStage;
        req_table = plan_table[0];
        req_bucket = plan_bucket[0];
      end
      default: ;
    endcase
  end

  // Report each move once its new copy is acknowledged
  assign moved_valid  = state == StateWriteWait && rsp_valid && !write_lost;
  assign moved_table  = current_table;
  assign moved_bucket = current_bucket;
  assign moved_slot   = current_slot;

  // Step from the free end towards the item's slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StateIdle;
      step <= '0;
      reads_open <= '0;
      fault <= 1'b0;
      error <= 1'b0;
    end else begin
      case (state)
        StateIdle: begin
          if (start) begin
            state <= StateReadTarget;
            step <= moves;
            reads_open <= '0;
            fault <= 1'b0;
            error <= 1'b0;
          end
        end

        // Read the free end, then the first source once the free end has answered
        // One read at a time keeps the answers apart, since the two tables' banks can answer in
        // either order.
        StateReadTarget: begin
          if (req_fire) begin
            reads_open <= 2'd1;
            state <= step == '0 ? StateWait : StateReadSource;
          end
        end

        StateReadSource: begin
          if (req_fire) begin
            reads_open <= reads_open + 2'd1 - 2'(rsp_valid);
            state <= StateWait;
          end else if (rsp_valid) begin
            reads_open <= reads_open - 2'd1;
          end
        end

        // Stop at an uncorrectable word and clear the copy the last move left behind
        StateWait: begin
          if (rsp_valid) begin
            reads_open <= reads_open - 2'd1;
            if (reads_open == 2'd1) begin
              if (fault || rsp_ecc == EccUncorrectable) begin
                error <= 1'b1;
                state <= moved_any ? StateClear : StateIdle;
              end else if (step == '0) begin
                state <= last_move_next;
              end else begin
                state <= StateWrite;
              end
            end
          end
        end

        StateWrite: begin
          if (req_fire) state <= StateWriteWait;
        end

        // Let the old copy go only once the new one is acknowledged. A new copy that landed in a
        // word with a double error is cleared again, and its entry stays at its old slot.
        StateWriteWait: begin
          if (rsp_valid && write_lost) begin
            error <= 1'b1;
            state <= StateClear;
          end else if (rsp_valid) begin
            step  <= step - 1'b1;
            state <= step == MoveWidth'(1) ? last_move_next : StateReadSource;
          end
        end

        // Stage the item only once every moved entry's table update has been read back without
        // error, because a staged word cannot be withdrawn before the commit.
        StateDrain: begin
          if (relocations_done) begin
            error <= relocation_error;
            state <= relocation_error ? StateClear : StateStage;
          end
        end

        StateStage: begin
          if (req_fire) state <= StateStageWait;
        end

        StateStageWait: begin
          if (rsp_valid) state <= StateIdle;
        end

        // Clear the older copy of the entry moved last, which is visible in its new slot, so that
        // an abandoned chain leaves every entry in one slot.
        StateClear: begin
          if (req_fire) state <= StateClearWait;
        end

        StateClearWait: begin
          if (rsp_valid) state <= StateIdle;
        end

        default: state <= StateIdle;
      endcase

      // Note an uncorrectable word among the reads
      if (rsp_valid && rsp_ecc == EccUncorrectable && (state == StateReadSource ||
                                                       state == StateWait)) begin
        fault <= 1'b1;
      end
    end
  end

  // Load the free end first, and make each source the next target after its move
  always_ff @(posedge clk) begin
    if (rsp_valid && (state == StateReadSource || state == StateWait)) begin
      if (!target_loaded) target_word <= rsp_data;
      else source_word <= rsp_data;
    end
    if (rsp_valid && state == StateWriteWait) target_word <= source_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_loaded <= 1'b0;
    end else if (start && state == StateIdle) begin
      target_loaded <= 1'b0;
    end else if (rsp_valid && (state == StateReadSource || state == StateWait)) begin
      target_loaded <= 1'b1;
    end
  end

endmodule
