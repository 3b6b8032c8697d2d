// Output FIFO credit return

interface apl_credit_if;

  // One credit per result that has left the output FIFO
  logic release_credit;

  modport source(output release_credit);
  modport sink(input release_credit);

endinterface
