// Dispatcher to engine

interface apl_command_if #(
    parameter type fields_t
);

  import apl_pkg::*;

  logic                   valid;
  logic                   ready;
  fields_t                fields;
  logic    [SeqWidth-1:0] seq;

  modport dispatcher(output valid, input ready, output fields, output seq);
  modport engine(input valid, output ready, input fields, input seq);

endinterface
