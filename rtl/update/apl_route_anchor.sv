// Route anchor entry steps

module apl_route_anchor
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,

    // Choose the step once the lookup holds
    input logic sample,

    // verilator lint_off UNUSEDSIGNAL
    // A long prefix needs only its own fields of the command.
    input apl_route_command_t command,
    // verilator lint_on UNUSEDSIGNAL

    // Anchor found by the lookup of both homes and the stash
    input logic              found,
    // verilator lint_off UNUSEDSIGNAL
    // Only the form and the inline prefix are compared, because the lookup matched the key.
    input apl_anchor_entry_t found_entry,
    // verilator lint_on UNUSEDSIGNAL
    input apl_status_e       lookup_status,

    // Commit word of a trie change, or the one prefix a reduced trie keeps
    input logic               [WordWidth-1:0] commit_word,
    input logic                               commit_clear,
    input logic                               collapsing,
    input apl_anchor_inline_t                 remaining,

    output apl_anchor_step_e  step,
    output apl_status_e       status,
    output apl_anchor_entry_t step_entry,
    output apl_anchor_entry_t commit_entry
);

  // verilator lint_off UNUSEDSIGNAL
  apl_anchor_inline_t held;
  // verilator lint_on UNUSEDSIGNAL
  apl_anchor_inline_t wanted;
  apl_anchor_step_e   choice;
  apl_status_e        choice_status;
  apl_anchor_entry_t  choice_entry;
  apl_anchor_entry_t  inline_entry;
  logic               found_inline;
  logic               same;

  // Name the prefix of the command in inline form
  assign wanted = '{
          length: command.length[LongLengthWidth-1:0],
          low: command.key[LongLowWidth:1],
          route: command.route
      };

  always_comb begin
    inline_entry = '0;
    inline_entry.valid = 1'b1;
    inline_entry.form = AnchorInline;
    inline_entry.vrf = VrfFieldWidth'(command.vrf);
    inline_entry.upper = command.upper;
    inline_entry.payload = AnchorPayloadWidth'(wanted);
  end

  // Compare with the prefix an inline anchor holds
  assign held = anchor_inline(found_entry.payload);
  assign found_inline = found && found_entry.form == AnchorInline;
  assign same = found_inline && held.length == wanted.length && held.low == wanted.low;

  // Choose the next step
  // An inline anchor that holds another prefix becomes a trie on insert. Replace and delete
  // rewrite it in place, and a delete of its one prefix clears it.
  always_comb begin
    choice = StepReport;
    choice_status = StatusOk;
    choice_entry = inline_entry;
    if (lookup_status != StatusOk) begin
      choice_status = lookup_status;
    end else if (!found) begin
      if (command.op == RouteInsert) choice = StepPlace;
      else choice_status = StatusNotFound;
    end else if (!found_inline) begin
      choice = StepTrie;
    end else if (same) begin
      case (command.op)
        RouteInsert:  choice_status = StatusExists;
        RouteReplace: choice = StepRewrite;
        default: begin
          choice = StepRewrite;
          choice_entry = '0;
        end
      endcase
    end else if (command.op == RouteInsert) begin
      choice = StepPair;
    end else begin
      choice_status = StatusNotFound;
    end
  end

  // Register the choice, so that the step starts from flops
  always_ff @(posedge clk) begin
    if (sample) begin
      step <= choice;
      status <= choice_status;
      step_entry <= choice_entry;
    end
  end

  // Hold the first node of a trie in the anchor entry, or the remaining prefix inline
  always_comb begin
    commit_entry = '0;
    if (collapsing) begin
      commit_entry = inline_entry;
      commit_entry.payload = AnchorPayloadWidth'(remaining);
    end else if (!commit_clear) begin
      commit_entry.valid = 1'b1;
      commit_entry.form = AnchorTrie;
      commit_entry.vrf = VrfFieldWidth'(command.vrf);
      commit_entry.upper = command.upper;
      commit_entry.payload = AnchorPayloadWidth'(apl_node_word_t'(commit_word));
    end
  end

endmodule
