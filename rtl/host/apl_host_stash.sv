// Host and anchor stash

module apl_host_stash
  import apl_pkg::*;
#(
    parameter type entry_t = apl_host_entry_t,
    parameter int unsigned ENTRIES = HostStashEntries,
    localparam int unsigned EntryWidth = $bits(entry_t),
    localparam int unsigned IndexWidth = width_of(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Maintenance port, with the timing of a table bank
    apl_maint_if.bank maint,

    // Commit token at the compare cycle
    input logic commit,

    // Entries, compared by every lookup
    output entry_t [ENTRIES-1:0] entries
);

  typedef struct packed {
    apl_maint_op_e            op;
    logic [MaintTagWidth-1:0] tag;
    logic [EntryWidth-1:0]    data;
  } response_t;

  logic                            out_of_reset;
  logic                            grant;
  logic                            staged;
  logic      [     IndexWidth-1:0] staged_index;
  logic      [     EntryWidth-1:0] staged_data;
  logic      [BankReadLatency-1:0] response_valid;
  response_t [BankReadLatency-1:0] response;

  // Open the port one cycle after reset and never while a commit writes
  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign maint.req_ready = out_of_reset && !commit;
  assign grant = maint.req_valid && maint.req_ready;

  // Hold the staged word until its token
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (grant && maint.req_op == MaintStage) begin
      staged <= 1'b1;
    end else if (commit) begin
      staged <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant && maint.req_op == MaintStage) begin
      staged_index <= maint.req_addr;
      staged_data  <= maint.req_data;
    end
  end

  assign maint.staged = staged;
  assign maint.commit_done = commit && staged;

  // Write an entry from the port or from the commit
  // Reset clears the entries, which is the init of this table.
  always_ff @(posedge clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      if (!rst_n) begin
        entries[index] <= '0;
      end else if (commit && staged && staged_index == IndexWidth'(index)) begin
        entries[index] <= entry_t'(staged_data);
      end else if (grant && maint.req_op == MaintWrite && maint.req_addr == IndexWidth'(index)) begin
        entries[index] <= entry_t'(maint.req_data);
      end
    end
  end

  // Answer in order after the bank read latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < BankReadLatency; stage++) response_valid[stage] <= 1'b0;
    end else begin
      response_valid[0] <= grant;
      for (int stage = 1; stage < BankReadLatency; stage++) begin
        response_valid[stage] <= response_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    response[0] <= '{op: maint.req_op, tag: maint.req_tag, data: entries[maint.req_addr]};
    for (int stage = 1; stage < BankReadLatency; stage++) response[stage] <= response[stage-1];
  end

  assign maint.rsp_valid = response_valid[BankReadLatency-1];
  assign maint.rsp_op = response[BankReadLatency-1].op;
  assign maint.rsp_tag = response[BankReadLatency-1].tag;
  assign maint.rsp_data = (response[BankReadLatency-1].op == MaintRead) ?
      response[BankReadLatency-1].data : '0;
  assign maint.rsp_ecc = EccClean;
  assign maint.rsp_lane_ecc = {MaintLanes{EccClean}};

endmodule
