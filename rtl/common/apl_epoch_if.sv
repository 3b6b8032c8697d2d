// Epoch stamp, retirement and state

interface apl_epoch_if;

  import apl_pkg::*;

  // Lookup leaving its last table read
  logic                  retire;
  logic [EpochWidth-1:0] retire_epoch;

  // Epoch state kept by the front end
  logic [EpochWidth-1:0] current;
  logic [    Epochs-1:0] busy;

  modport counter(input retire, input retire_epoch, output current, output busy);
  modport retire_source(output retire, output retire_epoch);
  modport observer(input current, input busy);

endinterface
