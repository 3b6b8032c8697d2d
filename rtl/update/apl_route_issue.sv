// Route engine bank operation issue

module apl_route_issue
  import apl_pkg::*;
  import apl_route_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Path reads, one at a time
    input  logic                      path_valid,
    output logic                      path_taken,
    input  logic [   BankIdWidth-1:0] path_bank,
    input  logic [RouteAddrWidth-1:0] path_addr,

    // Copy reads and writes, in one bank at a time
    input  logic                               copy_valid,
    output logic                               copy_taken,
    input  logic          [   BankIdWidth-1:0] copy_bank,
    input  apl_maint_op_e                      copy_op,
    input  logic          [RouteAddrWidth-1:0] copy_addr,
    input  logic          [     WordWidth-1:0] copy_data,
    input  logic          [ MaintTagWidth-1:0] copy_tag,

    // Single-word writes, by allocator, and a second word at the next address
    input  logic [RouteAllocators-1:0]                     single_valid,
    output logic [RouteAllocators-1:0]                     single_taken,
    input  logic [RouteAllocators-1:0][RouteAddrWidth-1:0] single_addr,
    input  logic [RouteAllocators-1:0][     WordWidth-1:0] single_data,
    input  logic [RouteAllocators-1:0]                     single_upper,
    input  logic [RouteAllocators-1:0][     WordWidth-1:0] single_upper_data,

    // Commit word
    input  logic                      stage_valid,
    output logic                      stage_taken,
    input  logic [   BankIdWidth-1:0] stage_bank,
    input  logic [RouteAddrWidth-1:0] stage_addr,
    input  logic [     WordWidth-1:0] stage_data,

    // Bank ports
    output logic          [RouteBanks-1:0]                     next_valid,
    input  logic          [RouteBanks-1:0]                     next_ready,
    output apl_maint_op_e [RouteBanks-1:0]                     next_op,
    output logic          [RouteBanks-1:0][RouteAddrWidth-1:0] next_addr,
    output logic          [RouteBanks-1:0][     WordWidth-1:0] next_data,
    output logic          [RouteBanks-1:0][ MaintTagWidth-1:0] next_tag,
    input  logic          [RouteBanks-1:0]                     rsp_valid,
    input  apl_maint_op_e [RouteBanks-1:0]                     rsp_op,
    input  logic          [RouteBanks-1:0][ MaintTagWidth-1:0] rsp_tag,
    input  logic          [RouteBanks-1:0][     WordWidth-1:0] rsp_data,
    input  apl_ecc_e      [RouteBanks-1:0]                     rsp_ecc,
    input  logic          [RouteBanks-1:0]                     port_idle,

    // Read responses of all banks, registered
    output logic                         read_valid,
    output logic     [MaintTagWidth-1:0] read_tag,
    output logic     [    WordWidth-1:0] read_data,
    output apl_ecc_e                     read_ecc,

    output logic quiet
);

  logic [   RouteBanks-1:0] path_here;
  logic [   RouteBanks-1:0] copy_here;
  logic [   RouteBanks-1:0] single_here;
  logic [   RouteBanks-1:0] stage_here;
  logic [   RouteBanks-1:0] rsp_read;
  logic                     merged_valid;
  logic [MaintTagWidth-1:0] merged_tag;
  logic [    WordWidth-1:0] merged_data;
  logic [              1:0] merged_ecc;

  // Select one source per bank
  // The control sequence keeps the sources on distinct banks, and the order below only makes the
  // mux well defined.
  for (genvar bank = 0; bank < RouteBanks; bank++) begin : gen_bank
    logic [RouteAddrWidth-1:0] write_addr;
    logic [WordWidth-1:0] write_data;

    if (bank >= BankNode1) begin : gen_single
      assign single_here[bank] = single_valid[bank-BankNode1];
      assign write_addr = single_addr[bank-BankNode1] +
          RouteAddrWidth'(single_upper[bank-BankNode1]);
      assign write_data = single_upper[bank-BankNode1] ? single_upper_data[bank-BankNode1] :
          single_data[bank-BankNode1];
      assign single_taken[bank-BankNode1] = single_here[bank] && next_ready[bank] &&
          !path_here[bank] && !copy_here[bank];
    end else begin : gen_no_single
      assign single_here[bank] = 1'b0;
      assign write_addr = '0;
      assign write_data = '0;
    end

    assign path_here[bank] = path_valid && path_bank == BankIdWidth'(bank);
    assign copy_here[bank] = copy_valid && copy_bank == BankIdWidth'(bank);
    assign stage_here[bank] = stage_valid && stage_bank == BankIdWidth'(bank);
    assign next_valid[bank] = path_here[bank] || copy_here[bank] || single_here[bank] ||
        stage_here[bank];

    always_comb begin
      if (path_here[bank]) begin
        next_op[bank]   = MaintRead;
        next_addr[bank] = path_addr;
        next_data[bank] = '0;
        next_tag[bank]  = route_tag(TagPath, '0);
      end else if (copy_here[bank]) begin
        next_op[bank]   = copy_op;
        next_addr[bank] = copy_addr;
        next_data[bank] = copy_data;
        next_tag[bank]  = copy_tag;
      end else if (single_here[bank]) begin
        next_op[bank]   = MaintWrite;
        next_addr[bank] = write_addr;
        next_data[bank] = write_data;
        next_tag[bank]  = route_tag(TagWrite, '0);
      end else begin
        next_op[bank]   = MaintStage;
        next_addr[bank] = stage_addr;
        next_data[bank] = stage_data;
        next_tag[bank]  = route_tag(TagStage, '0);
      end
    end
  end

  // Report what each bank took
  always_comb begin
    path_taken  = 1'b0;
    copy_taken  = 1'b0;
    stage_taken = 1'b0;
    for (int bank = 0; bank < RouteBanks; bank++) begin
      if (next_ready[bank]) begin
        path_taken |= path_here[bank];
        copy_taken |= copy_here[bank] && !path_here[bank];
        stage_taken |= stage_here[bank] && !path_here[bank] && !copy_here[bank] &&
            !single_here[bank];
      end
    end
  end

  // Merge read responses
  // At most one read response arrives per cycle, because path and copy reads target one bank at
  // a time. An OR of the masked responses selects it.
  always_comb begin
    merged_tag  = '0;
    merged_data = '0;
    merged_ecc  = '0;
    for (int bank = 0; bank < RouteBanks; bank++) begin
      rsp_read[bank] = rsp_valid[bank] && rsp_op[bank] == MaintRead;
      if (rsp_read[bank]) begin
        merged_tag |= rsp_tag[bank];
        merged_data |= rsp_data[bank];
        merged_ecc |= rsp_ecc[bank];
      end
    end
  end

  assign merged_valid = |rsp_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= merged_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merged_valid) begin
      read_tag  <= merged_tag;
      read_data <= merged_data;
      read_ecc  <= apl_ecc_e'(merged_ecc);
    end
  end

  assign quiet = &port_idle;

endmodule
