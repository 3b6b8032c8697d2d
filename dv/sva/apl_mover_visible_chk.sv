// Cuckoo move visibility checker

module apl_mover_visible_chk
  import apl_pkg::*;
#(
    parameter  type         ENTRY_T   = logic                 [7:0],
    parameter  int unsigned SLOTS     = 4,
    parameter  int unsigned BUCKET_W  = 9,
    parameter  int unsigned MAX_MOVES = 8,
    parameter  bit          SLICED    = 1'b0,
    localparam int unsigned SlotWidth = $clog2(SLOTS),
    localparam int unsigned MoveWidth = $clog2(MAX_MOVES + 1),
    localparam int unsigned UnitSlots = SLICED ? 1 : SLOTS
) (
    input logic clk,
    input logic rst_n,

    input logic                                start,
    input logic                                busy,
    input logic                                error,
    input logic [MoveWidth-1:0]                moves,
    input logic [  MAX_MOVES:0]                plan_table,
    input logic [  MAX_MOVES:0][ BUCKET_W-1:0] plan_bucket,
    input logic [  MAX_MOVES:0][SlotWidth-1:0] plan_slot,

    input logic                          req_valid,
    input logic                          req_ready,
    input logic                          req_table,
    input apl_maint_op_e                 req_op,
    input logic          [ BUCKET_W-1:0] req_bucket,
    input logic          [SlotWidth-1:0] req_slot,
    input ENTRY_T        [UnitSlots-1:0] req_data,
    input logic                          rsp_valid,
    input ENTRY_T        [UnitSlots-1:0] rsp_data,
    input apl_ecc_e                      rsp_ecc
);

  localparam int unsigned Positions = MAX_MOVES + 1;

  typedef struct packed {
    apl_maint_op_e        op;
    logic                 table_sel;
    logic [BUCKET_W-1:0]  bucket;
    logic [SlotWidth-1:0] slot;
  } request_t;

  request_t [          1:0] open_requests;
  logic     [          1:0] open_count;
  request_t                 answered;
  logic                     req_fire;
  logic                     answer;

  logic     [Positions-1:0] known;
  logic     [Positions-1:0] unsure;
  ENTRY_T   [Positions-1:0] content;
  ENTRY_T   [Positions-1:0] pending;
  logic     [Positions-1:0] watching;
  ENTRY_T   [Positions-1:0] watched;
  logic     [Positions-1:0] present;
  logic     [Positions-1:0] holds;
  logic     [Positions-1:0] arrived;
  logic     [Positions-1:0] moved;
  logic                     alarm;
  logic                     busy_past;
  logic                     ended;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || $time == 0);

  assign req_fire = req_valid && req_ready;
  assign answered = open_requests[0];
  assign answer   = rsp_valid && open_count != '0;

  // Find the entry of a word that a position names, if the word carries it
  function automatic logic carries(input logic [SlotWidth-1:0] slot,
                                   input logic [SlotWidth-1:0] unit_slot);
    return !SLICED || slot == unit_slot;
  endfunction

  function automatic ENTRY_T entry_of(input ENTRY_T [UnitSlots-1:0] word,
                                      input logic [SlotWidth-1:0] slot);
    return SLICED ? word[0] : word[int'(slot)];
  endfunction

  // Keep the requests the bank has still to answer
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      open_count <= '0;
    end else begin
      if (answer) open_requests[0] <= open_requests[1];
      if (req_fire) begin
        open_requests[int'(open_count)-int'(answer)] <= '{req_op, req_table, req_bucket, req_slot};
      end
      open_count <= open_count + 2'(req_fire) - 2'(answer);
    end
  end

  // Shadow every chain position from the words the mover reads and writes
  // A stage lands only at the commit, so the position it names stays unsure until the next start.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      known    <= '0;
      unsure   <= '0;
      watching <= '0;
    end else begin
      for (int index = 0; index < Positions; index++) begin
        if (req_fire && req_op != MaintRead && req_table == plan_table[index]
            && req_bucket == plan_bucket[index] && carries(
                plan_slot[index], req_slot
            ) && !(known[index] && content[index] == entry_of(
                req_data, plan_slot[index]
            ))) begin
          unsure[index]  <= 1'b1;
          pending[index] <= entry_of(req_data, plan_slot[index]);
        end
        if (answer && answered.table_sel == plan_table[index]
            && answered.bucket == plan_bucket[index]
            && carries(
                plan_slot[index], answered.slot
            )) begin
          if (answered.op == MaintRead && rsp_ecc != EccUncorrectable) begin
            known[index]   <= 1'b1;
            content[index] <= entry_of(rsp_data, plan_slot[index]);
            if (!watching[index] && index < int'(moves)) begin
              watching[index] <= 1'b1;
              watched[index]  <= entry_of(rsp_data, plan_slot[index]);
            end
          end else if (answered.op == MaintWrite && unsure[index]) begin
            unsure[index]  <= 1'b0;
            known[index]   <= 1'b1;
            content[index] <= pending[index];
          end
        end
      end
    end
  end

  // Note each watched entry whose move was acknowledged without an uncorrectable answer
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      moved <= '0;
    end else begin
      for (int index = 0; index < MAX_MOVES; index++) begin
        if (answer && answered.op == MaintWrite && rsp_ecc != EccUncorrectable
            && unsure[index+1] && watching[index] && pending[index+1] == watched[index]
            && answered.table_sel == plan_table[index+1]
            && answered.bucket == plan_bucket[index+1]
            && carries(
                plan_slot[index+1], answered.slot
            )) begin
          moved[index] <= 1'b1;
        end
      end
    end
  end

  // Note an uncorrectable read, or slot write before the mover has stopped
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      alarm <= 1'b0;
    end else if (answer && rsp_ecc == EccUncorrectable && (answered.op == MaintRead
                 || SLICED && answered.op == MaintWrite && !error)) begin
      alarm <= 1'b1;
    end
  end

  // Find each watched entry at its old slot or its new one
  always_comb begin
    for (int index = 0; index < Positions; index++) begin
      holds[index]   = known[index] && !unsure[index] && content[index] == watched[index];
      arrived[index] = 1'b0;
      if (index < MAX_MOVES) begin
        arrived[index] = known[index+1] && !unsure[index+1] && content[index+1] == watched[index];
      end
      present[index] = holds[index] || arrived[index];
    end
  end

  // Keep every entry of the chain visible to lookups while it moves
  for (genvar index = 0; index < MAX_MOVES; index++) begin : gen_visible
    assert property (busy && watching[index] |-> present[index])
    else $error("cuckoo mover: entry at chain position %0d is in neither of its slots", index);
  end

  // Report an uncorrectable answer as an error of the chain
  always_ff @(posedge clk) begin
    if (!rst_n) busy_past <= 1'b0;
    else busy_past <= busy;
  end

  assign ended = busy_past && !busy;

  assert property (ended && alarm |-> error)
  else $error("cuckoo mover: chain ended without error after an uncorrectable answer");

  // Leave every watched entry in exactly one slot, the new one only once its move is acknowledged
  for (genvar index = 0; index < MAX_MOVES; index++) begin : gen_placed
    assert property (ended && watching[index] |-> holds[index] != moved[index]
                     && arrived[index] == moved[index])
    else $error("cuckoo mover: chain left the entry of position %0d in the wrong slots", index);
  end

endmodule
