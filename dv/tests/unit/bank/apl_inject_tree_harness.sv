// Injection fan-out test harness

module apl_inject_tree_harness
  import apl_pkg::*;
#(
    localparam int unsigned Banks = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      inject_valid,
    input  logic [               1:0] inject_flip_count,
    input  logic [               4:0] inject_lane,
    input  logic [  TableIdWidth-1:0] inject_table,
    input  logic                      inject_allocator,
    input  logic [TableAddrWidth-1:0] inject_addr,
    output logic                      inject_owned,
    output logic                      inject_done,
    output logic                      inject_skipped,
    output logic [         Banks-1:0] init_done
);

  // Two units as at the top level: banks 0 and 1 behind one fan-out, bank 2 behind another
  localparam apl_table_t TableIds[Banks] = '{TableShortA, TableNode14, TableNextHop};
  localparam int unsigned Depths[Banks] = '{16, 64, 32};
  localparam int unsigned DataWidths[Banks] = '{20, 66, 140};

  logic reset_held;

  apl_inject_if inject ();
  apl_inject_if unit_inject[2] ();
  apl_inject_if first_inject[2] ();
  apl_inject_if second_inject[1] ();

  // Hold the banks in reset until the test releases them. The simulator starts from random values
  // and can see a clock edge before the test writes its first input.
  initial reset_held = 1'b1;

  // Flatten the request
  assign inject.valid      = inject_valid;
  assign inject.flip_count = inject_flip_count;
  assign inject.lane       = inject_lane;
  assign inject.table_id   = inject_table;
  assign inject.allocator  = inject_allocator;
  assign inject.addr       = inject_addr;
  assign inject_owned      = inject.owned;
  assign inject_done       = inject.done;
  assign inject_skipped    = inject.skipped;

  // Fan out to the units, then to their banks
  apl_inject_fanout #(
      .TARGETS       (2),
      .ANSWER_UNOWNED(1'b1)
  ) u_top_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (inject),
      .downstream(unit_inject)
  );

  apl_inject_fanout #(
      .TARGETS(2)
  ) u_first_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (unit_inject[0]),
      .downstream(first_inject)
  );

  apl_inject_fanout #(
      .TARGETS(1)
  ) u_second_fanout (
      .clk       (clk),
      .rst_n     (rst_n),
      .upstream  (unit_inject[1]),
      .downstream(second_inject)
  );

  // Banks with idle lookup and maintenance ports
  for (genvar index = 0; index < Banks; index++) begin : gen_bank
    localparam int unsigned BankAddrWidth = width_of(Depths[index]);

    apl_bank_error_t error;

    apl_lookup_if #(
        .ADDR_W(BankAddrWidth),
        .DATA_W(DataWidths[index])
    ) slot ();

    apl_maint_if #(
        .ADDR_W(BankAddrWidth),
        .DATA_W(DataWidths[index])
    ) maint ();

    assign slot.read       = 1'b0;
    assign slot.commit     = 1'b0;
    assign slot.reserve    = 1'b0;
    assign slot.addr       = '0;
    assign maint.req_valid = 1'b0;
    assign maint.req_op    = MaintRead;
    assign maint.req_addr  = '0;
    assign maint.req_data  = '0;
    assign maint.req_tag   = '0;

    if (index < 2) begin : gen_first
      apl_table_bank #(
          .TABLE_ID(TableIds[index]),
          .DEPTH   (Depths[index]),
          .DATA_W  (DataWidths[index])
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n && !reset_held),
          .slot          (slot),
          .maint         (maint),
          .inject        (first_inject[index]),
          .scrub_interval('0),
          .init_done     (init_done[index]),
          .error         (error)
      );
    end else begin : gen_second
      apl_table_bank #(
          .TABLE_ID(TableIds[index]),
          .DEPTH   (Depths[index]),
          .DATA_W  (DataWidths[index])
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n && !reset_held),
          .slot          (slot),
          .maint         (maint),
          .inject        (second_inject[0]),
          .scrub_interval('0),
          .init_done     (init_done[index]),
          .error         (error)
      );
    end
  end

endmodule
