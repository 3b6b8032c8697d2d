// Table bank init sweep and scrubber

module apl_bank_scrubber
  import apl_pkg::*;
#(
    parameter  int unsigned DEPTH         = 64,
    localparam int unsigned BankAddrWidth = width_of(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ScrubIntervalWidth-1:0] scrub_interval,
    input  logic                          port_free,
    input  logic                          hold_free,
    input  logic                          capture,
    input  logic                          preempt,
    input  logic                          write_valid,
    input  logic [     BankAddrWidth-1:0] write_addr,
    input  logic                          result_valid,
    input  logic                          result_corrected,
    output logic                          init_done,
    output logic                          init_write,
    output logic                          scrub_read,
    output logic                          scrub_write,
    output logic                          deferred,
    output logic [     BankAddrWidth-1:0] sweep_addr
);

  typedef enum logic [1:0] {
    SweepInit,
    SweepIdle,
    SweepRead,
    SweepWriteBack
  } sweep_state_e;

  sweep_state_e                          state;
  logic                                  advance;
  logic                                  defer;
  logic         [     BankAddrWidth-1:0] next_addr;
  logic         [ScrubIntervalWidth-1:0] remaining;
  logic                                  due;
  logic                                  tick;
  logic                                  cancelled;
  logic                                  held;
  logic                                  waiting;

  // Grant port cycles
  // After a deferred correction the word is read again only once the bank's register is free.
  assign init_write  = state == SweepInit && port_free;
  assign scrub_read  = state == SweepIdle && due && port_free && !(waiting && !hold_free);
  assign scrub_write = state == SweepWriteBack && !cancelled && port_free;

  // Report init from a flop, set as the sweep leaves SweepInit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (init_write && sweep_addr == BankAddrWidth'(DEPTH - 1)) begin
      init_done <= 1'b1;
    end
  end

  // Step the sweep address
  // A correction that lost the bank's register keeps the address, to read the word again.
  assign defer = (state == SweepRead && result_valid && result_corrected && (!held || preempt)) ||
      (state == SweepWriteBack && preempt);
  assign next_addr = (sweep_addr == BankAddrWidth'(DEPTH - 1)) ? '0 : sweep_addr + BankAddrWidth'(1);
  assign advance = init_write ||
                   (state == SweepRead && result_valid && !result_corrected) ||
                   (state == SweepWriteBack && !preempt && (cancelled || port_free));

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
        SweepRead: begin
          if (result_valid) state <= result_corrected && !defer ? SweepWriteBack : SweepIdle;
        end
        SweepWriteBack: if (preempt || cancelled || port_free) state <= SweepIdle;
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
      end else if (tick || defer) begin
        due <= 1'b1;
      end
    end
  end

  assign deferred = waiting;

  // Hold the bank's register from the capture until the write-back or its loss
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held    <= 1'b0;
      waiting <= 1'b0;
    end else begin
      if (capture) held <= 1'b1;
      else if (preempt || state == SweepIdle) held <= 1'b0;

      if (scrub_read || scrub_interval == '0) waiting <= 1'b0;
      else if (defer) waiting <= 1'b1;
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
    end
  end

endmodule
