// Bank lookup slot

interface apl_lookup_if #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 8
);

  // Read cycle: a lookup read or the commit token's write
  logic              read;
  logic              commit;
  logic [ADDR_W-1:0] addr;

  // Raised by the slot's owner from a flop in the cycle before every read or commit
  // The instantiating module drives it, because the flop often sits in the stage before. A bank
  // that buffers its requests ignores it.
  // verilator lint_off UNUSEDSIGNAL
  logic              reserve;
  // verilator lint_on UNUSEDSIGNAL

  // Read data, BankReadLatency cycles after the read cycle
  logic [DATA_W-1:0] data;
  logic              single_error;
  logic              double_error;

  modport stage(
      output read,
      output commit,
      output addr,
      input data,
      input single_error,
      input double_error
  );
  modport bank(
      input read,
      input commit,
      input reserve,
      input addr,
      output data,
      output single_error,
      output double_error
  );

endinterface
