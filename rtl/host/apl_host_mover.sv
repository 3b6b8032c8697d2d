// Host cuckoo move execution

module apl_host_mover
  import apl_pkg::*;
#(
    parameter  int unsigned MAX_MOVES  = 8,
    localparam int unsigned IndexWidth = width_of(HostBuckets),
    localparam int unsigned SlotWidth  = $clog2(HostSlots),
    localparam int unsigned MoveWidth  = $clog2(MAX_MOVES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Plan to execute, position 0 taking the item
    input  logic                                            start,
    input  logic            [MoveWidth-1:0]                 moves,
    input  logic            [  MAX_MOVES:0]                 plan_table,
    input  logic            [  MAX_MOVES:0][IndexWidth-1:0] plan_bucket,
    input  logic            [  MAX_MOVES:0][ SlotWidth-1:0] plan_slot,
    input  apl_host_entry_t                                 item,
    output logic                                            busy,
    output logic                                            error,

    // One request at a time on either way
    output logic                                   req_valid,
    input  logic                                   req_ready,
    output logic                                   req_way,
    output apl_maint_op_e                          req_op,
    output logic                  [IndexWidth-1:0] req_bucket,
    output apl_host_bucket_word_t                  req_data,
    input  logic                                   rsp_valid,
    input  apl_host_bucket_word_t                  rsp_data,
    input  apl_ecc_e                               rsp_ecc
);

  typedef enum logic [3:0] {
    StateIdle,
    StateReadTarget,
    StateReadSource,
    StateWait,
    StateWrite,
    StateWriteWait,
    StateStage,
    StateStageWait,
    StateUndo,
    StateUndoWait
  } state_e;

  state_e                                 state;
  logic                  [ MoveWidth-1:0] step;
  logic                  [           1:0] reads_open;
  logic                                   target_loaded;
  logic                                   fault;
  logic                                   moved;
  apl_host_bucket_word_t                  target_word;
  apl_host_bucket_word_t                  source_word;
  apl_host_bucket_word_t                  write_word;
  apl_host_entry_t                        moved_entry;
  logic                                   current_table;
  logic                  [IndexWidth-1:0] current_bucket;
  logic                  [ SlotWidth-1:0] current_slot;
  logic                                   previous_table;
  logic                  [IndexWidth-1:0] previous_bucket;
  logic                  [ SlotWidth-1:0] previous_slot;
  logic                                   req_fire;

  assign req_fire = req_valid && req_ready;
  assign busy = state != StateIdle;

  // Select the positions at and before the step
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
  assign moved_entry = source_word[previous_slot];

  always_comb begin
    write_word = target_word;
    if (state == StateStage) write_word[plan_slot[0]] = item;
    else if (state == StateUndo) write_word[current_slot] = '0;
    else write_word[current_slot] = moved_entry;
  end

  // Drive the way port
  always_comb begin
    req_valid = 1'b0;
    req_op = MaintRead;
    req_way = current_table;
    req_bucket = current_bucket;
    req_data = write_word;
    case (state)
      StateReadTarget: req_valid = 1'b1;
      StateReadSource: begin
        req_valid  = 1'b1;
        req_way    = previous_table;
        req_bucket = previous_bucket;
      end
      StateWrite, StateUndo: begin
        req_valid = 1'b1;
        req_op = MaintWrite;
      end
      StateStage: begin
        req_valid = 1'b1;
        req_op = MaintStage;
        req_way = plan_table[0];
        req_bucket = plan_bucket[0];
      end
      default: ;
    endcase
  end

  // Step from the free end towards the item's slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StateIdle;
      step <= '0;
      reads_open <= '0;
      fault <= 1'b0;
      moved <= 1'b0;
      error <= 1'b0;
    end else begin
      case (state)
        StateIdle: begin
          if (start) begin
            state <= StateReadTarget;
            step <= moves;
            reads_open <= '0;
            fault <= 1'b0;
            moved <= 1'b0;
            error <= 1'b0;
          end
        end

        // Read the free end, and the first source while that read is in flight
        StateReadTarget: begin
          if (req_fire) begin
            reads_open <= 2'd1;
            state <= StateReadSource;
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

        StateWait: begin
          if (rsp_valid) begin
            reads_open <= reads_open - 2'd1;
            if (reads_open == 2'd1) begin
              error <= fault || rsp_ecc == EccUncorrectable;
              if (!fault && rsp_ecc != EccUncorrectable) state <= StateWrite;
              else state <= moved ? StateUndo : StateIdle;
            end
          end
        end

        StateWrite: begin
          if (req_fire) state <= StateWriteWait;
        end

        // Overwrite the old copy only once the new one is acknowledged
        StateWriteWait: begin
          if (rsp_valid) begin
            moved <= 1'b1;
            step  <= step - 1'b1;
            state <= step == MoveWidth'(1) ? StateStage : StateReadSource;
          end
        end

        StateStage: begin
          if (req_fire) state <= StateStageWait;
        end

        StateStageWait: begin
          if (rsp_valid) state <= StateIdle;
        end

        // Clear the older copy of the entry moved last, which is visible in its new slot, so that
        // an abandoned chain leaves every entry in exactly one slot.
        StateUndo: begin
          if (req_fire) state <= StateUndoWait;
        end

        StateUndoWait: begin
          if (rsp_valid) state <= StateIdle;
        end

        default: state <= StateIdle;
      endcase

      // Note an uncorrectable word among the reads
      if (rsp_valid && rsp_ecc == EccUncorrectable && state != StateWriteWait &&
          state != StateStageWait && state != StateUndoWait) begin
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
