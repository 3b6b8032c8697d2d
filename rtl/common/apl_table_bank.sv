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
    parameter bit EARLY_SLOT = 1'b0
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
  localparam int unsigned Lanes = (DATA_W + LANE_W - 1) / LANE_W;

  // Split the word into lanes that differ by at most one bit, to avoid storing pad bits.
  function automatic int unsigned lane_width(input int unsigned lane);
    return (DATA_W + Lanes - 1 - lane) / Lanes;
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

  localparam int unsigned CodeWidth = code_base(Lanes);

  typedef enum logic [2:0] {
    InjectIdle,
    InjectRead,
    InjectCapture,
    InjectWrite,
    InjectDone
  } inject_state_e;

  logic                                  slot_used;
  logic                                  maint_grant;
  logic                                  maint_read;
  logic                                  maint_write;
  logic                                  maint_stage;
  logic                                  port_free;
  logic                                  sweep_free;
  logic                                  table_write;
  logic                                  init_write;
  logic                                  scrub_read;
  logic                                  scrub_write;
  logic              [BankAddrWidth-1:0] sweep_addr;
  logic              [       DATA_W-1:0] writeback_data;

  logic                                  staged;
  logic              [BankAddrWidth-1:0] staged_addr;
  logic              [    CodeWidth-1:0] staged_code;

  inject_state_e                         inject_state;
  logic                                  inject_claim;
  logic                                  inject_start;
  logic                                  inject_busy;
  logic                                  inject_read;
  logic                                  inject_write;
  logic                                  inject_data_select;
  logic                                  inject_cancelled;
  logic              [BankAddrWidth-1:0] inject_addr;
  logic              [        Lanes-1:0] flip_lane;
  logic                                  flip_pair;
  logic              [    CodeWidth-1:0] flip_mask;
  logic              [    CodeWidth-1:0] inject_code;

  logic              [       DATA_W-1:0] write_data;
  logic              [    CodeWidth-1:0] write_code;
  logic                                  ram_enable;
  logic                                  ram_write;
  logic              [BankAddrWidth-1:0] side_addr;
  logic              [BankAddrWidth-1:0] ram_addr;
  logic              [    CodeWidth-1:0] ram_wdata;
  logic              [    CodeWidth-1:0] ram_rdata;

  logic                                  lookup_read_p1;
  logic                                  maint_read_p1;
  logic                                  scrub_read_p1;
  logic                                  response_p1;
  apl_maint_op_e                         response_op_p1;
  logic              [MaintTagWidth-1:0] response_tag_p1;
  logic              [BankAddrWidth-1:0] read_addr_p1;
  logic                                  any_read_p1;
  logic                                  hold_read;

  logic              [       DATA_W-1:0] corrected;
  logic              [        Lanes-1:0] lane_single;
  logic              [        Lanes-1:0] lane_double;
  apl_ecc_e          [   MaintLanes-1:0] response_lane_ecc;
  logic                                  word_single;
  logic                                  word_double;

  logic              [       DATA_W-1:0] read_data;
  logic                                  response_valid;
  apl_maint_op_e                         response_op;
  logic              [MaintTagWidth-1:0] response_tag;
  apl_ecc_e                              response_ecc;
  logic                                  scrub_result;
  logic                                  scrub_corrected;
  logic                                  error_valid;
  logic                                  error_double;
  apl_error_source_e                     error_source;
  logic              [BankAddrWidth-1:0] error_addr;

  // Check parameters
  if (DEPTH < 2 || BankAddrWidth > TableAddrWidth) begin : gen_depth_check
    $error("apl_table_bank needs DEPTH from 2 to 2**TableAddrWidth, got %0d", DEPTH);
  end

  if (Lanes > MaintLanes) begin : gen_lane_count_check
    $error("apl_table_bank reports at most %0d lanes, got DATA_W %0d", MaintLanes, DATA_W);
  end

  if (lane_width(Lanes - 1) < 2) begin : gen_lane_check
    $error("apl_table_bank needs two data bits per lane for injection, got DATA_W %0d", DATA_W);
  end

  // Arbitrate the port
  assign slot_used       = slot.read || slot.commit;
  assign maint.req_ready = rst_n && init_done && !slot_used;
  assign maint_grant     = maint.req_valid && maint.req_ready;
  assign maint_read      = maint_grant && maint.req_op == MaintRead;
  assign maint_write     = maint_grant && maint.req_op == MaintWrite;
  assign maint_stage     = maint_grant && maint.req_op == MaintStage;
  assign port_free       = !slot_used && !maint_grant;
  assign table_write     = slot.commit || maint_write;

  // Give free cycles to an injection ahead of the sweep
  assign sweep_free      = port_free && !inject_busy;

  // Let the scrubber of an early-slot bank write back from the read register, which lookups never
  // load there.
  apl_bank_scrubber #(
      .DEPTH      (DEPTH),
      .DATA_W     (DATA_W),
      .SHARED_WORD(EARLY_SLOT)
  ) u_scrubber (
      .clk             (clk),
      .rst_n           (rst_n),
      .scrub_interval  (scrub_interval),
      .port_free       (sweep_free),
      .write_valid     (table_write || inject_write),
      .write_addr      (side_addr),
      .result_valid    (scrub_result),
      .result_corrected(scrub_corrected),
      .result_data     (read_data),
      .result_lost     (maint_read_p1),
      .init_done       (init_done),
      .init_write      (init_write),
      .scrub_read      (scrub_read),
      .scrub_write     (scrub_write),
      .sweep_addr      (sweep_addr),
      .writeback_data  (writeback_data)
  );

  // Encode write data
  always_comb begin
    if (!init_done) begin
      write_data = '0;
    end else if (maint.req_valid) begin
      write_data = maint.req_data;
    end else begin
      write_data = writeback_data;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    localparam int unsigned Width = lane_width(lane);
    localparam int unsigned DataBase = lane_base(lane);
    localparam int unsigned CodeBase = code_base(lane);
    localparam int unsigned LaneCodeWidth = Width + secded_check_bits(Width);

    apl_secded_enc #(
        .DATA_W(Width)
    ) u_encoder (
        .data(write_data[DataBase+:Width]),
        .code(write_code[CodeBase+:LaneCodeWidth])
    );

    apl_secded_dec #(
        .DATA_W(Width)
    ) u_decoder (
        .code        (ram_rdata[CodeBase+:LaneCodeWidth]),
        .data        (corrected[DataBase+:Width]),
        .single_error(lane_single[lane]),
        .double_error(lane_double[lane])
    );
  end

  // Hold the staged commit word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (maint_stage) begin
      staged <= 1'b1;
    end else if (slot.commit) begin
      staged <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (maint_stage) begin
      staged_addr <= maint.req_addr;
      staged_code <= write_code;
    end
  end

  assign maint.staged = staged;
  assign maint.commit_done = slot.commit;

  // Keep the late lookup address on the last mux level
  assign ram_enable = slot_used || maint_read || maint_write || init_write || scrub_read
      || scrub_write || inject_read || inject_write;
  assign ram_write = slot.commit || maint_write || init_write || scrub_write || inject_write;

  always_comb begin
    if (slot.commit) begin
      side_addr = staged_addr;
    end else if (maint_grant) begin
      side_addr = maint.req_addr;
    end else if (inject_busy) begin
      side_addr = inject_addr;
    end else begin
      side_addr = sweep_addr;
    end
  end

  // Steer write data without the late slot read, because a lookup cycle writes nothing
  assign inject_data_select = inject_state == InjectWrite && !maint.req_valid;

  assign ram_addr = slot.read ? slot.addr : side_addr;
  assign ram_wdata = slot.commit ? staged_code : (inject_data_select ? inject_code : write_code);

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
  assign inject_start = inject.valid && inject_claim && init_done && inject_state == InjectIdle;
  assign inject_busy = inject_state != InjectIdle;
  assign inject_read = inject_state == InjectRead && port_free;
  assign inject_write = inject_state == InjectWrite && !inject_cancelled && port_free;

  // Read the word, then write it back with the flips
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_state <= InjectIdle;
    end else begin
      unique case (inject_state)
        InjectIdle: if (inject_start) inject_state <= InjectRead;
        InjectRead: if (inject_read) inject_state <= InjectCapture;
        InjectCapture: inject_state <= InjectWrite;
        InjectWrite: if (inject_cancelled || port_free) inject_state <= InjectDone;
        InjectDone: inject_state <= InjectIdle;
      endcase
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
    localparam int unsigned Width = lane_width(lane);
    localparam int unsigned CodeBase = code_base(lane);
    localparam int unsigned LaneCodeWidth = Width + secded_check_bits(Width);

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
    if (inject_state == InjectCapture) inject_code <= ram_rdata ^ flip_mask;
  end

  assign inject.owned   = inject_claim;
  assign inject.done    = inject_state == InjectDone;
  assign inject.skipped = inject_state == InjectDone && inject_cancelled;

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
      response_p1    <= maint_grant;
    end
  end

  always_ff @(posedge clk) begin
    read_addr_p1    <= ram_addr;
    response_op_p1  <= maint.req_op;
    response_tag_p1 <= maint.req_tag;
  end

  // Classify the word
  assign any_read_p1 = lookup_read_p1 || maint_read_p1 || scrub_read_p1;
  assign word_double = |lane_double;
  assign word_single = |lane_single && !word_double;

  // Register corrected data and status
  assign hold_read   = maint_read_p1 || scrub_read_p1 || (lookup_read_p1 && !EARLY_SLOT);

  always_ff @(posedge clk) begin
    if (hold_read) read_data <= corrected;
  end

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
      scrub_corrected <= scrub_read_p1 && word_single;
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
    if (!maint_read_p1) begin
      response_ecc <= EccClean;
    end else if (word_double) begin
      response_ecc <= EccUncorrectable;
    end else if (word_single) begin
      response_ecc <= EccCorrected;
    end else begin
      response_ecc <= EccClean;
    end

    error_addr <= read_addr_p1;
    if (lookup_read_p1) begin
      error_source <= SourceLookup;
    end else if (maint_read_p1) begin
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
