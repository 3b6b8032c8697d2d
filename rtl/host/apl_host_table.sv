// IPv6 host table

module apl_host_table
  import apl_pkg::*;
#(
    localparam int unsigned Ways = 2,
    localparam int unsigned IndexWidth = width_of(HostBuckets),
    localparam int unsigned BucketWordWidth = $bits(apl_host_bucket_word_t),
    localparam int unsigned Candidates = Ways * HostSlots + HostStashEntries
) (
    input logic clk,
    input logic rst_n,

    // Lookup key and token from the front end, in the key cycle
    input logic         key_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The host table takes only the family, VRF and destination of the ACL key.
    input apl_acl_key_t key,
    // verilator lint_on UNUSEDSIGNAL
    input apl_token_t   token,

    // Host result for the result stage, in the result read cycle
    apl_side_if.host_source side,

    // Table maintenance
           apl_maint_if.bank                             way_maint     [Ways],
           apl_maint_if.bank                             stash_maint,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         init_done,
    output apl_bank_error_t     [              Ways-1:0] error
);

  localparam int unsigned WayReadCycle = HostWayReadCycle;
  localparam int unsigned StashCompareCycle = WayReadCycle + BankReadLatency;
  localparam int unsigned ProbeCycles = WayReadCycle - KeyCycle;
  localparam int unsigned DelayDepth = 2 ** $clog2(ProbeCycles);
  localparam int unsigned DelayPointerWidth = $clog2(DelayDepth);

  // Lookup state carried from the key to the ways
  typedef struct packed {
    logic       read;
    apl_token_t token;
  } probe_t;

  typedef struct packed {
    logic [VrfFieldWidth-1:0]        vrf;
    logic [AddrWidth-1:0]            addr;
    logic [Ways-1:0][IndexWidth-1:0] index;
  } probe_data_t;

  // Lookup state carried through the way read
  typedef struct packed {
    logic                     read;
    apl_token_t               token;
    logic [VrfFieldWidth-1:0] vrf;
    logic [AddrWidth-1:0]     addr;
  } compare_t;

  function automatic probe_t probe_control();
    probe_t bits = '0;
    bits.read = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  function automatic compare_t compare_control();
    compare_t bits = '0;
    bits.read = 1'b1;
    bits.token.valid = 1'b1;
    return bits;
  endfunction

  localparam probe_t ProbeControl = probe_control();
  localparam compare_t CompareControl = compare_control();

  apl_lookup_if #(
      .ADDR_W(IndexWidth),
      .DATA_W(BucketWordWidth)
  ) way_slot[Ways] ();

  apl_inject_if way_inject[Ways] ();

  logic                  [             Ways-1:0][IndexWidth-1:0] hash_index;
  probe_t                                                        probe_in;
  probe_t                                                        probe;
  logic                  [             Ways-1:0]                 reserve_in;
  logic                  [             Ways-1:0]                 way_reserve;
  probe_data_t                                                   probe_data_in;
  probe_data_t                                                   probe_data;
  logic                  [DelayPointerWidth-1:0]                 delay_pointer;
  compare_t                                                      compare_in;
  compare_t                                                      compare;
  apl_host_entry_t       [ HostStashEntries-1:0]                 stash_entries;
  logic                  [             Ways-1:0]                 way_init_done;
  logic                                                          stash_commit;

  apl_host_bucket_word_t [             Ways-1:0]                 way_word;
  apl_host_entry_t       [       Candidates-1:0]                 candidate;
  logic                  [       Candidates-1:0]                 match;
  logic                  [       Candidates-1:0]                 match_q;
  apl_route_word_t       [       Candidates-1:0]                 route_q;
  logic                                                          ecc_error_q;
  apl_host_result_t                                              host_q;

  // Hash {vrf, address} for both ways
  apl_host_hash u_hash (
      .vrf  (key.vrf),
      .addr (key.dst_addr),
      .home0(hash_index[0]),
      .home1(hash_index[1])
  );

  // Read the ways only for IPv6 lookups with a good VRF
  always_comb begin
    probe_in       = '0;
    probe_in.read  = key_valid && key.family == FamilyIpv6 && 32'(key.vrf) < VrfCount;
    probe_in.token = token;
  end

  apl_step_delay #(
      .state_t(probe_t),
      .CYCLES (ProbeCycles),
      .CONTROL(ProbeControl)
  ) u_probe_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (probe_in),
      .out_state(probe)
  );

  // Reserve each way a cycle ahead of its read or commit
  for (genvar way = 0; way < Ways; way++) begin : gen_reserve
    assign reserve_in[way] = probe_in.read ||
        (token.valid && token.table_id == TableHostWay0 + apl_table_t'(way));
  end

  apl_step_delay #(
      .state_t(logic [Ways-1:0]),
      .CYCLES (ProbeCycles - 1),
      .CONTROL('1)
  ) u_reserve_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (reserve_in),
      .out_state(way_reserve)
  );

  // Delay the key and its homes in a register file
  // Every cycle writes one word and reads the word written ProbeCycles - 1 cycles earlier, so
  // the registered read data lines up with the control bits. The data is used only under read.
  assign probe_data_in = '{vrf: key.vrf, addr: key.dst_addr, index: hash_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_pointer <= '0;
    end else begin
      delay_pointer <= delay_pointer + DelayPointerWidth'(1);
    end
  end

  apl_ram_1r1w #(
      .DEPTH(DelayDepth),
      .WIDTH($bits(probe_data_t))
  ) u_probe_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(delay_pointer),
      .wdata(probe_data_in),
      .re   (1'b1),
      .raddr(delay_pointer - DelayPointerWidth'(ProbeCycles - 1)),
      .rdata(probe_data)
  );

  // Drive the way slots
  assign way_slot[0].read    = probe.read;
  assign way_slot[0].commit  = probe.token.valid && probe.token.table_id == TableHostWay0;
  assign way_slot[0].addr    = probe_data.index[0];
  assign way_slot[0].reserve = way_reserve[0];
  assign way_slot[1].read    = probe.read;
  assign way_slot[1].commit  = probe.token.valid && probe.token.table_id == TableHostWay1;
  assign way_slot[1].addr    = probe_data.index[1];
  assign way_slot[1].reserve = way_reserve[1];

  always_comb begin
    compare_in       = '0;
    compare_in.read  = probe.read;
    compare_in.token = probe.token;
    compare_in.vrf   = probe_data.vrf;
    compare_in.addr  = probe_data.addr;
  end

  apl_step_delay #(
      .state_t(compare_t),
      .CYCLES (StashCompareCycle - WayReadCycle),
      .CONTROL(CompareControl)
  ) u_compare_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_state (compare_in),
      .out_state(compare)
  );

  // Compare the eight way entries and the stash
  assign stash_commit = compare.token.valid && compare.token.table_id == TableHostStash;

  assign way_word[0]  = way_slot[0].data;
  assign way_word[1]  = way_slot[1].data;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      for (int slot = 0; slot < HostSlots; slot++)
      candidate[way*HostSlots+slot] = way_word[way][slot];
    end
    for (int entry = 0; entry < HostStashEntries; entry++) begin
      candidate[Ways*HostSlots+entry] = stash_entries[entry];
    end
    for (int index = 0; index < Candidates; index++) begin
      match[index] = compare.read && candidate[index].valid && candidate[index].vrf == compare.vrf &&
          candidate[index].addr == compare.addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_q <= '0;
      ecc_error_q <= 1'b0;
    end else begin
      match_q <= match;
      ecc_error_q <= compare.read && (way_slot[0].double_error || way_slot[1].double_error);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < Candidates; index++) route_q[index] <= candidate[index].route;
  end

  // Select the hit in the cycle before the result read
  // An entry can sit in two places only while a cuckoo move copies it, and both copies hold the
  // same route, so the lowest match is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_q <= '0;
    end else begin
      host_q <= '0;
      host_q.ecc_error <= ecc_error_q;
      for (int index = Candidates - 1; index >= 0; index--) begin
        if (match_q[index]) begin
          host_q.hit   <= 1'b1;
          host_q.route <= route_q[index];
        end
      end
    end
  end

  assign side.host = host_q;

  // Way banks and stash
  apl_inject_fanout #(
      .TARGETS(Ways)
  ) u_inject_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(way_inject)
  );

  apl_table_bank #(
      .TABLE_ID(TableHostWay0),
      .DEPTH   (HostBuckets),
      .DATA_W  (BucketWordWidth)
  ) u_way0_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (way_slot[0]),
      .maint         (way_maint[0]),
      .inject        (way_inject[0]),
      .scrub_interval(scrub_interval),
      .init_done     (way_init_done[0]),
      .error         (error[0])
  );

  apl_table_bank #(
      .TABLE_ID(TableHostWay1),
      .DEPTH   (HostBuckets),
      .DATA_W  (BucketWordWidth)
  ) u_way1_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (way_slot[1]),
      .maint         (way_maint[1]),
      .inject        (way_inject[1]),
      .scrub_interval(scrub_interval),
      .init_done     (way_init_done[1]),
      .error         (error[1])
  );

  apl_host_stash u_stash (
      .clk    (clk),
      .rst_n  (rst_n),
      .maint  (stash_maint),
      .commit (stash_commit),
      .entries(stash_entries)
  );

  // Gather init in a register, so that no unit passes it on through logic
  always_ff @(posedge clk) begin
    if (!rst_n) init_done <= 1'b0;
    else init_done <= &way_init_done;
  end

endmodule
