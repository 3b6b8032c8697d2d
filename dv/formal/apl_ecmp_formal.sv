// Bucket-only ECMP update harness

module apl_ecmp_formal
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,

    // Manager sequence
    input logic                                clear,
    input logic                                pass_start,
    input apl_pass_e                           pass,
    input logic             [NextHopWidth-1:0] member,
    input logic             [NextHopWidth-1:0] replacement,
    input logic                                load_valid,
    input logic             [MapWordWidth-1:0] load_index,
    input apl_bucket_word_t                    load_word,

    // Member list answers
    input logic                        pick_valid,
    input logic [    NextHopWidth-1:0] pick_key,
    input logic                        give_valid,
    input logic [BucketIndexWidth-1:0] give_bucket,

    // Command under check, taken at the clear
    input logic [1:0] command_select,

    // Bucket under watch, held for the whole run
    input logic [BucketIndexWidth-1:0] watch_bucket
);

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseCleared,
    PhaseCount,
    PhaseUpdate,
    PhaseDone
  } phase_e;

  typedef enum logic [1:0] {
    CommandRemove,
    CommandAdd,
    CommandSwap
  } command_e;

  logic                                    rst_n = 1'b0;
  logic                                    past_valid = 1'b0;
  phase_e                                  phase;
  command_e                                command;
  command_e                                held_command;
  logic             [    NextHopWidth-1:0] held_member;
  logic             [    NextHopWidth-1:0] held_replacement;
  logic             [BucketIndexWidth-1:0] watch_held;
  logic             [    MapWordWidth-1:0] watch_word;
  logic             [        MapWords-1:0] loaded;
  logic             [    NextHopWidth-1:0] original;
  logic             [    NextHopWidth-1:0] watched;
  logic                                    all_loaded;
  logic                                    pass_busy;
  logic             [MemberCountWidth-1:0] member_buckets;
  logic                                    replacement_present;
  logic             [   MapCountWidth-1:0] words_ready;
  logic                                    element_valid;
  logic             [    NextHopWidth-1:0] element_key;
  logic             [BucketIndexWidth-1:0] element_bucket;
  logic                                    element_last;
  apl_bucket_word_t                        word_data;
  apl_pass_e                               update_pass;
  logic                                    changed;
  logic                                    allowed;

  // Hold reset for the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end

  // Follow the manager through one member command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase  <= PhaseIdle;
      loaded <= '0;
    end else begin
      case (phase)
        PhaseIdle, PhaseDone: begin
          if (clear) begin
            phase  <= PhaseCleared;
            loaded <= '0;
          end
        end
        PhaseCleared: if (pass_start) phase <= PhaseCount;
        PhaseCount: if (pass_start) phase <= PhaseUpdate;
        default: if (!pass_busy) phase <= PhaseDone;
      endcase
      if (load_valid) loaded[load_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    watch_held <= watch_bucket;
    if (clear && (phase == PhaseIdle || phase == PhaseDone)) held_command <= command;
    if (phase == PhaseCleared && pass_start) begin
      held_member <= member;
      held_replacement <= replacement;
    end
    if (load_valid && load_index == watch_word)
      original <= load_word[watch_bucket[BucketLaneWidth-1:0]];
  end

  assign command = command_e'(command_select);
  assign watch_word = watch_bucket[BucketIndexWidth-1:BucketLaneWidth];
  assign all_loaded = &loaded[NarrowWords-1:0];

  always_comb begin
    case (held_command)
      CommandAdd: update_pass = PassAdd;
      CommandSwap: update_pass = PassSwap;
      default: update_pass = PassRemove;
    endcase
  end

  // Keep the inputs to the order the manager drives them in
  // Each bucket word is read from the pool once per command, so a second load is ruled out. The
  // member list picks only for a remove and gives only for an add, once the count is done.
  always_comb begin
    if (rst_n) begin
      assume (!past_valid || watch_bucket == watch_held);
      assume (int'(watch_bucket) < NarrowBuckets);
      assume (command == CommandRemove || command == CommandAdd || command == CommandSwap);
      assume (!clear || phase == PhaseIdle || phase == PhaseDone);
      assume (!pass_start || phase == PhaseCleared || phase == PhaseCount);
      assume (!pass_start || phase != PhaseCleared || pass == PassCount);
      assume (!pass_start || phase != PhaseCount || pass == update_pass && !pass_busy && all_loaded);
      assume (!load_valid || phase == PhaseCount && int'(load_index) < NarrowWords
              && !loaded[load_index]);
      assume (!pick_valid || phase == PhaseUpdate && held_command == CommandRemove);
      assume (!give_valid || held_command == CommandAdd && int'(give_bucket) < NarrowBuckets
              && (phase == PhaseUpdate || phase == PhaseCount && all_loaded && !pass_busy));
      assume (phase != PhaseCount && phase != PhaseUpdate || member == held_member
              && replacement == held_replacement);
    end
  end

  apl_ecmp_map u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .wide               (1'b0),
      .load_valid         (load_valid),
      .load_index         (load_index),
      .load_word          (load_word),
      .pass_start         (pass_start),
      .pass               (pass),
      .create_count       ('0),
      .create_members     ('0),
      .member             (member),
      .replacement        (replacement),
      .pass_busy          (pass_busy),
      .member_buckets     (member_buckets),
      .replacement_present(replacement_present),
      .words_ready        (words_ready),
      .element_valid      (element_valid),
      .element_key        (element_key),
      .element_bucket     (element_bucket),
      .element_last       (element_last),
      .pick_valid         (pick_valid),
      .pick_key           (pick_key),
      .give_valid         (give_valid),
      .give_bucket        (give_bucket),
      .word_index         (watch_word),
      .word_data          (word_data)
  );

  // Read the watched bucket from the map itself, because the map's word port follows the pass
  // while one runs
  assign watched = u_map.words[watch_bucket[BucketIndexWidth-1:BucketLaneWidth]]
      [watch_bucket[BucketLaneWidth-1:0]];

  // Check that the command rewrites only the buckets it hands on
  // A remove changes only buckets of the member, a swap hands exactly those to the replacement,
  // and an add gives buckets only to the new member.
  always_comb begin
    case (held_command)
      CommandAdd: allowed = watched == held_member;
      CommandSwap: allowed = original == held_member && watched == held_replacement;
      default: allowed = original == held_member;
    endcase
  end

  assign changed = watched != original;

  always_ff @(posedge clk) begin
    if (past_valid && phase >= PhaseCount && phase <= PhaseDone && loaded[watch_word]) begin
      assert (!changed || allowed);
    end
  end

  // Check the map state that makes the proof inductive
  // A marked bucket still holds the member during the count and held it before the remove.
  always_ff @(posedge clk) begin
    if (past_valid) begin
      assert (phase <= PhaseDone);
      assert (u_map.loaded == loaded);
      assert (phase != PhaseIdle && phase != PhaseCleared || loaded == '0);
      assert (phase != PhaseCount || u_map.mode == PassCount);
      assert (phase != PhaseUpdate && phase != PhaseDone || u_map.mode == update_pass);
      assert (phase != PhaseDone || u_map.removed == '0 || held_command != CommandRemove);
      assert (phase == PhaseCount || phase == PhaseUpdate && held_command == CommandSwap
              || !u_map.running);
      assert (phase == PhaseCount || phase == PhaseUpdate || phase == PhaseDone
              || u_map.removed == '0);
      assert (!u_map.removed[watch_bucket] || phase != PhaseCount
              || watched == held_member && loaded[watch_word]);
      assert (!u_map.removed[watch_bucket] || phase != PhaseUpdate && phase != PhaseDone
              || held_command != CommandRemove || original == held_member);
    end
  end

  // Reach a marked bucket of the removed member
  always_ff @(posedge clk) begin
    if (past_valid) cover (phase == PhaseCount && u_map.removed[watch_bucket]);
  end

endmodule
