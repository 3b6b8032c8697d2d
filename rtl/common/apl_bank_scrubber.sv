// Table bank init sweep and scrubber

module apl_bank_scrubber
  import apl_pkg::*;
#(
    parameter  int unsigned DEPTH         = 64,
    parameter  int unsigned DATA_W        = 64,
    // Write back straight from the bank's read register instead of a copy of the word
    parameter  bit          SHARED_WORD   = 1'b0,
    localparam int unsigned BankAddrWidth = width_of(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    input  logic                          port_free,
    input  logic                          write_valid,
    input  logic [     BankAddrWidth-1:0] write_addr,
    input  logic                          result_valid,
    input  logic                          result_corrected,
    input  logic [            DATA_W-1:0] result_data,
    input  logic                          result_lost,
    output logic                          init_done,
    output logic                          init_write,
    output logic                          scrub_read,
    output logic                          scrub_write,
    output logic [     BankAddrWidth-1:0] sweep_addr,
    output logic [            DATA_W-1:0] writeback_data
);

  typedef enum logic [1:0] {
    SweepInit,
    SweepIdle,
    SweepRead,
    SweepWriteBack
  } sweep_state_e;

  sweep_state_e                          state;
  logic                                  advance;
  logic         [     BankAddrWidth-1:0] next_addr;
  logic         [ScrubIntervalWidth-1:0] remaining;
  logic                                  due;
  logic                                  tick;
  logic                                  cancelled;

  // Grant port cycles
  assign init_write = state == SweepInit && port_free;
  assign scrub_read = state == SweepIdle && due && port_free;
  assign scrub_write = state == SweepWriteBack && !cancelled && port_free;
  assign init_done = state != SweepInit;

  // Step the sweep address
  assign next_addr = (sweep_addr == BankAddrWidth'(DEPTH - 1)) ? '0 : sweep_addr + BankAddrWidth'(1);
  assign advance = init_write ||
                   (state == SweepRead && result_valid && !result_corrected) ||
                   (state == SweepWriteBack && (cancelled || port_free));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
    end else if (advance) begin
      sweep_addr <= next_addr;
    end
  end

  // Sequence the sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SweepInit;
    end else begin
      unique case (state)
        SweepInit: if (init_write && sweep_addr == BankAddrWidth'(DEPTH - 1)) state <= SweepIdle;
        SweepIdle: if (scrub_read) state <= SweepRead;
        SweepRead: if (result_valid) state <= result_corrected ? SweepWriteBack : SweepIdle;
        SweepWriteBack: if (cancelled || port_free) state <= SweepIdle;
      endcase
    end
  end

  // Count the scrub interval
  assign tick = scrub_interval != '0 && remaining <= ScrubIntervalWidth'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      due       <= 1'b0;
    end else begin
      if (!init_done || scrub_interval == '0) begin
        remaining <= '0;
      end else if (tick) begin
        remaining <= scrub_interval;
      end else begin
        remaining <= remaining - ScrubIntervalWidth'(1);
      end

      if (!init_done || scrub_interval == '0 || scrub_read) begin
        due <= 1'b0;
      end else if (tick) begin
        due <= 1'b1;
      end
    end
  end

  // Drop the write-back after any other write to the word, because the corrected copy is stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancelled <= 1'b0;
    end else if (scrub_read) begin
      cancelled <= 1'b0;
    end else if (write_valid && write_addr == sweep_addr) begin
      cancelled <= 1'b1;
    end else if (SHARED_WORD && result_lost) begin
      cancelled <= 1'b1;
    end
  end

  // Hold the corrected word, or drop the write-back once another read reloads the bank's register
  if (SHARED_WORD) begin : gen_shared_word
    assign writeback_data = result_data;
  end else begin : gen_own_word
    always_ff @(posedge clk) begin
      if (state == SweepRead && result_valid && result_corrected) writeback_data <= result_data;
    end
  end

endmodule
