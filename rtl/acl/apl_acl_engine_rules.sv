// ACL rule table updates

module apl_acl_engine_rules
  import apl_pkg::*;
#(
    parameter int unsigned DEPTH = 9,
    localparam int unsigned RuleAddrWidth = width_of(AclRules)
) (
    input logic clk,
    input logic rst_n,

    // Queued updates, a relocation keeps the stored action and valid bit
    input  logic                             push_valid,
    output logic                             push_ready,
    input  logic                             push_relocate,
    input  logic           [RuleIdWidth-1:0] push_rule_id,
    input  apl_rule_word_t                   push_word,
    output logic                             busy,

    // Uncorrectable entries found on read-back since the last clear
    input  logic clear_error,
    output logic read_error,

    // Rule table
    output logic                               req_valid,
    input  logic                               req_ready,
    output apl_maint_op_e                      req_op,
    output logic           [RuleAddrWidth-1:0] req_addr,
    output apl_rule_word_t                     req_data,
    input  logic                               rsp_valid,
    input  apl_rule_word_t                     rsp_data,
    input  apl_ecc_e                           rsp_ecc
);

  typedef struct packed {
    logic                   relocate;
    logic [RuleIdWidth-1:0] rule_id;
    apl_rule_word_t         word;
  } update_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateRead,
    StateReadWait,
    StateWrite,
    StateWriteWait
  } state_e;

  state_e state;
  update_t head;
  // verilator lint_off UNUSEDSIGNAL
  // The relocation flag is acted on when the update is taken from the queue.
  update_t current;
  // verilator lint_on UNUSEDSIGNAL
  apl_rule_word_t write_word;
  apl_rule_word_t relocated;
  logic head_valid;
  logic head_ready;
  logic [$clog2(DEPTH+1)-1:0] count;

  apl_fifo #(
      .WIDTH($bits(update_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  ({push_relocate, push_rule_id, push_word}),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    (count)
  );

  assign busy = count != '0 || state != StateIdle;
  assign head_ready = state == StateIdle;

  // Drive the rule table port
  assign req_valid = state == StateRead || state == StateWrite;
  assign req_op = state == StateRead ? MaintRead : MaintWrite;
  assign req_addr = RuleAddrWidth'(current.rule_id);
  assign req_data = write_word;

  // Take one update at a time, reading first where only the location changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StateIdle;
    end else begin
      case (state)
        StateIdle: if (head_valid) state <= head.relocate ? StateRead : StateWrite;
        StateRead: if (req_ready) state <= StateReadWait;
        // Leave an uncorrectable entry alone, so the error stays visible to software
        StateReadWait: if (rsp_valid) state <= rsp_ecc == EccUncorrectable ? StateIdle : StateWrite;
        StateWrite: if (req_ready) state <= StateWriteWait;
        StateWriteWait: if (rsp_valid) state <= StateIdle;
        default: state <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_error) begin
      read_error <= 1'b0;
    end else if (state == StateReadWait && rsp_valid && rsp_ecc == EccUncorrectable) begin
      read_error <= 1'b1;
    end
  end

  // Replace only the location of a relocated entry
  always_comb begin
    relocated = rsp_data;
    relocated.location = current.word.location;
  end

  always_ff @(posedge clk) begin
    if (state == StateIdle && head_valid) begin
      current <= head;
      write_word <= head.word;
    end
    if (state == StateReadWait && rsp_valid) write_word <= relocated;
  end

endmodule
