// SECDED table bank

module apl_table_bank
  import apl_pkg::*;
#(
    parameter apl_table_t TABLE_ID = TableNone,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned LANE_W = 128,
    // Give lookups the corrected word in the cycle after the read, unregistered, so a wide bank
    // can compare in that cycle instead of registering the whole word.
    parameter bit EARLY_SLOT = 1'b0,
    // Serve the maintenance port one slice of the word at a time, merging it into the stored word
    parameter int unsigned SLICES = 1,
    // Take maintenance requests into a two-entry buffer and grant them from there, for a bank whose
    // owner cannot reserve its slot a cycle ahead. The lookup slot still drives the RAM directly.
    parameter bit MAINT_REGISTER = 1'b0
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
           apl_lookup_if.bank                            slot,
           apl_maint_if.bank                             maint,
           apl_inject_if.target                          inject,
    input  logic                [ScrubIntervalWidth-1:0] scrub_interval,
    output logic                                         init_done,
    output apl_bank_error_t                              error
);

  localparam int unsigned BankAddrWidth = width_of(DEPTH);
  localparam int unsigned SliceWidth = DATA_W / SLICES;
  localparam int unsigned SliceIdWidth = width_of(SLICES);
  localparam int unsigned SliceLanes = (SliceWidth + LANE_W - 1) / LANE_W;
  localparam int unsigned Lanes = SLICES * SliceLanes;

  // Split each slice into lanes that differ by at most one bit, to avoid storing pad bits.
  function automatic int unsigned lane_width(input int unsigned lane);
    return (SliceWidth + SliceLanes - 1 - lane % SliceLanes) / SliceLanes;
  endfunction

  function automatic int unsigned lane_base(input int unsigned lane);
    int unsigned base = 0;
    for (int unsigned index = 0; index < lane; index++) base += lane_width(index);
    return base;
  endfunction

  function automatic int unsigned code_base(input int unsigned lane);
    int unsigned base = 0;
    for (int unsigned index = 0; index < lane; index++) begin
      base += lane_width(index) + secded_check_bits(lane_width(index));
    end
    return base;
  endfunction

  localparam int unsigned SliceCodeWidth = code_base(SliceLanes);
  localparam int unsigned CodeWidth = code_base(Lanes);

  typedef enum logic [2:0] {
    InjectIdle,
    InjectRead,
    InjectCapture,
    InjectWrite,
    InjectDone,
    InjectHold
  } inject_state_e;

  logic                                   request_valid;
  logic                                   request_ready;
  logic                                   request_open;
  apl_maint_op_e                          request_op;
  logic              [ BankAddrWidth-1:0] request_addr;
  logic              [    SliceWidth-1:0] request_data;
  logic              [ MaintTagWidth-1:0] request_tag;
  // verilator lint_off UNUSEDSIGNAL
  // A bank of one slice ignores the slice index.
  logic              [  SliceIdWidth-1:0] request_slice;
  // verilator lint_on UNUSEDSIGNAL

  logic                                   slot_used;
  logic                                   slot_busy;
  logic                                   word_op;
  logic                                   maint_grant;
  logic                                   maint_read;
  logic                                   maint_write;
  logic                                   maint_take;
  logic                                   merge_read;
  logic                                   merge_p1;
  logic                                   merge_write;
  // verilator lint_off UNUSEDSIGNAL
  // A bank that buffers its requests does not look a cycle ahead.
  logic                                   merge_write_next;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   merge_store;
  logic                                   maint_holds;
  logic                                   port_free;
  logic                                   sweep_free;
  logic                                   table_write;
  logic                                   init_write;
  logic                                   scrub_read;
  logic                                   scrub_write;
  logic                                   scrub_capture;
  logic                                   scrub_load;
  logic                                   scrub_deferred;
  logic              [ BankAddrWidth-1:0] sweep_addr;

  logic                                   staged;
  logic                                   commit_done;
  logic              [ BankAddrWidth-1:0] maint_addr;
  logic              [        SLICES-1:0] take_slice;
  logic              [        SLICES-1:0] keep_slice;
  logic              [     CodeWidth-1:0] word_code;
  logic              [     CodeWidth-1:0] fixed_code;
  logic              [     CodeWidth-1:0] write_code;
  logic                                   clearing;

  inject_state_e                          inject_state;
  logic                                   inject_claim;
  logic                                   inject_owned;
  logic                                   inject_done;
  logic                                   inject_skipped;
  logic                                   inject_start;
  logic                                   inject_busy;
  logic                                   inject_read;
  logic                                   inject_capture;
  logic                                   inject_write;
  logic                                   inject_cancelled;
  logic              [ BankAddrWidth-1:0] inject_addr;
  logic              [         Lanes-1:0] flip_lane;
  logic                                   flip_pair;
  logic              [     CodeWidth-1:0] flip_mask;

  logic              [    SliceWidth-1:0] encode_data;
  logic              [SliceCodeWidth-1:0] slice_code;
  logic                                   ram_enable;
  logic                                   ram_write;
  logic              [ BankAddrWidth-1:0] side_addr;
  logic              [ BankAddrWidth-1:0] ram_addr;
  logic              [     CodeWidth-1:0] ram_wdata;
  logic              [     CodeWidth-1:0] ram_rdata;

  logic                                   lookup_read_p1;
  logic                                   maint_read_p1;
  logic                                   scrub_read_p1;
  logic                                   response_p1;
  apl_maint_op_e                          response_op_p1;
  logic              [ MaintTagWidth-1:0] response_tag_p1;
  logic              [ BankAddrWidth-1:0] read_addr_p1;
  logic                                   any_read_p1;

  logic              [     CodeWidth-1:0] fix_mask;
  logic              [        DATA_W-1:0] corrected;
  logic              [         Lanes-1:0] lane_single;
  logic              [         Lanes-1:0] lane_double;
  logic              [         Lanes-1:0] kept_lane;
  apl_ecc_e          [    MaintLanes-1:0] response_lane_ecc;
  logic                                   word_single;
  logic                                   word_double;
  apl_ecc_e                               kept_ecc;
  apl_ecc_e                               write_ecc;

  logic              [    SliceWidth-1:0] read_data;
  logic                                   response_valid;
  apl_maint_op_e                          response_op;
  logic              [ MaintTagWidth-1:0] response_tag;
  apl_ecc_e                               response_ecc;
  logic                                   scrub_result;
  logic                                   scrub_corrected;
  logic                                   error_valid;
  logic                                   error_double;
  apl_error_source_e                      error_source;
  logic              [ BankAddrWidth-1:0] error_addr;

  // Check parameters
  if (DEPTH < 2 || BankAddrWidth > TableAddrWidth) begin : gen_depth_check
    $error("apl_table_bank needs DEPTH from 2 to 2**TableAddrWidth, got %0d", DEPTH);
  end

  if (SLICES < 1 || DATA_W % SLICES != 0 || (SLICES > 1 && !EARLY_SLOT)) begin : gen_slice_check
    $error("apl_table_bank needs SLICES dividing DATA_W, and EARLY_SLOT for more than one");
  end

  if (Lanes > MaintLanes) begin : gen_lane_count_check
    $error("apl_table_bank reports at most %0d lanes, got DATA_W %0d", MaintLanes, DATA_W);
  end

  if (BankReadLatency + 2 * 32'(MAINT_REGISTER) > MaintInFlight) begin : gen_flight_check
    $error("apl_table_bank can hold more maintenance requests than MaintInFlight");
  end

  if (lane_width(SliceLanes - 1) < 2) begin : gen_lane_check
    $error("apl_table_bank needs two data bits per lane for injection, got DATA_W %0d", DATA_W);
  end

  // Buffer the request, or take it from the port
  if (MAINT_REGISTER) begin : gen_maint_register
    localparam int unsigned BufferWidth = $bits(
        apl_maint_op_e
    ) + BankAddrWidth + SliceWidth + MaintTagWidth + SliceIdWidth;

    logic request_space;
    logic word_refused;

    apl_skid #(
        .WIDTH(BufferWidth)
    ) u_request_skid (
        .clk(clk),
        .rst_n(rst_n && init_done),
        .in_valid(maint.req_valid),
        .in_ready(request_space),
        .in_data({
          maint.req_op,
          BankAddrWidth'(maint.req_addr),
          SliceWidth'(maint.req_data),
          maint.req_tag,
          SliceIdWidth'(maint.req_slice)
        }),
        .out_valid(request_valid),
        .out_ready(request_ready),
        .out_data({request_op, request_addr, request_data, request_tag, request_slice})
    );

    // Arbitrate the head in the slot's own cycle
    // A stage, and with slices a write, takes the code-word register. It waits while an
    // injection or a deferred scrub correction needs the free register, so that neither starves
    // behind a run of stages. While a word is staged only a stage to the same address may take it.
    assign slot_busy = slot_used;
    assign word_refused = word_op && (staged ?
        !(request_op == MaintStage && request_addr == maint_addr) :
        inject_busy || scrub_deferred);
    assign request_open = rst_n && init_done && !merge_p1 && !merge_write && !word_refused;
    assign request_ready = request_open && !slot_busy;
    assign maint.req_ready = request_space;
  end else begin : gen_maint_port
    logic slot_reserved;
    logic port_open;

    assign request_valid = maint.req_valid;
    assign request_op    = maint.req_op;
    assign request_addr  = BankAddrWidth'(maint.req_addr);
    assign request_data  = maint.req_data;
    assign request_tag   = maint.req_tag;
    assign request_slice = maint.req_slice;

    // Open the port for the next cycle from the reservation and the bank's own state
    // Ready is this flop alone, so it can still be high in the first cycle of a reset. The grant
    // ignores that handshake, because the engine is in reset too. The injection and scrub holds
    // are a cycle late, which lets at most one more word operation in ahead of them.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_reserved <= 1'b0;
        port_open     <= 1'b0;
      end else begin
        slot_reserved <= slot.reserve;
        port_open     <= init_done && !slot.reserve && !merge_read && !merge_write_next
            && (staged || !(inject_busy || scrub_deferred));
      end
    end

    // Grant every handshake, since an engine stages a staged word again only at its own address
    assign slot_busy = slot_reserved;
    assign request_open = rst_n && port_open;
    assign request_ready = request_open;
    assign maint.req_ready = port_open;
  end

  assign slot_used = slot.read || slot.commit;
  assign word_op = request_op == MaintStage || (SLICES > 1 && request_op == MaintWrite);
  assign maint_grant = request_valid && request_ready;
  assign maint_read = maint_grant && request_op == MaintRead;
  assign maint_write = maint_grant && request_op == MaintWrite && SLICES == 1;
  assign maint_take = maint_grant && word_op;
  assign maint_holds = staged || merge_p1 || merge_write;
  assign merge_store = merge_write && !slot_busy;
  assign table_write = slot.commit || maint_write || merge_store;

  // Give free cycles to a slice write-back, then an injection, then the sweep
  assign port_free = !slot_busy && !maint_grant && !merge_write;
  assign sweep_free = port_free && !inject_busy;

  // Load the scrub word only while no one else needs the register
  assign scrub_capture = scrub_read_p1 && !maint_holds && !maint_take && !inject_busy;

  apl_bank_scrubber #(
      .DEPTH(DEPTH)
  ) u_scrubber (
      .clk             (clk),
      .rst_n           (rst_n),
      .scrub_interval  (scrub_interval),
      .port_free       (sweep_free),
      .hold_free       (!maint_holds),
      .capture         (scrub_capture),
      .preempt         (maint_take || inject_read),
      .write_valid     (table_write || inject_write),
      .write_addr      (side_addr),
      .result_valid    (scrub_result),
      .result_corrected(scrub_corrected),
      .init_done       (init_done),
      .init_write      (init_write),
      .scrub_read      (scrub_read),
      .scrub_write     (scrub_write),
      .deferred        (scrub_deferred),
      .sweep_addr      (sweep_addr)
  );

  // Encode the request slice
  // Zero data codes to an all-zero word, so the encoder also clears the register for init.
  assign clearing = !rst_n || !init_done;
  assign encode_data = clearing ? '0 : request_data;

  for (genvar lane = 0; lane < SliceLanes; lane++) begin : gen_encoder
    localparam int unsigned Width = lane_width(lane);
    localparam int unsigned LaneCodeWidth = Width + secded_check_bits(Width);

    apl_secded_enc #(
        .DATA_W(Width)
    ) u_encoder (
        .data(encode_data[lane_base(lane)+:Width]),
        .code(slice_code[code_base(lane)+:LaneCodeWidth])
    );
  end

  // Decode every lane of the read word
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    localparam int unsigned Width = lane_width(lane);
    localparam int unsigned DataBase = lane_base(lane);
    localparam int unsigned CodeBase = code_base(lane);
    localparam int unsigned LaneCodeWidth = Width + secded_check_bits(Width);

    apl_secded_fix #(
        .DATA_W(Width)
    ) u_decoder (
        .code        (ram_rdata[CodeBase+:LaneCodeWidth]),
        .flip        (fix_mask[CodeBase+:LaneCodeWidth]),
        .single_error(lane_single[lane]),
        .double_error(lane_double[lane])
    );

    assign corrected[DataBase+:Width] = fixed_code[CodeBase+:Width];
  end


  // Sequence slice writes and stages
  if (SLICES > 1) begin : gen_slices
    logic [SliceIdWidth-1:0] grant_slice;
    logic                    grant_stage;

    // Read the word in the grant cycle, unless the stage goes into the staged word
    assign merge_read = maint_take && !staged;

    assign merge_write_next = (merge_p1 && !grant_stage) || (merge_write && !merge_store);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        merge_p1    <= 1'b0;
        merge_write <= 1'b0;
      end else begin
        merge_p1    <= merge_read;
        merge_write <= merge_write_next;
      end
    end

    always_ff @(posedge clk) begin
      if (maint_grant) begin
        grant_slice <= request_slice;
        grant_stage <= request_op == MaintStage;
      end
    end

    for (genvar index = 0; index < SLICES; index++) begin : gen_slice
      assign take_slice[index] = request_slice == SliceIdWidth'(index);
      assign keep_slice[index] = merge_p1 && grant_slice != SliceIdWidth'(index);
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_kept_lane
      assign kept_lane[lane] = grant_slice != SliceIdWidth'(lane / SliceLanes);
    end

    // Stage the merged word once it is whole
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        staged <= 1'b0;
      end else if (merge_p1 && grant_stage) begin
        staged <= 1'b1;
      end else if (slot.commit) begin
        staged <= 1'b0;
      end
    end

    // Hold the kept lanes' status until the write is answered
    always_ff @(posedge clk) begin
      if (merge_p1) kept_ecc <= write_ecc;
    end

    // Return the addressed slice
    always_ff @(posedge clk) begin
      if (maint_read_p1) read_data <= corrected[grant_slice*SliceWidth+:SliceWidth];
    end
  end else begin : gen_whole
    logic hold_read;

    assign merge_read       = 1'b0;
    assign merge_p1         = 1'b0;
    assign merge_write      = 1'b0;
    assign merge_write_next = 1'b0;
    assign take_slice       = 1'b1;
    assign keep_slice       = 1'b0;
    assign kept_lane        = '0;
    assign kept_ecc         = EccClean;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        staged <= 1'b0;
      end else if (maint_take) begin
        staged <= 1'b1;
      end else if (slot.commit) begin
        staged <= 1'b0;
      end
    end

    // Register corrected data for responses, and for lookups of a late-slot bank
    assign hold_read = maint_read_p1 || (lookup_read_p1 && !EARLY_SLOT);

    always_ff @(posedge clk) begin
      if (hold_read) read_data <= corrected;
    end
  end

  always_ff @(posedge clk) begin
    if (maint_take) maint_addr <= request_addr;
  end

  // Report the commit in the cycle after its write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
    end else begin
      commit_done <= slot.commit;
    end
  end

  assign maint.staged = staged;
  assign maint.commit_done = commit_done;

  // Load the code-word register
  // An injection keeps the word raw and flips it on the way out, so the register shares the
  // lookup path's correcting XOR instead of a masked one of its own.
  assign fixed_code = ram_rdata ^ fix_mask;

  // Load the scrub word without the late grant term
  // A grant overrides it in its own slice, and with slices the merge read reloads the others in
  // the next cycle, before the register is used. The lookup slot then reaches the register only
  // through the take branch.
  assign scrub_load = scrub_read_p1 && !maint_holds && !inject_busy;

  for (genvar index = 0; index < SLICES; index++) begin : gen_word
    localparam int unsigned Base = index * SliceCodeWidth;

    always_ff @(posedge clk) begin
      if (clearing || (maint_take && take_slice[index])) begin
        word_code[Base+:SliceCodeWidth] <= slice_code;
      end else if (keep_slice[index] || inject_capture || scrub_load) begin
        word_code[Base+:SliceCodeWidth] <= inject_capture ? ram_rdata[Base+:SliceCodeWidth] :
            fixed_code[Base+:SliceCodeWidth];
      end
    end
  end

  // Keep the late lookup address on the last mux level
  assign ram_enable = slot_used || maint_read || maint_write || merge_read || merge_store
      || init_write || scrub_read || scrub_write || inject_read || inject_write;
  assign ram_write = slot.commit || maint_write || merge_store || init_write || scrub_write
      || inject_write;

  // Select the request without the slot, which the first branch already covers
  // A buffered bank's slot is late, so there the first branch takes the commit alone, because a
  // read cycle takes the lookup address on the last level and writes nothing.
  always_comb begin
    if (MAINT_REGISTER ? slot.commit : slot_busy) begin
      side_addr = maint_addr;
    end else if (request_valid && request_open) begin
      side_addr = request_addr;
    end else if (merge_write) begin
      side_addr = maint_addr;
    end else if (inject_busy) begin
      side_addr = inject_addr;
    end else begin
      side_addr = sweep_addr;
    end
  end

  assign ram_addr   = slot.read ? slot.addr : side_addr;

  // Flip the injected bits, which no other writer of the register meets
  assign write_code = word_code ^ (flip_mask & {CodeWidth{inject_state == InjectWrite}});

  // Steer a one-slice write without the late slot read, because a lookup cycle writes nothing
  if (SLICES > 1) begin : gen_word_write
    assign ram_wdata = write_code;
  end else begin : gen_direct_write
    logic write_offered;

    // Select the write data ahead of the grant only where a lookup slot is the one refusal
    // The port form can close on an injection, and that write-back must not take an offered write.
    assign write_offered = MAINT_REGISTER ? request_valid && !slot_busy : maint_grant;
    assign ram_wdata = write_offered && request_op == MaintWrite ? slice_code : write_code;
  end

  apl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CodeWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Claim an injection aimed at this bank
  assign inject_claim = inject.table_id == TABLE_ID && !inject.allocator
      && 32'(inject.addr) < DEPTH && 32'(inject.lane) < Lanes;
  assign inject_start = inject_owned && init_done && inject_state == InjectIdle;
  assign inject_busy = inject_state != InjectIdle;
  assign inject_read = inject_state == InjectRead && port_free && !maint_holds;
  assign inject_capture = inject_state == InjectCapture;
  assign inject_write = inject_state == InjectWrite && !inject_cancelled && port_free;

  // Read the word, then write it back with the flips
  // Hold a finished injection until its request falls, because the request stays valid while the
  // registered done climbs the fan-out. Hold also keeps stages and slice writes off the word until
  // GO reads 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_state <= InjectIdle;
    end else begin
      unique case (inject_state)
        InjectIdle: if (inject_start) inject_state <= InjectRead;
        InjectRead: if (inject_read) inject_state <= InjectCapture;
        InjectCapture: inject_state <= InjectWrite;
        InjectWrite: if (inject_cancelled || port_free) inject_state <= InjectDone;
        InjectDone: inject_state <= InjectHold;
        InjectHold: if (!inject_owned) inject_state <= InjectIdle;
      endcase
    end
  end

  // Register the answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_owned   <= 1'b0;
      inject_done    <= 1'b0;
      inject_skipped <= 1'b0;
    end else begin
      inject_owned   <= inject.valid && inject_claim;
      inject_done    <= inject_state == InjectWrite && (inject_cancelled || port_free);
      inject_skipped <= inject_state == InjectWrite && inject_cancelled;
    end
  end

  // Drop the injection after an update write to the word, because the copy it holds is stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_cancelled <= 1'b0;
    end else if (inject_read) begin
      inject_cancelled <= 1'b0;
    end else if (table_write && side_addr == inject_addr) begin
      inject_cancelled <= 1'b1;
    end
  end

  // Flip the stored code word
  // A lane's code word keeps its data bits lowest, so its two lowest bits are data bits 0 and 1.
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_flip
    localparam int unsigned CodeBase = code_base(lane);
    localparam int unsigned LaneCodeWidth = lane_width(lane) + secded_check_bits(lane_width(lane));

    assign flip_mask[CodeBase+:LaneCodeWidth] = {
      {(LaneCodeWidth - 2) {1'b0}}, flip_lane[lane] && flip_pair, flip_lane[lane]
    };
  end

  always_ff @(posedge clk) begin
    if (inject_start) begin
      inject_addr <= BankAddrWidth'(inject.addr);
      flip_lane   <= Lanes'(1) << inject.lane;
      flip_pair   <= inject.flip_count == 2'd2;
    end
  end

  assign inject.owned         = inject_owned;
  assign inject.done          = inject_done;
  assign inject.skipped       = inject_skipped;
  assign inject.owned_latency = InjectLatencyWidth'(1);

  // Track the access in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_read_p1 <= 1'b0;
      maint_read_p1  <= 1'b0;
      scrub_read_p1  <= 1'b0;
      response_p1    <= 1'b0;
    end else begin
      lookup_read_p1 <= slot.read;
      maint_read_p1  <= maint_read;
      scrub_read_p1  <= scrub_read;
      response_p1    <= (maint_grant && !(SLICES > 1 && request_op == MaintWrite))
          || merge_store;
    end
  end

  always_ff @(posedge clk) begin
    read_addr_p1 <= ram_addr;
    if (maint_grant) begin
      response_op_p1  <= request_op;
      response_tag_p1 <= request_tag;
    end
  end

  // Classify the word
  assign any_read_p1 = lookup_read_p1 || maint_read_p1 || scrub_read_p1 || merge_p1;
  assign word_double = |lane_double;
  assign word_single = |lane_single && !word_double;

  // Rate the lanes a slice write keeps
  always_comb begin
    if (|(lane_double & kept_lane)) begin
      write_ecc = EccUncorrectable;
    end else if (|(lane_single & kept_lane)) begin
      write_ecc = EccCorrected;
    end else begin
      write_ecc = EccClean;
    end
  end

  // Register status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid  <= 1'b0;
      scrub_result    <= 1'b0;
      scrub_corrected <= 1'b0;
      error_valid     <= 1'b0;
      error_double    <= 1'b0;
    end else begin
      response_valid  <= response_p1;
      scrub_result    <= scrub_read_p1;
      scrub_corrected <= scrub_read_p1 && |lane_single;
      error_valid     <= any_read_p1 && (word_single || word_double);
      error_double    <= any_read_p1 && word_double;
    end
  end

  // Keep each lane's status for audits of one lane
  always_ff @(posedge clk) begin
    response_lane_ecc <= {MaintLanes{EccClean}};
    for (int lane = 0; lane < Lanes; lane++) begin
      if (maint_read_p1 && lane_double[lane]) response_lane_ecc[lane] <= EccUncorrectable;
      else if (maint_read_p1 && lane_single[lane]) response_lane_ecc[lane] <= EccCorrected;
    end
  end

  always_ff @(posedge clk) begin
    response_op  <= response_op_p1;
    response_tag <= response_tag_p1;
    if (maint_read_p1) begin
      response_ecc <= word_double ? EccUncorrectable : (word_single ? EccCorrected : EccClean);
    end else if (merge_p1) begin
      response_ecc <= write_ecc;
    end else if (response_p1 && SLICES > 1 && response_op_p1 == MaintWrite) begin
      response_ecc <= kept_ecc;
    end else begin
      response_ecc <= EccClean;
    end

    error_addr <= read_addr_p1;
    if (lookup_read_p1) begin
      error_source <= SourceLookup;
    end else if (maint_read_p1 || merge_p1) begin
      error_source <= SourceMaint;
    end else begin
      error_source <= SourceScrub;
    end
  end

  // Drive the read ports
  if (EARLY_SLOT) begin : gen_early_slot
    assign slot.data         = corrected;
    assign slot.single_error = lookup_read_p1 && word_single;
    assign slot.double_error = lookup_read_p1 && word_double;
  end else begin : gen_late_slot
    logic lookup_single;
    logic lookup_double;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lookup_single <= 1'b0;
        lookup_double <= 1'b0;
      end else begin
        lookup_single <= lookup_read_p1 && word_single;
        lookup_double <= lookup_read_p1 && word_double;
      end
    end

    assign slot.data         = read_data;
    assign slot.single_error = lookup_single;
    assign slot.double_error = lookup_double;
  end

  assign maint.rsp_valid    = response_valid;
  assign maint.rsp_op       = response_op;
  assign maint.rsp_tag      = response_tag;
  assign maint.rsp_data     = read_data;
  assign maint.rsp_ecc      = response_ecc;
  assign maint.rsp_lane_ecc = response_lane_ecc;

  assign error.valid        = error_valid;
  assign error.double_error = error_double;
  assign error.source       = error_source;
  assign error.addr         = TableAddrWidth'(error_addr);

endmodule
