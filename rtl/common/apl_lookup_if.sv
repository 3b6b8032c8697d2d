// Bank lookup slot

interface apl_lookup_if #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 8
);

  // Read cycle: a lookup read or the commit token's write
  logic              read;
  logic              commit;
  logic [ADDR_W-1:0] addr;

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
      input addr,
      output data,
      output single_error,
      output double_error
  );

endinterface
