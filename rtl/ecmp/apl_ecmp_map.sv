// ECMP bucket map

module apl_ecmp_map
  import apl_pkg::*;
  import apl_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic wide,

    // Bucket words read from the pool
    input logic                                load_valid,
    input logic             [MapWordWidth-1:0] load_index,
    input apl_bucket_word_t                    load_word,

    // Passes
    input  logic                                               pass_start,
    input  apl_pass_e                                          pass,
    input  logic      [ CountFieldWidth-1:0]                   create_count,
    input  logic      [   CreateMembers-1:0][NextHopWidth-1:0] create_members,
    input  logic      [    NextHopWidth-1:0]                   member,
    input  logic      [    NextHopWidth-1:0]                   replacement,
    output logic                                               pass_busy,
    output logic      [MemberCountWidth-1:0]                   member_buckets,
    output logic                                               replacement_present,
    output logic      [   MapCountWidth-1:0]                   words_ready,

    // Member list
    output logic                        element_valid,
    output logic [    NextHopWidth-1:0] element_key,
    output logic [BucketIndexWidth-1:0] element_bucket,
    output logic                        element_last,
    input  logic                        pick_valid,
    input  logic [    NextHopWidth-1:0] pick_key,
    input  logic                        give_valid,
    input  logic [BucketIndexWidth-1:0] give_bucket,

    // Words for the pool writes
    input  logic             [MapWordWidth-1:0] word_index,
    output apl_bucket_word_t                    word_data
);

  apl_bucket_word_t                                          words          [MapWords];
  logic             [        MapWords-1:0]                   loaded;
  logic             [  EcmpMaxBuckets-1:0]                   removed;
  logic             [        MapWords-1:0]                   word_removed;

  apl_pass_e                                                 mode;
  logic                                                      running;
  logic             [BucketIndexWidth-1:0]                   bucket;
  logic                                                      at_last;
  logic             [CreateIndexWidth-1:0]                   position;
  logic             [   MapCountWidth-1:0]                   words_written;

  logic             [    MapWordWidth-1:0]                   bucket_word;
  logic             [ BucketLaneWidth-1:0]                   bucket_lane;
  logic             [    NextHopWidth-1:0]                   stored;
  logic             [    NextHopWidth-1:0]                   created;
  logic             [     CreateSlots-1:0][NextHopWidth-1:0] member_list;
  logic                                                      advance;
  logic                                                      matches_member;
  logic                                                      write_back;
  logic             [    NextHopWidth-1:0]                   write_value;

  logic                                                      removed_found;
  logic             [BucketIndexWidth-1:0]                   removed_index;
  logic                                                      word_found;
  logic             [    MapWordWidth-1:0]                   word_first;

  // Read the bucket at the head of the pass
  assign bucket_word = bucket[BucketIndexWidth-1:BucketLaneWidth];
  assign bucket_lane = bucket[BucketLaneWidth-1:0];
  always_comb begin
    member_list = '0;
    member_list[CreateMembers-1:0] = create_members;
  end

  assign stored = mode == PassMembers ? member_list[bucket[CreateIndexWidth-1:0]] :
      words[bucket_word][bucket_lane];
  assign created = member_list[position];
  assign matches_member = stored == member;

  // A count waits for the word to arrive from the pool
  assign advance = running && (mode != PassCount || loaded[bucket_word]);

  always_comb begin
    if (mode == PassMembers) begin
      at_last = 32'(bucket) + 1 == 32'(create_count);
    end else if (wide) begin
      at_last = bucket == BucketIndexWidth'(WideBuckets - 1);
    end else begin
      at_last = bucket == BucketIndexWidth'(NarrowBuckets - 1);
    end
  end

  // Feed the member list
  // The member itself never enters the list, so its buckets are counted apart.
  assign element_valid = advance && (mode == PassMembers || mode == PassCount && !matches_member);
  assign element_key = stored;
  assign element_bucket = bucket;
  assign element_last = advance && at_last && (mode == PassMembers || mode == PassCount);

  // Step through the buckets
  // A pass may start in the cycle that clears the map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      mode     <= PassCount;
      bucket   <= '0;
      position <= '0;
    end else if (pass_start) begin
      running  <= pass != PassRemove && pass != PassAdd;
      mode     <= pass;
      bucket   <= '0;
      position <= '0;
    end else if (clear) begin
      running <= 1'b0;
    end else if (advance) begin
      running <= !at_last;
      bucket  <= bucket + BucketIndexWidth'(1);
      if (32'(position) == 32'(create_count) - 1) begin
        position <= '0;
      end else begin
        position <= position + CreateIndexWidth'(1);
      end
    end
  end

  // Gather what the count and the member check find
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      member_buckets      <= '0;
      replacement_present <= 1'b0;
    end else begin
      if (advance && mode == PassCount && matches_member) begin
        member_buckets <= member_buckets + MemberCountWidth'(1);
      end
      if (advance && mode == PassCount && stored == replacement) replacement_present <= 1'b1;
    end
  end

  // Mark the buckets a remove hands out
  apl_prio_enc #(
      .WIDTH(EcmpMaxBuckets)
  ) u_removed_select (
      .request(removed),
      .found  (removed_found),
      .index  (removed_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      removed <= '0;
    end else if (advance && mode == PassCount && matches_member) begin
      removed[bucket] <= 1'b1;
    end else if (pick_valid && removed_found) begin
      removed[removed_index] <= 1'b0;
    end
  end

  // Write the new bucket
  assign write_back  = advance && (mode == PassCreate || mode == PassSwap);
  assign write_value = mode == PassCreate ? created : replacement;

  always_ff @(posedge clk) begin
    if (load_valid) begin
      words[load_index] <= load_word;
    end else if (write_back) begin
      if (mode == PassCreate || matches_member) words[bucket_word][bucket_lane] <= write_value;
    end else if (pick_valid && removed_found) begin
      words[removed_index[BucketIndexWidth-1:BucketLaneWidth]]
          [removed_index[BucketLaneWidth-1:0]] <= pick_key;
    end else if (give_valid) begin
      words[give_bucket[BucketIndexWidth-1:BucketLaneWidth]]
          [give_bucket[BucketLaneWidth-1:0]] <= member;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      loaded <= '0;
    end else if (load_valid) begin
      loaded[load_index] <= 1'b1;
    end
  end

  // Count the finished words
  always_ff @(posedge clk) begin
    if (!rst_n || clear || pass_start) begin
      words_written <= '0;
    end else if (write_back && bucket_lane == BucketLaneWidth'(BucketsPerWord - 1)) begin
      words_written <= words_written + MapCountWidth'(1);
    end
  end

  // A remove finishes its words in order, because it hands out buckets in ascending order
  for (genvar word = 0; word < MapWords; word++) begin : gen_word_removed
    assign word_removed[word] = |removed[word*BucketsPerWord+:BucketsPerWord];
  end

  apl_prio_enc #(
      .WIDTH(MapWords)
  ) u_word_select (
      .request(word_removed),
      .found  (word_found),
      .index  (word_first)
  );

  always_comb begin
    if (mode == PassAdd) begin
      words_ready = MapCountWidth'(MapWords);
    end else if (mode != PassRemove) begin
      words_ready = words_written;
    end else if (word_found) begin
      words_ready = MapCountWidth'(word_first);
    end else begin
      words_ready = MapCountWidth'(MapWords);
    end
  end

  assign pass_busy = running || (mode == PassRemove && |removed);
  assign word_data = words[word_index];

endmodule
