// Dispatcher to engine

interface apl_command_if;

  import apl_pkg::*;

  logic                       valid;
  logic                       ready;
  logic [DescriptorWidth-1:0] descriptor;
  logic [       SeqWidth-1:0] seq;

  modport dispatcher(output valid, input ready, output descriptor, output seq);
  modport engine(input valid, output ready, input descriptor, input seq);

endinterface
