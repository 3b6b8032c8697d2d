// Route path reader

module apl_route_path
  import apl_pkg::*;
  import apl_walk_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start,
    // First node of an extension trie, held in its anchor entry
    input apl_node_word_t     first_node,
    // verilator lint_off UNUSEDSIGNAL
    // The reader needs only the fields that address the path or the audited word.
    input apl_route_command_t command,
    // verilator lint_on UNUSEDSIGNAL

    output logic                      path_valid,
    input  logic                      path_taken,
    output logic [   BankIdWidth-1:0] path_bank,
    output logic [RouteAddrWidth-1:0] path_addr,

    input logic                         read_valid,
    input logic     [MaintTagWidth-1:0] read_tag,
    input logic     [    WordWidth-1:0] read_data,
    input apl_ecc_e                     read_ecc,

    output logic                               done,
    output logic                               ecc_error,
    output logic            [   WordWidth-1:0] word,
    output apl_ecc_e                           word_ecc,
    output logic            [  LevelWidth-1:0] depth,
    output apl_root_word_t                     root_word,
    output apl_short_word_t                    short_word,
    output apl_node_word_t                     node_word [1:TrieLevels],
    output logic            [NodePtrWidth-1:0] node_addr [1:TrieLevels]
);

  typedef enum logic [1:0] {
    PathIdle,
    PathIssue,
    PathWait,
    PathStep
  } path_state_e;

  path_state_e                             state;
  logic           [        LevelWidth-1:0] level;
  logic                                    word_bad;
  apl_root_word_t                          word_root;
  apl_node_word_t                          word_node;
  logic           [            Stride-1:0] nibble;
  logic           [      ExternalBits-1:0] external_below;
  logic           [ExternalCountWidth-1:0] child_offset;
  logic           [      NodePtrWidth-1:0] child_addr;
  logic                                    at_target;
  logic                                    descend;
  logic                                    path_response;
  logic                                    from_anchor;

  // Name the word in hand
  assign word_bad = word_ecc == EccUncorrectable;
  assign word_root = apl_root_word_t'(word[RootWordWidth-1:0]);
  assign word_node = apl_node_word_t'(word);
  assign nibble = route_nibble(command.key, level + 1'b1);

  // Locate the child on the path
  always_comb begin
    for (int index = 0; index < ExternalBits; index++) begin
      external_below[index] = word_node.external[index] && index < int'(nibble);
    end
  end

  apl_popcount #(
      .WIDTH(ExternalBits)
  ) u_child_offset (
      .bits (external_below),
      .count(child_offset)
  );

  assign child_addr = word_node.child_base + NodePtrWidth'(child_offset);
  assign at_target = level == command.stage;
  assign descend = !at_target && word_node.external[nibble];
  assign path_response = read_valid && read_tag == route_tag(TagPath, '0);

  // Start an extension walk at its first node, which needs no read
  assign from_anchor = command.trie == TrieExt && command.target == TargetTrie;

  // Step down the path one word at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PathIdle;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        PathIdle:  if (start) state <= from_anchor ? PathStep : PathIssue;
        PathIssue: if (path_taken) state <= PathWait;
        PathWait:  if (path_response) state <= PathStep;
        PathStep: begin
          if (word_bad) begin
            state <= PathIdle;
            done  <= 1'b1;
          end else if (level == '0) begin
            if (command.target == TargetTrie && word_root.valid) begin
              state <= PathIssue;
            end else begin
              state <= PathIdle;
              done  <= 1'b1;
            end
          end else if (descend) begin
            state <= PathIssue;
          end else begin
            state <= PathIdle;
            done  <= 1'b1;
          end
        end
        default:   state <= PathIdle;
      endcase
    end
  end

  // Form each read address
  always_ff @(posedge clk) begin
    if (state == PathIdle && start) begin
      level <= from_anchor ? LevelWidth'(1) : '0;
      depth <= '0;
      ecc_error <= 1'b0;
      path_addr <= '0;
      case (command.target)
        TargetShortA: begin
          path_bank <= BankIdWidth'(BankShortA);
          path_addr[ShortAAddrWidth-1:0] <= ShortAAddrWidth'({command.vrf, command.family});
        end
        TargetShortB: begin
          path_bank <= BankIdWidth'(BankShortB);
          path_addr[ShortBAddrWidth-1:0] <= ShortBAddrWidth'({
            command.vrf, command.family, route_nibble(command.key, 0)
          });
        end
        TargetWord: begin
          path_bank <= command.audit_bank;
          path_addr <= command.audit_addr;
        end
        default: begin
          path_bank <= BankIdWidth'(BankRoot);
          path_addr[RootAddrWidth-1:0] <= RootAddrWidth'({
            command.vrf, command.family, route_nibble(command.key, 0), route_nibble(command.key, 1)
          });
        end
      endcase
    end

    if (state == PathIdle && start && from_anchor) begin
      word <= WordWidth'(first_node);
      word_ecc <= EccClean;
      node_addr[1] <= '0;
    end

    if (state == PathWait && path_response) begin
      word <= read_data;
      word_ecc <= read_ecc;
    end

    if (state == PathStep) begin
      ecc_error <= word_bad;
      if (level == '0) begin
        root_word <= word_root;
        short_word <= apl_short_word_t'(word[ShortWordWidth-1:0]);
        node_addr[1] <= word_root.child;
        path_bank <= node_bank(TrieWalk, LevelWidth'(1));
        path_addr <= '0;
        path_addr[NodePtrWidth-1:0] <= word_root.child;
        level <= LevelWidth'(1);
      end else begin
        node_word[level] <= word_node;
        if (!word_bad) depth <= level;
        if (descend) begin
          node_addr[level+1'b1] <= child_addr;
          path_bank <= node_bank(command.trie, level + 1'b1);
          path_addr <= '0;
          path_addr[NodePtrWidth-1:0] <= child_addr;
          level <= level + 1'b1;
        end
      end
    end
  end

  assign path_valid = state == PathIssue;

endmodule
